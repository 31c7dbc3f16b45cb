// Fast-command decoder checker

`include "msf_defs.vh"

module msf_fcmd_checker (
    input                    clk,
    input                    rst,
    input [`MSF_PHASE_W-1:0] phase,
    input                    xing_start,
    input [  `MSF_SEQ_W-1:0] seq,
    input                    init_busy,
    input                    init_busy_early,
    input                    s_fcmd_valid,
    input                    bcr_load,
    input                    apply_receive,
    input                    apply_load,
    input                    fcmd_resync_load,
    input                    fcmd_resync_early,
    input                    cal_act,
    input                    orbit_check,
    input                    cal_pulse,
    input                    cal_valid,
    input [  `MSF_SEQ_W-1:0] cal_seq,
    input                    corrected_valid,
    input [             1:0] dropped_count,
    input                    orbit_valid,
    input                    orbit_error_valid
);

  localparam [`MSF_PHASE_W-1:0] RECEIPT_FIRST_PHASE = 1;

  logic [3:0] actions;
  logic apply_current;
  logic apply_previous;
  int transfers;

  assign actions = {bcr_load, apply_load, fcmd_resync_load, cal_act};

  // Applies by the crossing of their transfer, one cycle before the receipt
  always_ff @(posedge clk) begin
    if (rst) begin
      apply_current  <= 1'b0;
      apply_previous <= 1'b0;
    end else if (phase == RECEIPT_FIRST_PHASE) begin
      apply_previous <= apply_current;
      apply_current  <= apply_receive;
    end else if (apply_receive) begin
      apply_current <= 1'b1;
    end
  end

  // Transfers of the current crossing before this cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      transfers <= 0;
    end else if (xing_start) begin
      transfers <= (s_fcmd_valid && !init_busy) ? 1 : 0;
    end else if (s_fcmd_valid && !init_busy) begin
      transfers <= transfers + 1;
    end
  end

  // Actions come in phase 8, one at a time
  a_action_phase :
  assert property (@(posedge clk) disable iff (rst) |actions |-> phase == `MSF_LAST_PHASE);

  a_one_action :
  assert property (@(posedge clk) disable iff (rst) $onehot0(actions));

  a_orbit_alone :
  assert property (@(posedge clk) disable iff (rst) orbit_check |-> phase == 0 && $past(
      actions
  ) == 0);

  // Nothing acts, counts or pulses during initialization
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (rst)
    init_busy |-> !(|actions) && !orbit_check && !apply_receive && !cal_pulse &&
        !corrected_valid && dropped_count == 0 && !orbit_valid && !orbit_error_valid);

  // An apply switches in phase 8 of the crossing after its transfer
  a_apply_load_timing :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE |-> apply_load == apply_previous);

  // Every transfer after the first in a crossing is counted as dropped
  a_drop_second :
  assert property (@(posedge clk) disable iff (rst)
    s_fcmd_valid && !init_busy && !xing_start && transfers >= 1 |=> ##1 dropped_count >= 1);

  // A transfer reaches the decoder through its input register only
  a_receipt_delay :
  assert property (@(posedge clk) disable iff (rst) apply_receive |-> $past(s_fcmd_valid));

  // The pulse is in phase 0 and names its own crossing
  a_cal_phase :
  assert property (@(posedge clk) disable iff (rst) cal_valid |-> phase == 0 && cal_seq == seq);

  a_cal_pin :
  assert property (@(posedge clk) disable iff (rst) cal_pulse == cal_valid);

  a_orbit_error :
  assert property (@(posedge clk) disable iff (rst) orbit_error_valid |-> orbit_valid);

  // The resync is announced one cycle ahead, and the copy of the
  // initialization state follows the timer's announcement
  a_resync_early :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> fcmd_resync_load == $past(
      fcmd_resync_early
  ));

  a_init_copy :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> init_busy == $past(init_busy_early));

endmodule

bind msf_fcmd msf_fcmd_checker u_fcmd_checker (
    .clk(clk),
    .rst(rst),
    .phase(phase),
    .xing_start(xing_start),
    .seq(seq),
    .init_busy(init_busy_reg),
    .init_busy_early(init_busy_early),
    .s_fcmd_valid(s_fcmd_valid),
    .bcr_load(bcr_load),
    .apply_receive(apply_receive),
    .apply_load(apply_load),
    .fcmd_resync_load(fcmd_resync_load),
    .fcmd_resync_early(fcmd_resync_early),
    .cal_act(action_reg[ACT_CAL]),
    .orbit_check(orbit_check_reg),
    .cal_pulse(cal_pulse),
    .cal_valid(cal_valid),
    .cal_seq(cal_seq),
    .corrected_valid(corrected_valid),
    .dropped_count(dropped_count),
    .orbit_valid(orbit_valid),
    .orbit_error_valid(orbit_error_valid)
);
