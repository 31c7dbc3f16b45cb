// Crossing timer

`include "msf_defs.vh"

module msf_timer (
    input                                          clk,
    input                                          rst,
    input  [                      `MSF_BCID_W-1:0] orbit_length,
    input  [                      `MSF_BCID_W-1:0] bcr_value,
    input                                          bcr_load,
    input                                          resync_load,
    output [                     `MSF_PHASE_W-1:0] phase,
    output                                         xing_start,
    output [                       `MSF_SEQ_W-1:0] seq,
    output [                      `MSF_BCID_W-1:0] bcid,
    output [                       `MSF_BCR_W-1:0] bcr_count,
    output                                         init_busy,
    output                                         init_busy_early,
    output [                       `MSF_SEQ_W-1:0] first_live,
    output [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history,
    output [               `MSF_VOTES_TIMER_W-1:0] vote_mismatch_count
);

  localparam PHASE_W = `MSF_PHASE_W;
  localparam SEQ_W = `MSF_SEQ_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam BCR_W = `MSF_BCR_W;
  localparam DEPTH = `MSF_HIST_DEPTH;
  localparam ENTRY_W = `MSF_HIST_ENTRY_W;
  localparam HIST_W = DEPTH * ENTRY_W;
  localparam LIVE_BIT = ENTRY_W - 1;
  localparam [PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [SEQ_W-1:0] LAST_INIT_SEQ = `MSF_INIT_XINGS - 1;
  localparam [SEQ_W-1:0] FIRST_LIVE_RESET = `MSF_INIT_XINGS;
  localparam NUM_VOTED = 8;
  localparam VOTES_W = `MSF_VOTES_TIMER_W;

  wire    [       PHASE_W-1:0] phase_reg;
  wire                         xing_start_reg;
  wire    [         SEQ_W-1:0] seq_reg;
  wire    [        BCID_W-1:0] bcid_reg;
  wire    [         BCR_W-1:0] bcr_count_reg;
  wire                         init_busy_reg;
  wire    [         SEQ_W-1:0] first_live_reg;
  wire    [        HIST_W-1:0] history_reg;

  reg     [       PHASE_W-1:0] phase_next;
  reg                          xing_start_next;
  reg     [         SEQ_W-1:0] seq_next;
  reg     [        BCID_W-1:0] bcid_next;
  reg     [         BCR_W-1:0] bcr_count_next;
  reg                          init_busy_next;
  reg     [         SEQ_W-1:0] first_live_next;
  reg     [        HIST_W-1:0] history_next;
  reg     [HIST_W-ENTRY_W-1:0] history_kept;
  integer                      entry;

  wire    [     NUM_VOTED-1:0] mismatch;
  wire    [       VOTES_W-1:0] mismatch_sum;
  reg     [       VOTES_W-1:0] vote_mismatch_count_reg;

  wire                         last_phase = (phase_reg == LAST_PHASE);

  // A resync during initialization would move the first live crossing before crossing 64
  wire                         resync_now = resync_load && !init_busy_reg;

  // Wrap at or past the orbit end. A shorter orbit length written in
  // mid-orbit then takes effect at the next crossing instead of after 4096.
  wire                         orbit_end = ({1'b0, bcid_reg} + 1'b1 >= {1'b0, orbit_length});

  // Drop the live bits of crossings that a resync discards
  always @(*) begin
    history_kept = history_reg[HIST_W-ENTRY_W-1:0];
    if (resync_now) begin
      for (entry = 0; entry < DEPTH - 1; entry = entry + 1) begin
        history_kept[entry*ENTRY_W+LIVE_BIT] = 1'b0;
      end
    end
  end

  always @(*) begin
    phase_next = phase_reg + 1'b1;
    xing_start_next = 1'b0;
    seq_next = seq_reg;
    bcid_next = bcid_reg;
    bcr_count_next = bcr_count_reg;
    init_busy_next = init_busy_reg;
    first_live_next = first_live_reg;
    history_next = history_reg;

    // Advance to the next crossing
    if (last_phase) begin
      phase_next = {PHASE_W{1'b0}};
      xing_start_next = 1'b1;
      seq_next = seq_reg + 1'b1;

      // Load, wrap or count the crossing ID
      if (bcr_load) begin
        bcid_next = bcr_value;
        bcr_count_next = bcr_count_reg + 1'b1;
      end else if (orbit_end) begin
        bcid_next = {BCID_W{1'b0}};
      end else begin
        bcid_next = bcid_reg + 1'b1;
      end

      // End initialization after its last crossing
      if (seq_reg == LAST_INIT_SEQ) begin
        init_busy_next = 1'b0;
      end

      // Start the live crossings again after a resync
      if (resync_now) begin
        first_live_next = seq_next;
      end

      // Push the new crossing, marked valid only once it is live
      history_next = {history_kept, !init_busy_next, bcr_count_next, bcid_next};
    end
  end

  // Voted state
  msf_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_phase (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(phase_next),
      .q(phase_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_xing_start (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(xing_start_next),
      .q(xing_start_reg),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(SEQ_W)
  ) u_seq (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(seq_next),
      .q(seq_reg),
      .mismatch(mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(BCID_W)
  ) u_bcid (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(bcid_next),
      .q(bcid_reg),
      .mismatch(mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(BCR_W)
  ) u_bcr_count (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(bcr_count_next),
      .q(bcr_count_reg),
      .mismatch(mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_init_busy (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(init_busy_next),
      .q(init_busy_reg),
      .mismatch(mismatch[5])
  );

  msf_tmr_reg #(
      .WIDTH(SEQ_W),
      .RESET_VALUE(FIRST_LIVE_RESET)
  ) u_first_live (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(first_live_next),
      .q(first_live_reg),
      .mismatch(mismatch[6])
  );

  msf_tmr_reg #(
      .WIDTH(HIST_W)
  ) u_history (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(history_next),
      .q(history_reg),
      .mismatch(mismatch[7])
  );

  // Count the corrected registers
  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits (mismatch),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign phase = phase_reg;
  assign xing_start = xing_start_reg;
  assign seq = seq_reg;
  assign bcid = bcid_reg;
  assign bcr_count = bcr_count_reg;
  assign init_busy = init_busy_reg;
  assign init_busy_early = init_busy_next;
  assign first_live = first_live_reg;
  assign history = history_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
