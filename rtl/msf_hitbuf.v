// Per-crossing hit buffer

`include "msf_defs.vh"

module msf_hitbuf #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter HB_SLOTS   = 8,
    parameter LAYER_W    = $clog2(NUM_LAYERS),
    parameter STRIP_W    = $clog2(NUM_STRIPS),
    parameter CENT_W     = STRIP_W + 3
) (
    input                                   clk,
    input                                   rst,
    input                                   resync_load_early,
    input                                   xing_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank bits of the crossing numbers select storage.
    input  [                `MSF_SEQ_W-1:0] seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                   s_clu_valid,
    input  [                `MSF_SEQ_W-1:0] s_clu_seq,
    input  [                   LAYER_W-1:0] s_clu_layer,
    input  [                    CENT_W-1:0] s_clu_centroid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank bits of the read crossing select storage.
    input  [                `MSF_SEQ_W-1:0] rd_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    output [       NUM_LAYERS*HB_SLOTS-1:0] rd_valid,
    output [NUM_LAYERS*HB_SLOTS*CENT_W-1:0] rd_centroid,
    output                                  ovf_valid,
    output [                `MSF_SEQ_W-1:0] ovf_seq,
    output [       `MSF_VOTES_HITBUF_W-1:0] vote_mismatch_count
);

  localparam BANKS = `MSF_HB_BANKS;
  localparam BANK_W = `MSF_HB_BANK_W;
  localparam FILL_W = $clog2(HB_SLOTS + 1);
  localparam SLOT_W = $clog2(HB_SLOTS);
  localparam integer SLOTS = HB_SLOTS;
  localparam [FILL_W-1:0] FILL_FULL = SLOTS[FILL_W-1:0];
  localparam NUM_VOTED = 2;
  localparam VOTES_W = `MSF_VOTES_HITBUF_W;

  wire [NUM_VOTED-1:0] mismatch;

  // Keep a copy of the resync
  wire resync_load_reg;

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync_load (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(resync_load_early),
      .q(resync_load_reg),
      .mismatch(mismatch[1])
  );

  // Find the slot of an arriving cluster
  wire [BANK_W-1:0] wr_bank = s_clu_seq[BANK_W-1:0];
  wire [BANK_W-1:0] start_bank = seq[BANK_W-1:0];
  wire [BANK_W-1:0] rd_bank = rd_seq[BANK_W-1:0];
  wire [NUM_LAYERS*FILL_W-1:0] layer_fill;

  // A cluster of the crossing that starts in this cycle lands in its first
  // slot, because the clear of its bank takes effect in the same cycle.
  wire wr_cleared = xing_start && wr_bank == start_bank;
  wire [FILL_W-1:0] wr_fill = wr_cleared ? {FILL_W{1'b0}} : layer_fill[s_clu_layer*FILL_W+:FILL_W];
  wire wr_room = wr_fill < FILL_FULL;

  // Drop the cluster in the merge output with a resync, because its crossing
  // is discarded and must be neither stored nor counted.
  wire wr_valid = s_clu_valid && !resync_load_reg;
  wire wr_en = wr_valid && wr_room;
  wire [SLOT_W-1:0] wr_slot = wr_fill[SLOT_W-1:0];

  genvar gl;
  genvar gs;
  generate
    for (gl = 0; gl < NUM_LAYERS; gl = gl + 1) begin : g_layer
      localparam [LAYER_W-1:0] LAYER_INDEX = gl;
      wire layer_wr_en = wr_en && s_clu_layer == LAYER_INDEX;
      reg [FILL_W-1:0] fill_reg[0:BANKS-1];
      reg [HB_SLOTS-1:0] rd_valid_reg;

      // Clear counts at crossing start, count writes
      always @(posedge clk) begin : fill_update
        integer bank;
        if (rst) begin
          for (bank = 0; bank < BANKS; bank = bank + 1) begin
            fill_reg[bank] <= {FILL_W{1'b0}};
          end
        end else begin
          if (xing_start) begin
            fill_reg[start_bank] <= {FILL_W{1'b0}};
          end
          if (layer_wr_en) begin
            fill_reg[wr_bank] <= wr_fill + {{(FILL_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      assign layer_fill[gl*FILL_W+:FILL_W] = fill_reg[wr_bank];

      // Mark the filled slots of the read crossing
      wire [FILL_W-1:0] rd_fill = fill_reg[rd_bank];

      for (gs = 0; gs < HB_SLOTS; gs = gs + 1) begin : g_slot
        localparam [FILL_W-1:0] SLOT_INDEX = gs;
        reg [CENT_W-1:0] centroid_mem[0:BANKS-1];
        reg [CENT_W-1:0] rd_centroid_reg;

        always @(posedge clk) begin
          if (rst) begin
            rd_valid_reg[gs] <= 1'b0;
          end else begin
            rd_valid_reg[gs] <= rd_fill > SLOT_INDEX;
          end
        end

        // Store the centroid, read the crossing
        always @(posedge clk) begin
          if (layer_wr_en && wr_slot == SLOT_INDEX[SLOT_W-1:0]) begin
            centroid_mem[wr_bank] <= s_clu_centroid;
          end
        end

        always @(posedge clk) begin
          rd_centroid_reg <= centroid_mem[rd_bank];
        end

        assign rd_centroid[(gl*HB_SLOTS+gs)*CENT_W+:CENT_W] = rd_centroid_reg;
      end

      assign rd_valid[gl*HB_SLOTS+:HB_SLOTS] = rd_valid_reg;
    end
  endgenerate

  // Report clusters that find no slot. The report is voted, because its
  // crossing picks the frame that is flagged.
  wire ovf_valid_reg;
  wire [`MSF_SEQ_W-1:0] ovf_seq_reg;
  wire [VOTES_W-1:0] mismatch_sum;
  reg [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_tmr_reg #(
      .WIDTH(1 + `MSF_SEQ_W)
  ) u_overflow (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({wr_valid && !wr_room, s_clu_seq}),
      .q({ovf_valid_reg, ovf_seq_reg}),
      .mismatch(mismatch[0])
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

  assign ovf_valid = ovf_valid_reg;
  assign ovf_seq = ovf_seq_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
