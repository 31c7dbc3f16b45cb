// Candidate slots of one slope lane

`include "msf_defs.vh"

module msf_collector_lane #(
    parameter NUM_LAYERS = 8,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter LANE_INDEX = 0,
    parameter SLOPE_W = $clog2(NUM_SLOPES),
    parameter BIN_W = $clog2(NUM_BINS),
    parameter LAYER_CNT_W = $clog2(NUM_LAYERS + 1),
    parameter KEY_W = 1 + LAYER_CNT_W + `MSF_VOTE_COUNT_W + SLOPE_W + BIN_W
) (
    input clk,
    input rst,
    input resync_load,
    input offer_valid,
    input [`MSF_ACC_BANK_W-1:0] offer_bank,
    input [BIN_W-1:0] offer_bin,
    input [NUM_LAYERS-1:0] offer_mask,
    input [`MSF_VOTE_COUNT_W-1:0] offer_count,
    input close_valid,
    input [`MSF_ACC_BANK_W-1:0] close_bank,
    output [2*KEY_W-1:0] snap_key
);

  localparam COUNT_W = `MSF_VOTE_COUNT_W;
  localparam BANK_W = `MSF_ACC_BANK_W;
  localparam SLOT_W = BANK_W + 1;
  localparam NUM_SLOTS = 2 * `MSF_ACC_BANKS;
  localparam RANK_W = LAYER_CNT_W + COUNT_W + BIN_W;
  localparam [SLOPE_W-1:0] LANE_SLOPE = LANE_INDEX[SLOPE_W-1:0];

  reg offer_valid_reg;
  reg [BIN_W-1:0] offer_bin_reg;
  reg [NUM_LAYERS-1:0] offer_mask_reg;
  reg [COUNT_W-1:0] offer_count_reg;
  reg [NUM_SLOTS-1:0] valid_reg;
  reg [NUM_SLOTS-1:0] valid_next;
  reg [BIN_W-1:0] slot_bin_reg[0:NUM_SLOTS-1];
  reg [NUM_LAYERS-1:0] slot_mask_reg[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] slot_count_reg[0:NUM_SLOTS-1];
  reg [2*KEY_W-1:0] snap_key_reg;

  function [LAYER_CNT_W-1:0] layer_count;
    input [NUM_LAYERS-1:0] mask;
    integer layer;
    begin
      layer_count = {LAYER_CNT_W{1'b0}};
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        layer_count = layer_count + {{(LAYER_CNT_W - 1) {1'b0}}, mask[layer]};
      end
    end
  endfunction

  // Register the offer in the lane
  // The offer bank, the close and its bank arrive registered and voted from
  // the collector, in the cycle of the registered offer.
  always @(posedge clk) begin
    if (rst) begin
      offer_valid_reg <= 1'b0;
    end else begin
      offer_valid_reg <= offer_valid && !resync_load;
    end
  end

  always @(posedge clk) begin
    offer_bin_reg   <= offer_bin;
    offer_mask_reg  <= offer_mask;
    offer_count_reg <= offer_count;
  end

  // Address both slots of the offered bank
  wire [SLOT_W-1:0] low_index = {offer_bank, 1'b0};
  wire [SLOT_W-1:0] high_index = {offer_bank, 1'b1};

  wire low_held = valid_reg[low_index];
  wire high_held = valid_reg[high_index];
  wire [BIN_W-1:0] low_bin = slot_bin_reg[low_index];
  wire [BIN_W-1:0] high_bin = slot_bin_reg[high_index];

  // Rank the offer and both slots
  wire [RANK_W-1:0] offer_rank = {layer_count(offer_mask_reg), offer_count_reg, ~offer_bin_reg};
  wire [RANK_W-1:0] low_rank = {
    layer_count(slot_mask_reg[low_index]), slot_count_reg[low_index], ~low_bin
  };
  wire [RANK_W-1:0] high_rank = {
    layer_count(slot_mask_reg[high_index]), slot_count_reg[high_index], ~high_bin
  };

  // Match the offered bin
  wire low_match = low_held && (low_bin == offer_bin_reg);
  wire high_match = high_held && (high_bin == offer_bin_reg);

  // Pick the weaker slot, an empty one first
  wire victim_high = low_held && (!high_held || (high_rank < low_rank));
  wire victim_held = victim_high ? high_held : low_held;
  wire [RANK_W-1:0] victim_rank = victim_high ? high_rank : low_rank;
  wire replace = !victim_held || (offer_rank > victim_rank);

  wire low_write = offer_valid_reg && (low_match || (!high_match && replace && !victim_high));
  wire high_write = offer_valid_reg && (high_match || (!low_match && replace && victim_high));

  // Update the slot valid bits
  always @(*) begin
    valid_next = valid_reg;
    if (low_write) begin
      valid_next[low_index] = 1'b1;
    end
    if (high_write) begin
      valid_next[high_index] = 1'b1;
    end

    // Free the closed bank
    if (close_valid) begin
      valid_next[{close_bank, 1'b0}] = 1'b0;
      valid_next[{close_bank, 1'b1}] = 1'b0;
    end

    // Free every slot on a resync
    if (resync_load) begin
      valid_next = {NUM_SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // Store the offered cell
  always @(posedge clk) begin
    if (low_write) begin
      slot_bin_reg[low_index]   <= offer_bin_reg;
      slot_mask_reg[low_index]  <= offer_mask_reg;
      slot_count_reg[low_index] <= offer_count_reg;
    end
    if (high_write) begin
      slot_bin_reg[high_index]   <= offer_bin_reg;
      slot_mask_reg[high_index]  <= offer_mask_reg;
      slot_count_reg[high_index] <= offer_count_reg;
    end
  end

  // Build the keys of the closed bank
  wire [SLOT_W-1:0] snap_low_index = {close_bank, 1'b0};
  wire [SLOT_W-1:0] snap_high_index = {close_bank, 1'b1};

  wire [LAYER_CNT_W-1:0] snap_low_layers = layer_count(slot_mask_reg[snap_low_index]);
  wire [LAYER_CNT_W-1:0] snap_high_layers = layer_count(slot_mask_reg[snap_high_index]);

  wire [KEY_W-1:0] snap_low_key = {
    1'b1,
    snap_low_layers,
    slot_count_reg[snap_low_index],
    ~LANE_SLOPE,
    ~slot_bin_reg[snap_low_index]
  };
  wire [KEY_W-1:0] snap_high_key = {
    1'b1,
    snap_high_layers,
    slot_count_reg[snap_high_index],
    ~LANE_SLOPE,
    ~slot_bin_reg[snap_high_index]
  };

  // Capture the snapshot at the close
  always @(posedge clk) begin
    if (close_valid) begin
      snap_key_reg[KEY_W-1:0] <= valid_reg[snap_low_index] ? snap_low_key : {KEY_W{1'b0}};
      snap_key_reg[2*KEY_W-1:KEY_W] <= valid_reg[snap_high_index] ? snap_high_key : {KEY_W{1'b0}};
    end
  end

  assign snap_key = snap_key_reg;

endmodule
