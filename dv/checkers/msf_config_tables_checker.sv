// Strip mask and offset table checker

module msf_config_tables_checker #(
    parameter NUM_PORTS = 4,
    parameter MASK_WORD_INDEX_W = 8,
    parameter OFFSET_INDEX_W = 10
) (
    input                         clk,
    input                         rst,
    input [        NUM_PORTS-1:0] mask_rd_pair,
    input [      2*NUM_PORTS-1:0] mask_rd_bit,
    input                         copy_start,
    input                         mask_wr_en,
    input                         offset_wr_en,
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

  // The scrub reads and writes back only in cycles without a table write
  a_mask_scrub_read :
  assert property (@(posedge clk) disable iff (rst) mask_scrub_read |-> !copy_start && !mask_wr_en);

  a_mask_scrub_write :
  assert property (@(posedge clk) disable iff (rst)
    mask_scrub_fixed |-> mask_scrub_valid && !copy_start && !mask_wr_en);

  a_offset_scrub_read :
  assert property (@(posedge clk) disable iff (rst)
    offset_scrub_read |-> !copy_start && !offset_wr_en);

  a_offset_scrub_write :
  assert property (@(posedge clk) disable iff (rst)
    offset_scrub_fixed |-> offset_scrub_valid && !copy_start && !offset_wr_en);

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
    .OFFSET_INDEX_W(OFFSET_INDEX_W)
) u_config_tables_checker (
    .clk(clk),
    .rst(rst),
    .mask_rd_pair(mask_rd_pair),
    .mask_rd_bit(mask_rd_bit),
    .copy_start(copy_start),
    .mask_wr_en(mask_wr_en),
    .offset_wr_en(offset_wr_en),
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
