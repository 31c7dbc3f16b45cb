// Miter of planted fault M44

`include "msf_defs.vh"

module msf_m44_miter (
    input                   clk,
    input                   rst,
    input [`MSF_BCID_W-1:0] orbit_length,
    input [`MSF_BCID_W-1:0] bcr_value,
    input                   bcr_load,
    input                   resync_load,
    input                   resync_load_early,
    input [ `MSF_SEQ_W-1:0] closed_through,
    input                   slot_missing_valid,
    input [            7:0] watchdog_margin
);

  localparam PHASE_W = `MSF_PHASE_W;
  localparam SEQ_W = `MSF_SEQ_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam BCR_W = `MSF_BCR_W;
  localparam HIST_W = `MSF_HIST_DEPTH * `MSF_HIST_ENTRY_W;

  wire [PHASE_W-1:0] phase;
  wire               xing_start;
  wire [  SEQ_W-1:0] seq;
  wire [ BCID_W-1:0] bcid;
  wire [  BCR_W-1:0] bcr_count;
  wire               init_busy;
  wire               init_busy_early;
  wire [  SEQ_W-1:0] first_live;
  wire [ HIST_W-1:0] history;
  wire [`MSF_VOTES_TIMER_W-1:0] timer_vote_mismatch;
  wire               gold_resync_load;
  wire [`MSF_VOTES_WATCHDOG_W-1:0] gold_vote_mismatch;
  wire               gate_resync_load;
  wire [`MSF_VOTES_WATCHDOG_W-1:0] gate_vote_mismatch;

  // The timer drives both copies, as in the top level. Its resync input and
  // the resync announced to the watchdogs are left free, which also covers
  // the watchdog's own resync fed back to it.
  msf_timer timer (
      .clk          (clk),
      .rst          (rst),
      .orbit_length (orbit_length),
      .bcr_value    (bcr_value),
      .bcr_load     (bcr_load),
      .resync_load  (resync_load),
      .phase        (phase),
      .xing_start   (xing_start),
      .seq          (seq),
      .bcid         (bcid),
      .bcr_count    (bcr_count),
      .init_busy    (init_busy),
      .init_busy_early(init_busy_early),
      .first_live   (first_live),
      .history      (history),
      .vote_mismatch_count(timer_vote_mismatch)
  );

  // Original and mutated watchdog on the same inputs
  msf_watchdog gold (
      .clk                 (clk),
      .rst                 (rst),
      .phase               (phase),
      .xing_start          (xing_start),
      .seq                 (seq),
      .init_busy_early     (init_busy_early),
      .closed_through      (closed_through),
      .slot_missing_valid  (slot_missing_valid),
      .resync_load_early   (resync_load_early),
      .watchdog_margin     (watchdog_margin),
      .watchdog_resync_load(gold_resync_load),
      .watchdog_resync_early(),
      .vote_mismatch_count (gold_vote_mismatch)
  );

  msf_watchdog_mutant gate (
      .clk                 (clk),
      .rst                 (rst),
      .phase               (phase),
      .xing_start          (xing_start),
      .seq                 (seq),
      .init_busy_early     (init_busy_early),
      .closed_through      (closed_through),
      .slot_missing_valid  (slot_missing_valid),
      .resync_load_early   (resync_load_early),
      .watchdog_margin     (watchdog_margin),
      .watchdog_resync_load(gate_resync_load),
      .watchdog_resync_early(),
      .vote_mismatch_count (gate_vote_mismatch)
  );

  // Mark the cycles after the first reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Reset first
  always @* begin
    if (!started_reg) begin
      assume (rst);
    end
  end

  // Compare every output
  always @* begin
    if (started_reg) begin
      assert (gold_resync_load == gate_resync_load);
      assert (gold_vote_mismatch == gate_vote_mismatch);
    end
  end

  // Relate the register states for the induction. Every voted register
  // matches, except the lag, which may differ only while the watchdog's copy
  // of init_busy is high.
  always @* begin
    if (started_reg) begin
      assert (gold.closed_prev_reg == gate.closed_prev_reg);
      assert (gold.rebase_reg == gate.rebase_reg);
      assert (gold.missing_reg == gate.missing_reg);
      assert (gold.stall_reg == gate.stall_reg);
      assert (gold.resync_reg == gate.resync_reg);
      assert (gold.vote_mismatch_count_reg == gate.vote_mismatch_count_reg);
      assert (gold.init_busy_reg == gate.init_busy_reg);
      assert (gold.resync_load_reg == gate.resync_load_reg);
      assert (gold.lag_reg == gate.lag_reg || gold.init_busy_reg);
    end
  end

endmodule
