// Epoch switch checker

`include "msf_defs.vh"

module msf_config_epoch_checker (
    input                                  clk,
    input                                  rst,
    input                                  init_busy,
    input                                  xing_start,
    input [                `MSF_SEQ_W-1:0] seq,
    input                                  live_bank,
    input [                           7:0] epoch,
    input                                  epoch_first,
    input [             `MSF_HB_BANKS-1:0] xing_bank,
    input [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    input [             `MSF_HB_BANKS-1:0] xing_epoch_first,
    input                                  apply_receive,
    input                                  apply_load,
    input                                  resync_load,
    input                                  apply_accept,
    input                                  apply_refuse,
    input                                  epoch_switch,
    input                                  drain,
    input                                  copy,
    input                                  copy_start
);

  localparam DRAIN_CYCLES = `MSF_FRAME_DELAY * `MSF_XING_CYCLES;
  localparam COPY_LIMIT = 520;

  logic [ 7:0] drain_age;
  logic [10:0] copy_age;

  // Crossing table follows the live bank
  a_xing_entry :
  assert property (@(posedge clk) disable iff (rst) xing_start |=> xing_bank[$past(
      seq[3:0]
  )] == $past(
      live_bank
  ) && xing_epoch[$past(
      seq[3:0]
  )*`MSF_EPOCH_W+:`MSF_EPOCH_W] == $past(
      epoch[`MSF_EPOCH_W-1:0]
  ) && xing_epoch_first[$past(
      seq[3:0]
  )] == $past(
      epoch_first
  ));

  // Measure the drain and the copy
  always_ff @(posedge clk) begin
    if (rst) begin
      drain_age <= 8'd0;
      copy_age  <= 11'd0;
    end else begin
      drain_age <= drain ? drain_age + 8'd1 : 8'd0;
      copy_age  <= copy ? copy_age + 11'd1 : 11'd0;
    end
  end

  // Apply and resync loads come from different crossings
  a_loads_apart :
  assert property (@(posedge clk) disable iff (rst) !(apply_load && resync_load));

  // Every received apply is either accepted or refused
  a_apply_judged :
  assert property (@(posedge clk) disable iff (rst || init_busy)
    apply_receive |-> apply_accept != apply_refuse);

  a_refuse_busy :
  assert property (@(posedge clk) disable iff (rst) (drain || copy) && apply_receive |-> apply_refuse);

  // A switch starts a drain from an idle epoch state
  a_switch_idle :
  assert property (@(posedge clk) disable iff (rst) epoch_switch |-> !drain && !copy);

  a_switch_drain :
  assert property (@(posedge clk) disable iff (rst) epoch_switch |=> drain && !copy);

  a_drain_length :
  assert property (@(posedge clk) disable iff (rst) drain |-> drain_age < DRAIN_CYCLES);

  a_drain_to_copy :
  assert property (@(posedge clk) disable iff (rst) $fell(drain) |-> copy);

  // The copy ends within its bound
  a_copy_length :
  assert property (@(posedge clk) disable iff (rst) copy |-> copy_age < COPY_LIMIT);

  // The flop tables are copied in the first cycle of the copy
  a_copy_start :
  assert property (@(posedge clk) disable iff (rst) copy_start |-> copy && $past(drain));

endmodule

bind msf_config_epoch msf_config_epoch_checker u_config_epoch_checker (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .xing_start(xing_start),
    .seq(seq),
    .live_bank(live_bank_reg),
    .epoch(epoch_reg),
    .epoch_first(epoch_first_reg),
    .xing_bank(xing_bank_reg),
    .xing_epoch(xing_epoch_reg),
    .xing_epoch_first(xing_epoch_first_reg),
    .apply_receive(apply_receive),
    .apply_load(apply_load),
    .resync_load(resync_load),
    .apply_accept(apply_accept),
    .apply_refuse(apply_refuse),
    .epoch_switch(epoch_switch),
    .drain(drain_reg),
    .copy(copy_reg),
    .copy_start(copy_start_reg)
);
