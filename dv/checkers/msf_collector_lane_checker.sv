// Collector lane checker

module msf_collector_lane_checker #(
    parameter NUM_LAYERS = 8,
    parameter BIN_W = 7
) (
    input                  clk,
    input                  rst,
    input                  offer_valid,
    input [           2:0] offer_bank,
    input [NUM_LAYERS-1:0] offer_mask,
    input [           2:0] offer_count,
    input                  close_valid,
    input [           2:0] close_bank,
    input [          15:0] valid_reg,
    input [     BIN_W-1:0] slot_bin_reg  [0:15],
    input [NUM_LAYERS-1:0] slot_mask_reg [0:15],
    input [           2:0] slot_count_reg[0:15],
    input [           3:0] low_index,
    input [           3:0] high_index,
    input                  low_match,
    input                  high_match,
    input                  low_write,
    input                  high_write
);

  wire [NUM_LAYERS-1:0] low_mask = slot_mask_reg[low_index];
  wire [NUM_LAYERS-1:0] high_mask = slot_mask_reg[high_index];

  // Two slots of a bank never hold one bin
  genvar bank;
  for (bank = 0; bank < 8; bank = bank + 1) begin : gen_bank
    assert property (@(posedge clk) disable iff (rst)
        valid_reg[2*bank] && valid_reg[2*bank+1] |->
        slot_bin_reg[2*bank] != slot_bin_reg[2*bank+1])
    else $error("collector lane: bank %0d holds bin %0d twice", bank, slot_bin_reg[2*bank]);
  end

  // Offers never meet the close of their bank
  assert property (@(posedge clk) disable iff (rst)
      offer_valid && close_valid |-> offer_bank != close_bank)
  else $error("collector lane: offer and close of bank %0d", close_bank);

  // Held cells only grow
  assert property (@(posedge clk) disable iff (rst)
      offer_valid && low_match |->
      ((offer_mask & low_mask) == low_mask) && (offer_count >= slot_count_reg[low_index]))
  else $error("collector lane: cell shrank in slot %0d", low_index);

  assert property (@(posedge clk) disable iff (rst)
      offer_valid && high_match |->
      ((offer_mask & high_mask) == high_mask) && (offer_count >= slot_count_reg[high_index]))
  else $error("collector lane: cell shrank in slot %0d", high_index);

  // One slot written per offer
  assert property (@(posedge clk) disable iff (rst) !(low_write && high_write))
  else $error("collector lane: offer written twice");

  // A close frees its bank
  assert property (@(posedge clk) disable iff (rst) close_valid |=> valid_reg[2*$past(
      close_bank
  )+:2] == 2'b00)
  else $error("collector lane: bank %0d not freed", $past(close_bank));

endmodule

bind msf_collector_lane msf_collector_lane_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .BIN_W(BIN_W)
) u_lane_checker (
    .clk(clk),
    .rst(rst),
    .offer_valid(offer_valid_reg),
    .offer_bank(offer_bank),
    .offer_mask(offer_mask_reg),
    .offer_count(offer_count_reg),
    .close_valid(close_valid),
    .close_bank(close_bank),
    .valid_reg(valid_reg),
    .slot_bin_reg(slot_bin_reg),
    .slot_mask_reg(slot_mask_reg),
    .slot_count_reg(slot_count_reg),
    .low_index(low_index),
    .high_index(high_index),
    .low_match(low_match),
    .high_match(high_match),
    .low_write(low_write),
    .high_write(high_write)
);
