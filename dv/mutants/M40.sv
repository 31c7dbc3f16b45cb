// Miter of planted fault M40

`include "msf_defs.vh"

module msf_m40_miter (
    input       clk,
    input       rst,
    input       init_busy,
    input       i2c_scl,
    input       i2c_sda,
    input [6:0] i2c_addr,
    input [7:0] reg_rd_data,
    input       reg_rd_done
);

  localparam ADDR_W = `MSF_REG_ADDR_W;
  localparam [2:0] IDLE = 3'd0;

  wire              gold_sda_oe;
  wire              gold_wr_valid;
  wire              gold_rd_valid;
  wire [ADDR_W-1:0] gold_addr;
  wire [       7:0] gold_wr_data;
  wire              gold_timeout_valid;
  wire [`MSF_VOTES_I2C_W-1:0] gold_vote_mismatch;
  wire              gate_sda_oe;
  wire              gate_wr_valid;
  wire              gate_rd_valid;
  wire [ADDR_W-1:0] gate_addr;
  wire [       7:0] gate_wr_data;
  wire              gate_timeout_valid;
  wire [`MSF_VOTES_I2C_W-1:0] gate_vote_mismatch;

  // Original and mutated target on the same inputs
  msf_i2c_target gold (
      .clk          (clk),
      .rst          (rst),
      .init_busy    (init_busy),
      .i2c_scl      (i2c_scl),
      .i2c_sda      (i2c_sda),
      .i2c_sda_oe   (gold_sda_oe),
      .i2c_addr     (i2c_addr),
      .reg_wr_valid (gold_wr_valid),
      .reg_rd_valid (gold_rd_valid),
      .reg_addr     (gold_addr),
      .reg_wr_data  (gold_wr_data),
      .reg_rd_data  (reg_rd_data),
      .reg_rd_done  (reg_rd_done),
      .timeout_valid(gold_timeout_valid),
      .vote_mismatch_count(gold_vote_mismatch)
  );

  msf_i2c_target_mutant gate (
      .clk          (clk),
      .rst          (rst),
      .init_busy    (init_busy),
      .i2c_scl      (i2c_scl),
      .i2c_sda      (i2c_sda),
      .i2c_sda_oe   (gate_sda_oe),
      .i2c_addr     (i2c_addr),
      .reg_wr_valid (gate_wr_valid),
      .reg_rd_valid (gate_rd_valid),
      .reg_addr     (gate_addr),
      .reg_wr_data  (gate_wr_data),
      .reg_rd_data  (reg_rd_data),
      .reg_rd_done  (reg_rd_done),
      .timeout_valid(gate_timeout_valid),
      .vote_mismatch_count(gate_vote_mismatch)
  );

  // Mark the cycles after the first reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Reset both copies first. The strap synchronizer and its compare stage
  // have no reset, so they power up alike in both copies.
  always @* begin
    if (!started_reg) begin
      assume (rst);
      assume (gold.u_strap_sync.meta_reg == gate.u_strap_sync.meta_reg);
      assume (gold.u_strap_sync.sync_reg == gate.u_strap_sync.sync_reg);
      assume (gold.strap_prev_reg == gate.strap_prev_reg);
    end
  end

  // Compare every output
  always @* begin
    if (started_reg) begin
      assert (gold_sda_oe == gate_sda_oe);
      assert (gold_wr_valid == gate_wr_valid);
      assert (gold_rd_valid == gate_rd_valid);
      assert (gold_addr == gate_addr);
      assert (gold_wr_data == gate_wr_data);
      assert (gold_timeout_valid == gate_timeout_valid);
      assert (gold_vote_mismatch == gate_vote_mismatch);
    end
  end

  // Relate the register states for the induction. Every voted register
  // matches, except the timer, which may differ only while the state is IDLE.
  always @* begin
    if (started_reg) begin
      assert (gold.state_reg == gate.state_reg);
      assert (gold.bits_reg == gate.bits_reg);
      assert (gold.shift_reg == gate.shift_reg);
      assert (gold.high_reg == gate.high_reg);
      assert (gold.address_reg == gate.address_reg);
      assert (gold.delay_reg == gate.delay_reg);
      assert (gold.plan_reg == gate.plan_reg);
      assert (gold.oe_reg == gate.oe_reg);
      assert (gold.write_reg == gate.write_reg);
      assert (gold.read_reg == gate.read_reg);
      assert (gold.timeout_reg == gate.timeout_reg);
      assert (gold.strap_valid_reg == gate.strap_valid_reg);
      assert (gold.strap_address_reg == gate.strap_address_reg);
      assert (gold.strap_prev_reg == gate.strap_prev_reg);
      assert (gold.vote_mismatch_count_reg == gate.vote_mismatch_count_reg);
      assert (gold.u_sync.meta_reg == gate.u_sync.meta_reg);
      assert (gold.u_sync.sync_reg == gate.u_sync.sync_reg);
      assert (gold.u_strap_sync.meta_reg == gate.u_strap_sync.meta_reg);
      assert (gold.u_strap_sync.sync_reg == gate.u_strap_sync.sync_reg);
      assert (gold.u_scl_filter.count_reg == gate.u_scl_filter.count_reg);
      assert (gold.u_scl_filter.level_reg == gate.u_scl_filter.level_reg);
      assert (gold.u_scl_filter.rise_reg == gate.u_scl_filter.rise_reg);
      assert (gold.u_scl_filter.fall_reg == gate.u_scl_filter.fall_reg);
      assert (gold.u_sda_filter.count_reg == gate.u_sda_filter.count_reg);
      assert (gold.u_sda_filter.level_reg == gate.u_sda_filter.level_reg);
      assert (gold.u_sda_filter.rise_reg == gate.u_sda_filter.rise_reg);
      assert (gold.u_sda_filter.fall_reg == gate.u_sda_filter.fall_reg);
      assert (gold.timer_reg == gate.timer_reg || gold.state_reg == IDLE);
    end
  end

endmodule
