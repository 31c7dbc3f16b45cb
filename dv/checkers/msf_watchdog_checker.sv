// Watchdog checker

`include "msf_defs.vh"

module msf_watchdog_checker (
    input                    clk,
    input                    rst,
    input [`MSF_PHASE_W-1:0] phase,
    input                    xing_start,
    input                    init_busy,
    input                    init_busy_early,
    input                    resync_load,
    input                    resync_load_early,
    input [             7:0] watchdog_margin,
    input                    watchdog_resync_load,
    input                    watchdog_resync_early
);

  // Earliest crossing after the first live one in which a stall can be seen: a lag stall
  // needs 10 plus a margin of at least 1, a missing frame needs 14 alignment slots and one more
  localparam HOLD_OFF_XINGS = `MSF_CYC_DEADLINE / `MSF_XING_CYCLES + 1;

  int live_xings;
  logic [7:0] check_margin;

  // Crossings since the first live crossing of the last reset or resync
  always_ff @(posedge clk) begin
    if (rst || init_busy) begin
      live_xings <= 0;
    end else if (phase == `MSF_LAST_PHASE) begin
      live_xings <= resync_load ? 0 : live_xings + 1;
    end
  end

  // Margin seen at the check in phase 0
  always_ff @(posedge clk) begin
    if (xing_start) check_margin <= watchdog_margin;
  end

  a_resync_phase :
  assert property (@(posedge clk) disable iff (rst)
    watchdog_resync_load |-> phase == `MSF_LAST_PHASE);

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !watchdog_resync_load);

  // No resync while held off
  a_hold_off :
  assert property (@(posedge clk) disable iff (rst)
    watchdog_resync_load |-> live_xings >= HOLD_OFF_XINGS);

  a_enabled :
  assert property (@(posedge clk) disable iff (rst) watchdog_resync_load |-> check_margin != 0);

  // The resync request is announced one cycle ahead, and the copies follow
  // the announcements of the timer and of both resync sources
  a_resync_early :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> watchdog_resync_load == $past(
      watchdog_resync_early
  ));

  a_init_copy :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> init_busy == $past(init_busy_early));

  a_resync_copy :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> resync_load == $past(
      resync_load_early
  ));

endmodule

bind msf_watchdog msf_watchdog_checker u_watchdog_checker (
    .clk(clk),
    .rst(rst),
    .phase(phase),
    .xing_start(xing_start),
    .init_busy(init_busy_reg),
    .init_busy_early(init_busy_early),
    .resync_load(resync_load_reg),
    .resync_load_early(resync_load_early),
    .watchdog_margin(watchdog_margin),
    .watchdog_resync_load(watchdog_resync_load),
    .watchdog_resync_early(watchdog_resync_early)
);
