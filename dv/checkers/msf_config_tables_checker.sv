// Strip mask and offset table checker

module msf_config_tables_checker #(
    parameter NUM_PORTS = 4,
    parameter MASK_WORD_INDEX_W = 8,
    parameter OFFSET_INDEX_W = 10,
    parameter WORD_W = 32,
    parameter OFFSET_W = 13
) (
    input                         clk,
    input                         rst,
    input [        NUM_PORTS-1:0] mask_rd_pair,
    input [      2*NUM_PORTS-1:0] mask_rd_bit,
    input                         copy_start,
    input                         mask_wr_en,
    input                         offset_wr_en,
    input [MASK_WORD_INDEX_W-2:0] access_mask_word,
    input [   OFFSET_INDEX_W-1:0] access_offset_item,
    input                         mask_pending_valid,
    input [MASK_WORD_INDEX_W-2:0] mask_pending_word,
    input                         offset_pending_valid,
    input [   OFFSET_INDEX_W-1:0] offset_pending_item,
    input [           WORD_W-1:0] even_merged_base,
    input [           WORD_W-1:0] even_pending_data,
    input [         OFFSET_W-1:0] offset_merged_base,
    input [         OFFSET_W-1:0] offset_pending_data,
    input                         mask_scrub_read,
    input                         mask_scrub_fixed,
    input                         mask_scrub_valid,
    input [MASK_WORD_INDEX_W-1:0] mask_scrub_index,
    input [MASK_WORD_INDEX_W-1:0] mask_scrub_ptr,
    input                         offset_scrub_read,
    input                         offset_scrub_fixed,
    input                         offset_scrub_valid,
    input [   OFFSET_INDEX_W-1:0] offset_scrub_index,
    input [   OFFSET_INDEX_W-1:0] offset_scrub_ptr
);

  // A single-strip read returns no second mask bit
  logic [NUM_PORTS-1:0] second_bit;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      second_bit[port] = mask_rd_bit[2*port+1];
    end
  end

  a_mask_single_second :
  assert property (@(posedge clk) disable iff (rst) (second_bit & ~$past(mask_rd_pair)) == '0);

  // The second half of a byte write follows its first half
  a_mask_pending :
  assert property (@(posedge clk) disable iff (rst) mask_pending_valid |-> $past(
      mask_wr_en
  ) && mask_pending_word == $past(
      access_mask_word
  ));

  a_offset_pending :
  assert property (@(posedge clk) disable iff (rst) offset_pending_valid |-> $past(
      offset_wr_en
  ) && offset_pending_item == $past(
      access_offset_item
  ));

  // The bank copy never meets the second half of a byte write, which it
  // would overrule
  a_mask_pending_copy :
  assert property (@(posedge clk) disable iff (rst) !(copy_start && mask_pending_valid));

  a_offset_pending_copy :
  assert property (@(posedge clk) disable iff (rst) !(copy_start && offset_pending_valid));

  // A second write to a word in the cycle after the first merges into the
  // pending word, not the stale stored one
  a_mask_back_to_back :
  assert property (@(posedge clk) disable iff (rst)
    mask_wr_en && mask_pending_valid && access_mask_word == mask_pending_word |->
    even_merged_base == even_pending_data);

  a_offset_back_to_back :
  assert property (@(posedge clk) disable iff (rst)
    offset_wr_en && offset_pending_valid && access_offset_item == offset_pending_item |->
    offset_merged_base == offset_pending_data);

  // The scrub reads and writes back only in cycles without a table write
  a_mask_scrub_read :
  assert property (@(posedge clk) disable iff (rst)
    mask_scrub_read |-> !copy_start && !mask_pending_valid);

  a_mask_scrub_write :
  assert property (@(posedge clk) disable iff (rst)
    mask_scrub_fixed |-> mask_scrub_valid && !copy_start && !mask_pending_valid);

  a_offset_scrub_read :
  assert property (@(posedge clk) disable iff (rst)
    offset_scrub_read |-> !copy_start && !offset_pending_valid);

  a_offset_scrub_write :
  assert property (@(posedge clk) disable iff (rst)
    offset_scrub_fixed |-> offset_scrub_valid && !copy_start && !offset_pending_valid);

  // A word in the write-back stage was read in the previous cycle
  a_mask_scrub_stage :
  assert property (@(posedge clk) disable iff (rst) mask_scrub_valid |-> $past(
      mask_scrub_read
  ) && mask_scrub_index == $past(
      mask_scrub_ptr
  ));

  a_offset_scrub_stage :
  assert property (@(posedge clk) disable iff (rst) offset_scrub_valid |-> $past(
      offset_scrub_read
  ) && offset_scrub_index == $past(
      offset_scrub_ptr
  ));

endmodule

bind msf_config_tables msf_config_tables_checker #(
    .NUM_PORTS(NUM_PORTS),
    .MASK_WORD_INDEX_W(MASK_WORD_INDEX_W),
    .OFFSET_INDEX_W(OFFSET_INDEX_W),
    .WORD_W(WORD_W),
    .OFFSET_W(OFFSET_W)
) u_config_tables_checker (
    .clk(clk),
    .rst(rst),
    .mask_rd_pair(mask_rd_pair),
    .mask_rd_bit(mask_rd_bit),
    .copy_start(copy_start),
    .mask_wr_en(mask_wr_en),
    .offset_wr_en(offset_wr_en),
    .access_mask_word(access_mask_word),
    .access_offset_item(access_offset_item),
    .mask_pending_valid(mask_pending_valid),
    .mask_pending_word(mask_pending_word),
    .offset_pending_valid(offset_pending_valid),
    .offset_pending_item(offset_pending_item),
    .even_merged_base(access_even_word),
    .even_pending_data(even_pending_data),
    .offset_merged_base(access_offset_word),
    .offset_pending_data(offset_pending_data),
    .mask_scrub_read(mask_scrub_read),
    .mask_scrub_fixed(mask_scrub_fixed),
    .mask_scrub_valid(mask_scrub_valid),
    .mask_scrub_index(mask_scrub_index),
    .mask_scrub_ptr(mask_scrub_ptr),
    .offset_scrub_read(offset_scrub_read),
    .offset_scrub_fixed(offset_scrub_fixed),
    .offset_scrub_valid(offset_scrub_valid),
    .offset_scrub_index(offset_scrub_index),
    .offset_scrub_ptr(offset_scrub_ptr)
);
