// Coefficient table checker

`include "msf_defs.vh"

module msf_config_coef_checker #(
    parameter NUM_LAYERS  = 8,
    parameter COEF_ADDR_W = NUM_LAYERS + 1
) (
    input                   clk,
    input                   rst,
    input                   init_busy,
    input                   coef_rd_valid,
    input                   coef_rd_bank,
    input [ NUM_LAYERS-1:0] coef_rd_mask,
    input                   reg_rd_en,
    input [COEF_ADDR_W-1:0] reg_rd_addr,
    input                   ram_rd_en,
    input [COEF_ADDR_W-1:0] ram_rd_addr,
    input                   ram_wr_en,
    input [COEF_ADDR_W-1:0] ram_wr_addr,
    input                   init_write,
    input                   init_done,
    input                   commit_en,
    input                   copy_active,
    input                   copy_read,
    input                   copy_write,
    input                   scrub_read,
    input                   scrub_fixed,
    input                   scrub_rd_valid,
    input                   scrub_wb_valid,
    input [COEF_ADDR_W-1:0] scrub_wb_index,
    input                   other_write
);

  // The fitter owns the read port, and a register read comes next
  a_fitter_read :
  assert property (@(posedge clk) disable iff (rst)
    coef_rd_valid |-> ram_rd_en && ram_rd_addr == {coef_rd_bank, coef_rd_mask});

  a_register_read :
  assert property (@(posedge clk) disable iff (rst)
    reg_rd_en |-> !coef_rd_valid && ram_rd_en && ram_rd_addr == reg_rd_addr);

  // Initialization writes every word before it ends
  a_init_done :
  assert property (@(posedge clk) disable iff (rst) $fell(init_busy) |-> init_done);

  a_init_alone :
  assert property (@(posedge clk) disable iff (rst) init_write |-> !commit_en);

  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (rst) ram_wr_en && init_busy |-> init_write);

  // The copy uses only free read cycles
  a_copy_read_free :
  assert property (@(posedge clk) disable iff (rst)
    copy_read |-> !coef_rd_valid && !reg_rd_en && copy_active);

  a_copy_write_alone :
  assert property (@(posedge clk) disable iff (rst) copy_write |-> !commit_en && !init_write);

  // The scrub takes only cycles that nothing else uses. Its own write-back of
  // the previous word may share the cycle, because the RAM has a separate
  // write port.
  a_scrub_read_free :
  assert property (@(posedge clk) disable iff (rst)
    scrub_read |-> !coef_rd_valid && !reg_rd_en && !copy_active && !init_busy &&
    !(ram_wr_en && !scrub_fixed));

  a_scrub_write_alone :
  assert property (@(posedge clk) disable iff (rst)
    scrub_fixed |-> !init_write && !copy_write && !commit_en && ram_wr_addr == scrub_wb_index);

  // No other write reaches the table between a scrub read and its write-back
  a_scrub_window :
  assert property (@(posedge clk) disable iff (rst) scrub_fixed |-> !other_write && $past(
      !other_write
  ) && $past(
      !other_write, 2
  ));

  a_scrub_stages :
  assert property (@(posedge clk) disable iff (rst) scrub_wb_valid |-> $past(scrub_rd_valid));

endmodule

bind msf_config_coef msf_config_coef_checker #(
    .NUM_LAYERS (NUM_LAYERS),
    .COEF_ADDR_W(COEF_ADDR_W)
) u_config_coef_checker (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .coef_rd_valid(coef_rd_valid),
    .coef_rd_bank(coef_rd_bank),
    .coef_rd_mask(coef_rd_mask),
    .reg_rd_en(reg_rd_en),
    .reg_rd_addr(reg_rd_addr),
    .ram_rd_en(ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .init_write(init_write),
    .init_done(init_done_state),
    .commit_en(commit_en),
    .copy_active(copy_active),
    .copy_read(copy_read),
    .copy_write(copy_wr_valid),
    .scrub_read(scrub_read),
    .scrub_fixed(scrub_fixed),
    .scrub_rd_valid(scrub_rd_valid),
    .scrub_wb_valid(scrub_wb_valid),
    .scrub_wb_index(scrub_wb_index),
    .other_write(other_write)
);
