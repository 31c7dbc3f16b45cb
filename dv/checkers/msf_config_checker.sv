// Configuration unit checker

`include "msf_defs.vh"

module msf_config_checker #(
    parameter NUM_LAYERS = 8
) (
    input                                  clk,
    input                                  rst,
    input                                  init_busy,
    input                                  xing_start,
    input [                `MSF_SEQ_W-1:0] seq,
    input                                  reg_wr_valid,
    input                                  reg_rd_valid,
    input                                  reg_rd_done,
    input                                  coef_rd_valid,
    input                                  coef_commit,
    input                                  live_bank,
    input [                           7:0] epoch,
    input                                  epoch_first,
    input [             `MSF_HB_BANKS-1:0] xing_bank,
    input [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    input [             `MSF_HB_BANKS-1:0] xing_epoch_first,
    input [               `MSF_BCID_W-1:0] orbit_length,
    input                                  apply_receive,
    input                                  apply_load,
    input                                  resync_load,
    input                                  apply_accept,
    input                                  apply_refuse,
    input                                  epoch_switch,
    input                                  drain,
    input                                  copy,
    input                                  copy_start,
    input                                  rd_issue,
    input                                  post_write,
    input                                  post_valid,
    input                                  replay
);

  localparam DONE_LIMIT = 8;
  localparam DRAIN_CYCLES = `MSF_FRAME_DELAY * `MSF_XING_CYCLES;
  localparam COPY_LIMIT = 520;

  logic [ 7:0] drain_age;
  logic [10:0] copy_age;

  logic        read_pending;
  logic [ 3:0] read_age;

  // Track the outstanding register read
  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= 1'b0;
      read_age <= 4'd0;
    end else if (reg_rd_valid) begin
      read_pending <= 1'b1;
      read_age <= 4'd0;
    end else if (reg_rd_done) begin
      read_pending <= 1'b0;
    end else if (read_pending) begin
      read_age <= read_age + 4'd1;
    end
  end

  // One register request at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (rst) !(reg_rd_valid && reg_wr_valid));

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (rst) reg_rd_valid |-> !read_pending || reg_rd_done);

  // Reads finish within eight cycles
  a_read_time :
  assert property (@(posedge clk) disable iff (rst) read_pending |-> read_age < DONE_LIMIT);

  a_done_pending :
  assert property (@(posedge clk) disable iff (rst) reg_rd_done |-> read_pending);

  // A register read never takes a fitter cycle
  a_fitter_first :
  assert property (@(posedge clk) disable iff (rst) coef_rd_valid |-> !rd_issue);

  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (rst) coef_commit |-> !init_busy);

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

  // Shadow writes wait while the banks are busy
  a_commit_outside_hold :
  assert property (@(posedge clk) disable iff (rst) coef_commit |-> !drain && !copy);

  a_post_free :
  assert property (@(posedge clk) disable iff (rst) post_write |-> !post_valid);

  a_replay_after_copy :
  assert property (@(posedge clk) disable iff (rst) replay |-> post_valid && !drain && !copy);

  // Orbit length stays at or above its minimum
  a_orbit_min :
  assert property (@(posedge clk) disable iff (rst) orbit_length >= `MSF_ORBIT_MIN);

endmodule

bind msf_config msf_config_checker #(
    .NUM_LAYERS(NUM_LAYERS)
) u_config_checker (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .xing_start(xing_start),
    .seq(seq),
    .reg_wr_valid(reg_wr_valid),
    .reg_rd_valid(reg_rd_valid),
    .reg_rd_done(reg_rd_done),
    .coef_rd_valid(coef_rd_valid),
    .coef_commit(coef_commit),
    .live_bank(live_bank_reg),
    .epoch(epoch_reg),
    .epoch_first(epoch_first_reg),
    .xing_bank(xing_bank),
    .xing_epoch(xing_epoch),
    .xing_epoch_first(xing_epoch_first),
    .orbit_length(orbit_length),
    .apply_receive(apply_receive),
    .apply_load(apply_load),
    .resync_load(resync_load),
    .apply_accept(apply_accept),
    .apply_refuse(apply_refuse),
    .epoch_switch(epoch_switch),
    .drain(drain_reg),
    .copy(copy_reg),
    .copy_start(copy_start_reg),
    .rd_issue(rd_issue),
    .post_write(post_write),
    .post_valid(post_valid_reg),
    .replay(replay)
);
