// Crossing timer

`include "msf_defs.vh"

module msf_timer (
    input                                          clk,
    input                                          rst,
    input  [                      `MSF_BCID_W-1:0] orbit_length,
    input  [                      `MSF_BCID_W-1:0] bcr_value,
    input                                          bcr_load,
    output [                     `MSF_PHASE_W-1:0] phase,
    output                                         xing_start,
    output [                       `MSF_SEQ_W-1:0] seq,
    output [                      `MSF_BCID_W-1:0] bcid,
    output [                       `MSF_BCR_W-1:0] bcr_count,
    output                                         init_busy,
    output [                       `MSF_SEQ_W-1:0] first_live,
    output [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history
);

  localparam PHASE_W = `MSF_PHASE_W;
  localparam SEQ_W = `MSF_SEQ_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam BCR_W = `MSF_BCR_W;
  localparam ENTRY_W = `MSF_HIST_ENTRY_W;
  localparam HIST_W = `MSF_HIST_DEPTH * ENTRY_W;
  localparam [PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [SEQ_W-1:0] LAST_INIT_SEQ = `MSF_INIT_XINGS - 1;
  localparam [SEQ_W-1:0] FIRST_LIVE_RESET = `MSF_INIT_XINGS;

  reg  [PHASE_W-1:0] phase_reg;
  reg  [PHASE_W-1:0] phase_next;
  reg                xing_start_reg;
  reg                xing_start_next;
  reg  [  SEQ_W-1:0] seq_reg;
  reg  [  SEQ_W-1:0] seq_next;
  reg  [ BCID_W-1:0] bcid_reg;
  reg  [ BCID_W-1:0] bcid_next;
  reg  [  BCR_W-1:0] bcr_count_reg;
  reg  [  BCR_W-1:0] bcr_count_next;
  reg                init_busy_reg;
  reg                init_busy_next;
  reg  [  SEQ_W-1:0] first_live_reg;
  reg  [  SEQ_W-1:0] first_live_next;
  reg  [ HIST_W-1:0] history_reg;
  reg  [ HIST_W-1:0] history_next;

  wire               last_phase = (phase_reg == LAST_PHASE);

  // Wrap at or past the orbit end. A shorter orbit length written in
  // mid-orbit then takes effect at the next crossing instead of after 4096.
  wire               orbit_end = ({1'b0, bcid_reg} + 1'b1 >= {1'b0, orbit_length});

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

      // Push the new crossing, marked valid only once it is live
      history_next = {history_reg[HIST_W-ENTRY_W-1:0], !init_busy_next, bcr_count_next, bcid_next};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {PHASE_W{1'b0}};
      xing_start_reg <= 1'b1;
      seq_reg <= {SEQ_W{1'b0}};
      bcid_reg <= {BCID_W{1'b0}};
      bcr_count_reg <= {BCR_W{1'b0}};
      init_busy_reg <= 1'b1;
      first_live_reg <= FIRST_LIVE_RESET;
      history_reg <= {HIST_W{1'b0}};
    end else begin
      phase_reg <= phase_next;
      xing_start_reg <= xing_start_next;
      seq_reg <= seq_next;
      bcid_reg <= bcid_next;
      bcr_count_reg <= bcr_count_next;
      init_busy_reg <= init_busy_next;
      first_live_reg <= first_live_next;
      history_reg <= history_next;
    end
  end

  assign phase = phase_reg;
  assign xing_start = xing_start_reg;
  assign seq = seq_reg;
  assign bcid = bcid_reg;
  assign bcr_count = bcr_count_reg;
  assign init_busy = init_busy_reg;
  assign first_live = first_live_reg;
  assign history = history_reg;

endmodule
