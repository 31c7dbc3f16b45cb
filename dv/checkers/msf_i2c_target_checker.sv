// I2C target checker

module msf_i2c_target_checker (
    input       clk,
    input       rst,
    input       init_busy,
    input       scl,
    input       i2c_sda_oe,
    input       timeout,
    input [2:0] state,
    input [3:0] bits,
    input       reg_wr_valid,
    input       reg_rd_valid,
    input       reg_rd_done,
    input       strap_valid,
    input [6:0] strap_address
);

  localparam DONE_LIMIT = 8;

  logic       read_pending;
  logic [3:0] read_age;

  // Track the outstanding register read
  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= 1'b0;
      read_age <= 4'd0;
    end else if (reg_rd_valid) begin
      read_pending <= 1'b1;
      read_age <= 4'd0;
    end else if (reg_rd_done) begin
      read_pending <= 1'b0;
    end else if (read_pending) begin
      read_age <= read_age + 4'd1;
    end
  end

  // SDA is released in reset and initialization
  a_release_reset :
  assert property (@(posedge clk) rst |=> !i2c_sda_oe)
  else $error("i2c target: SDA pulled after reset");

  a_release_init :
  assert property (@(posedge clk) disable iff (rst) init_busy && $past(init_busy) |-> !i2c_sda_oe)
  else $error("i2c target: SDA pulled during initialization");

  // SDA moves only while SCL is low, except when the timeout frees the bus
  a_oe_scl_low :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && i2c_sda_oe != $past(
      i2c_sda_oe
  ) |-> $past(
      !scl || timeout || init_busy
  ))
  else $error("i2c target: SDA changed while SCL was high");

  // One register access at a time
  a_one_access :
  assert property (@(posedge clk) disable iff (rst) !(reg_wr_valid && reg_rd_valid))
  else $error("i2c target: read and write in one cycle");

  a_access_alone :
  assert property (@(posedge clk) disable iff (rst)
    reg_wr_valid || reg_rd_valid |-> !read_pending || reg_rd_done)
  else $error("i2c target: access while a read is in flight");

  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (rst) reg_wr_valid || reg_rd_valid |-> !init_busy)
  else $error("i2c target: register access during initialization");

  // The strap address holds once captured outside initialization
  a_strap_static :
  assert property (@(posedge clk) disable iff (rst)
    !init_busy && $past(!rst && strap_valid) |-> strap_valid && $stable(strap_address))
  else $error("i2c target: strap address changed after initialization");

  // Reads finish within their bound
  a_read_time :
  assert property (@(posedge clk) disable iff (rst) read_pending |-> read_age < DONE_LIMIT)
  else $error("i2c target: read not done within %0d cycles", DONE_LIMIT);

  a_done_pending :
  assert property (@(posedge clk) disable iff (rst) reg_rd_done |-> read_pending)
  else $error("i2c target: read done without a request");

  // The bit count stays within a byte and its acknowledge
  a_bits_range :
  assert property (@(posedge clk) disable iff (rst) bits <= 4'd9)
  else $error("i2c target: bit count %0d", bits);

  // A timeout leaves the target idle with SDA released
  a_timeout_idle :
  assert property (@(posedge clk) disable iff (rst) timeout |=> state == 3'd0 && !i2c_sda_oe)
  else $error("i2c target: not idle after a timeout");

endmodule

bind msf_i2c_target msf_i2c_target_checker u_i2c_target_checker (
    .clk         (clk),
    .rst         (rst),
    .init_busy   (init_busy),
    .scl         (scl),
    .i2c_sda_oe  (i2c_sda_oe),
    .timeout     (timeout),
    .state       (state_reg),
    .bits        (bits_reg),
    .reg_wr_valid(reg_wr_valid),
    .reg_rd_valid(reg_rd_valid),
    .reg_rd_done (reg_rd_done),
    .strap_valid (strap_valid_reg),
    .strap_address(strap_address_reg)
);
