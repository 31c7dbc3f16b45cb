// Counter event gathering

`include "msf_defs.vh"

module msf_counter_events #(
    parameter NUM_PORTS = 4
) (
    input                                          clk,
    input                                          rst,
    input  [                        NUM_PORTS-1:0] late_valid,
    input  [                        NUM_PORTS-1:0] late_pair,
    input  [                        NUM_PORTS-1:0] oow_valid,
    input  [                        NUM_PORTS-1:0] oow_pair,
    input  [                        NUM_PORTS-1:0] pair_last_valid,
    input  [                        NUM_PORTS-1:0] mask_err_valid,
    input                                          queue_drop_valid,
    input                                          hb_ovf_valid,
    input                                          forced_close_valid,
    input                                          cand_ovf_valid,
    input  [                   `MSF_CNT_INC_W-1:0] queue_parity_count,
    input  [                  `MSF_CNT_STEP_W-1:0] pipe_parity_count,
    input  [                  `MSF_CNT_STEP_W-1:0] cell_parity_count,
    input  [                   `MSF_CNT_INC_W-1:0] ecc_corrected,
    input  [                   `MSF_CNT_INC_W-1:0] ecc_uncorrectable,
    input  [                  `MSF_CNT_STEP_W-1:0] voter_table_err_count,
    input                                          fit_table_err_valid,
    input                                          apply_accepted_valid,
    input                                          apply_refused_valid,
    input                                          fcmd_resync_load,
    input                                          watchdog_resync_load,
    input                                          fcmd_corrected_valid,
    input  [                                  1:0] fcmd_dropped_count,
    input                                          orbit_valid,
    input                                          orbit_error_valid,
    input                                          i2c_timeout_valid,
    input  [               `MSF_VOTES_TIMER_W-1:0] timer_vote_mismatch,
    input  [    NUM_PORTS*`MSF_VOTES_INTAKE_W-1:0] intake_mismatch,
    input  [               `MSF_VOTES_MERGE_W-1:0] merge_mismatch,
    input  [                  `MSF_CNT_STEP_W-1:0] voter_mismatch,
    input  [              `MSF_VOTES_HITBUF_W-1:0] hitbuf_mismatch,
    input  [           `MSF_VOTES_COLLECTOR_W-1:0] collector_mismatch,
    input  [              `MSF_VOTES_FITTER_W-1:0] fitter_mismatch,
    input  [              `MSF_VOTES_FRAMER_W-1:0] framer_mismatch,
    input  [              `MSF_VOTES_CONFIG_W-1:0] config_mismatch,
    input  [                `MSF_VOTES_FCMD_W-1:0] fcmd_vote_mismatch,
    input  [            `MSF_VOTES_WATCHDOG_W-1:0] watchdog_vote_mismatch,
    input  [                 `MSF_VOTES_I2C_W-1:0] i2c_mismatch,
    input  [                  `MSF_CNT_STEP_W-1:0] counters_mismatch,
    output [`MSF_NUM_COUNTERS*`MSF_CNT_STEP_W-1:0] counter_inc
);

  localparam INC_W = `MSF_CNT_INC_W;
  localparam STEP_W = `MSF_CNT_STEP_W;
  localparam TIMER_VOTES_W = `MSF_VOTES_TIMER_W;
  localparam INTAKE_VOTES_W = `MSF_VOTES_INTAKE_W;
  localparam MERGE_VOTES_W = `MSF_VOTES_MERGE_W;
  localparam HITBUF_VOTES_W = `MSF_VOTES_HITBUF_W;
  localparam COLLECTOR_VOTES_W = `MSF_VOTES_COLLECTOR_W;
  localparam FITTER_VOTES_W = `MSF_VOTES_FITTER_W;
  localparam FRAMER_VOTES_W = `MSF_VOTES_FRAMER_W;
  localparam CONFIG_VOTES_W = `MSF_VOTES_CONFIG_W;
  localparam FCMD_VOTES_W = `MSF_VOTES_FCMD_W;
  localparam WATCHDOG_VOTES_W = `MSF_VOTES_WATCHDOG_W;
  localparam I2C_VOTES_W = `MSF_VOTES_I2C_W;
  localparam VOTE_UNITS = `MSF_CNT_VOTES_COUNTERS - `MSF_CNT_VOTES_TIMER + 1;

  wire [VOTE_UNITS*STEP_W-1:0] vote_inc;
  reg  [           STEP_W-1:0] intake_votes;
  reg  [           STEP_W-1:0] vote_total;
  reg  [           STEP_W-1:0] vote_total_reg;
  reg  [           STEP_W-1:0] uncorrectable_total_reg;
  wire [           STEP_W-1:0] late_count;
  wire [           STEP_W-1:0] oow_count;
  wire [           STEP_W-1:0] pair_last_count;
  wire [           STEP_W-1:0] mask_err_count;

  // Count the port events of each cycle
  // A dropped pair counts two hits
  msf_count_ones #(
      .IN_W (2 * NUM_PORTS),
      .OUT_W(STEP_W)
  ) u_late_count (
      .bits ({late_pair, late_valid}),
      .count(late_count)
  );

  msf_count_ones #(
      .IN_W (2 * NUM_PORTS),
      .OUT_W(STEP_W)
  ) u_oow_count (
      .bits ({oow_pair, oow_valid}),
      .count(oow_count)
  );

  msf_count_ones #(
      .IN_W (NUM_PORTS),
      .OUT_W(STEP_W)
  ) u_pair_last_count (
      .bits (pair_last_valid),
      .count(pair_last_count)
  );

  msf_count_ones #(
      .IN_W (NUM_PORTS),
      .OUT_W(STEP_W)
  ) u_mask_err_count (
      .bits (mask_err_valid),
      .count(mask_err_count)
  );

  // Route events to counters
  function automatic [STEP_W-1:0] one_event;
    input event_valid;
    begin
      one_event = {{(STEP_W - 1) {1'b0}}, event_valid};
    end
  endfunction

  function automatic [STEP_W-1:0] widen;
    input [INC_W-1:0] count;
    begin
      widen = {{(STEP_W - INC_W) {1'b0}}, count};
    end
  endfunction

  assign counter_inc[`MSF_CNT_LATE*STEP_W+:STEP_W] = late_count;
  assign counter_inc[`MSF_CNT_OUT_OF_WINDOW*STEP_W+:STEP_W] = oow_count;
  assign counter_inc[`MSF_CNT_QUEUE_DROPS*STEP_W+:STEP_W] = one_event(queue_drop_valid);
  assign counter_inc[`MSF_CNT_HITBUF_OVF*STEP_W+:STEP_W] = one_event(hb_ovf_valid);
  assign counter_inc[`MSF_CNT_FORCED_CLOSES*STEP_W+:STEP_W] = one_event(forced_close_valid);
  assign counter_inc[`MSF_CNT_CAND_OVF*STEP_W+:STEP_W] = one_event(cand_ovf_valid);
  assign counter_inc[`MSF_CNT_QUEUE_PARITY*STEP_W+:STEP_W] = widen(queue_parity_count);
  assign counter_inc[`MSF_CNT_PIPE_PARITY*STEP_W+:STEP_W] = pipe_parity_count;
  assign counter_inc[`MSF_CNT_CELL_PARITY*STEP_W+:STEP_W] = cell_parity_count;
  assign counter_inc[`MSF_CNT_VOTE_MISMATCH*STEP_W+:STEP_W] = vote_total_reg;
  assign counter_inc[`MSF_CNT_ECC_CORRECTED*STEP_W+:STEP_W] = widen(ecc_corrected);
  assign counter_inc[`MSF_CNT_ECC_UNCORRECTABLE*STEP_W+:STEP_W] = uncorrectable_total_reg;
  assign counter_inc[`MSF_CNT_APPLIES*STEP_W+:STEP_W] = one_event(apply_accepted_valid);
  assign counter_inc[`MSF_CNT_APPLIES_REFUSED*STEP_W+:STEP_W] = one_event(apply_refused_valid);
  assign counter_inc[`MSF_CNT_RESYNCS*STEP_W+:STEP_W] = one_event(fcmd_resync_load);
  assign counter_inc[`MSF_CNT_WATCHDOG_RESYNCS*STEP_W+:STEP_W] = one_event(watchdog_resync_load);
  assign counter_inc[`MSF_CNT_FCMD_CORRECTED*STEP_W+:STEP_W] = one_event(fcmd_corrected_valid);
  assign counter_inc[`MSF_CNT_FCMD_DROPPED*STEP_W+:STEP_W] = {
    {(STEP_W - 2) {1'b0}}, fcmd_dropped_count
  };
  assign counter_inc[`MSF_CNT_ORBITS*STEP_W+:STEP_W] = one_event(orbit_valid);
  assign counter_inc[`MSF_CNT_ORBIT_ERRORS*STEP_W+:STEP_W] = one_event(orbit_error_valid);
  assign counter_inc[`MSF_CNT_I2C_TIMEOUTS*STEP_W+:STEP_W] = one_event(i2c_timeout_valid);
  assign counter_inc[`MSF_CNT_PAIRS_AT_LAST_STRIP*STEP_W+:STEP_W] = pair_last_count;

  // Total of the uncorrectable errors, registered like the vote total
  // The three adds would otherwise take the whole through-path budget of
  // this unit, between the reporting units and the counter adders.
  always @(posedge clk) begin
    if (rst) begin
      uncorrectable_total_reg <= {STEP_W{1'b0}};
    end else begin
      uncorrectable_total_reg <= widen(ecc_uncorrectable) + mask_err_count +
          voter_table_err_count + one_event(fit_table_err_valid);
    end
  end

  // Add the corrected-register counts of the intake ports
  integer port_scan;

  always @* begin
    intake_votes = {STEP_W{1'b0}};
    for (port_scan = 0; port_scan < NUM_PORTS; port_scan = port_scan + 1) begin
      intake_votes = intake_votes +
          {{(STEP_W - INTAKE_VOTES_W) {1'b0}}, intake_mismatch[port_scan*INTAKE_VOTES_W+:INTAKE_VOTES_W]};
    end
  end

  // Route the corrected-register counts to the unit counters
  assign vote_inc[(`MSF_CNT_VOTES_TIMER-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - TIMER_VOTES_W) {1'b0}}, timer_vote_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_INTAKE-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = intake_votes;
  assign vote_inc[(`MSF_CNT_VOTES_MERGE-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - MERGE_VOTES_W) {1'b0}}, merge_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_VOTER-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = voter_mismatch +
      {{(STEP_W - HITBUF_VOTES_W) {1'b0}}, hitbuf_mismatch};
  assign vote_inc[(`MSF_CNT_VOTES_COLLECTOR-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - COLLECTOR_VOTES_W) {1'b0}}, collector_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_FITTER-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - FITTER_VOTES_W) {1'b0}}, fitter_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_FRAMER-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - FRAMER_VOTES_W) {1'b0}}, framer_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_CONFIG-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - CONFIG_VOTES_W) {1'b0}}, config_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_FCMD-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] =
      {{(STEP_W - FCMD_VOTES_W) {1'b0}}, fcmd_vote_mismatch} +
      {{(STEP_W - WATCHDOG_VOTES_W) {1'b0}}, watchdog_vote_mismatch};
  assign vote_inc[(`MSF_CNT_VOTES_I2C-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] = {
    {(STEP_W - I2C_VOTES_W) {1'b0}}, i2c_mismatch
  };
  assign vote_inc[(`MSF_CNT_VOTES_COUNTERS-`MSF_CNT_VOTES_TIMER)*STEP_W+:STEP_W] =
      counters_mismatch;

  genvar vote_unit;
  generate
    for (vote_unit = 0; vote_unit < VOTE_UNITS; vote_unit = vote_unit + 1) begin : g_vote_count
      assign counter_inc[(`MSF_CNT_VOTES_TIMER+vote_unit)*STEP_W+:STEP_W] =
          vote_inc[vote_unit*STEP_W+:STEP_W];
    end
  endgenerate

  // Total of the unit counts, registered to keep the sum off the counter adders
  integer unit_scan;

  always @* begin
    vote_total = {STEP_W{1'b0}};
    for (unit_scan = 0; unit_scan < VOTE_UNITS; unit_scan = unit_scan + 1) begin
      vote_total = vote_total + vote_inc[unit_scan*STEP_W+:STEP_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vote_total_reg <= {STEP_W{1'b0}};
    end else begin
      vote_total_reg <= vote_total;
    end
  end

endmodule
