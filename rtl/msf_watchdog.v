// Schedule watchdog

`include "msf_defs.vh"

module msf_watchdog (
    input                              clk,
    input                              rst,
    input  [         `MSF_PHASE_W-1:0] phase,
    input                              xing_start,
    input  [           `MSF_SEQ_W-1:0] seq,
    input                              init_busy_early,
    input  [           `MSF_SEQ_W-1:0] closed_through,
    input                              slot_missing_valid,
    input                              resync_load_early,
    input  [                      7:0] watchdog_margin,
    output                             watchdog_resync_load,
    output                             watchdog_resync_early,
    output [`MSF_VOTES_WATCHDOG_W-1:0] vote_mismatch_count
);

  localparam PHASE_W = `MSF_PHASE_W;
  localparam SEQ_W = `MSF_SEQ_W;
  localparam MARGIN_W = 8;
  localparam LAG_W = SEQ_W + 1;
  localparam NUM_VOTED = 7;
  localparam VOTES_W = `MSF_VOTES_WATCHDOG_W;
  localparam [PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [PHASE_W-1:0] ACTION_PHASE = `MSF_LAST_PHASE - 1;

  // Crossings from a crossing to the check that expects it closed, before the margin
  localparam [LAG_W:0] DEADLINE_XINGS = `MSF_CYC_DEADLINE / `MSF_XING_CYCLES;
  localparam [LAG_W-1:0] LAG_MAX = {LAG_W{1'b1}};

  wire [    LAG_W-1:0] lag_reg;
  wire [    SEQ_W-1:0] closed_prev_reg;
  wire [          1:0] rebase_reg;
  wire                 missing_reg;
  wire                 stall_reg;
  wire                 resync_reg;
  wire                 init_busy_reg;
  wire                 resync_load_reg;

  reg  [    LAG_W-1:0] lag_next;
  reg  [          1:0] rebase_next;
  reg                  missing_next;
  reg                  stall_next;
  reg                  resync_next;

  wire [NUM_VOTED-1:0] mismatch;
  wire [  VOTES_W-1:0] mismatch_sum;
  reg  [  VOTES_W-1:0] vote_mismatch_count_reg;

  // Keep copies of the initialization state and the resync
  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_init_busy (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(init_busy_early),
      .q(init_busy_reg),
      .mismatch(mismatch[5])
  );

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync_load (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(resync_load_early),
      .q(resync_load_reg),
      .mismatch(mismatch[6])
  );

  // Lag of the oldest open crossing behind the current one
  wire [SEQ_W-1:0] advance = closed_through - closed_prev_reg;
  wire [SEQ_W-1:0] lag_short = seq - closed_through;
  wire [  LAG_W:0] lag_sum = {1'b0, lag_reg} + {{LAG_W{1'b0}}, xing_start};
  wire [  LAG_W:0] lag_step = lag_sum - {2'b00, advance};
  reg  [LAG_W-1:0] lag_now;

  // Rebuild the lag from the 8-bit difference while it is known to be short. Elsewhere it is
  // followed step by step, because a margin of up to 255 crossings lets it pass 127.
  always @(*) begin
    if (init_busy_reg || (rebase_reg != 2'b00)) begin
      lag_now = {1'b0, lag_short};
    end else if (lag_step[LAG_W]) begin
      lag_now = {LAG_W{1'b0}};
    end else begin
      lag_now = lag_step[LAG_W-1:0];
    end
  end

  // Check the schedule at every crossing start
  wire           enabled = (watchdog_margin != {MARGIN_W{1'b0}});
  wire [LAG_W:0] lag_limit = DEADLINE_XINGS + {{(LAG_W + 1 - MARGIN_W) {1'b0}}, watchdog_margin};
  wire           lag_stall = ({1'b0, lag_now} > lag_limit);
  wire           check = xing_start && !init_busy_reg && enabled;
  wire           stall = check && (lag_stall || missing_reg);

  always @(*) begin
    lag_next = (lag_now == LAG_MAX) ? LAG_MAX : lag_now;
    rebase_next = {rebase_reg[0], resync_load_reg};

    // Keep the frame report of the last crossing, forgotten by a resync
    missing_next = missing_reg;
    if (resync_load_reg) begin
      missing_next = 1'b0;
    end else if (xing_start) begin
      missing_next = slot_missing_valid && !init_busy_reg;
    end

    // Hold a stall until the resync request in phase 8
    stall_next = stall_reg;
    if (stall) begin
      stall_next = 1'b1;
    end else if (phase == LAST_PHASE) begin
      stall_next = 1'b0;
    end

    resync_next = (phase == ACTION_PHASE) && stall_reg;
  end

  // Voted state
  msf_tmr_reg #(
      .WIDTH(LAG_W),
      .RESET_VALUE({{(LAG_W - 1) {1'b0}}, 1'b1})
  ) u_lag (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(lag_next),
      .q(lag_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(SEQ_W)
  ) u_closed_prev (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(closed_through),
      .q(closed_prev_reg),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(2)
  ) u_rebase (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(rebase_next),
      .q(rebase_reg),
      .mismatch(mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(2)
  ) u_stall (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({stall_next, missing_next}),
      .q({stall_reg, missing_reg}),
      .mismatch(mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(resync_next),
      .q(resync_reg),
      .mismatch(mismatch[4])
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

  assign watchdog_resync_load  = resync_reg;
  assign watchdog_resync_early = resync_next;
  assign vote_mismatch_count   = vote_mismatch_count_reg;

endmodule
