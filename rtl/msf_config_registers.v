// Banked and global configuration registers

`include "msf_defs.vh"

module msf_config_registers #(
    parameter NUM_LAYERS = 8,
    parameter LAYER_W = $clog2(NUM_LAYERS)
) (
    input                              clk,
    input                              rst,
    input                              copy_start,
    input                              live_bank,
    input                              addr_bank,
    input  [              LAYER_W-1:0] z_layer,
    input                              high_byte,
    input  [                      3:0] coef_byte,
    input  [                      7:0] access_data,
    input                              wr_z_pos,
    input                              wr_threshold,
    input                              wr_cluster_width,
    input                              wr_road_width,
    input                              wr_min_layers,
    input                              wr_qual_layers,
    input                              wr_qual_chi2,
    input                              wr_orbit_length,
    input                              wr_bcr_value,
    input                              wr_cal_delay,
    input                              wr_watchdog,
    input                              wr_scrub,
    input                              wr_coef_stage,
    input                              status_read,
    input                              apply_refuse,
    output [2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    output [        2*`MSF_CFG4_W-1:0] threshold,
    output [        2*`MSF_CFG4_W-1:0] cluster_width,
    output [        2*`MSF_ROAD_W-1:0] road_width,
    output [        2*`MSF_CFG4_W-1:0] min_layers,
    output [        2*`MSF_CFG4_W-1:0] qual_layers,
    output [    2*`MSF_CHI2_CUT_W-1:0] qual_chi2,
    output [          `MSF_BCID_W-1:0] orbit_length,
    output [          `MSF_BCID_W-1:0] bcr_value,
    output [                      7:0] cal_delay,
    output [                      7:0] watchdog_margin,
    output                             scrub_enable,
    output                             orbit_refused,
    output                             apply_refused,
    output [      `MSF_COEF_SET_W-9:0] coef_stage,
    output [                     14:0] mismatch
);

  localparam BCID_W = `MSF_BCID_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam ROAD_W = `MSF_ROAD_W;
  localparam CHI2_CUT_W = `MSF_CHI2_CUT_W;
  localparam Z_W = `MSF_Z_W;
  localparam Z_HALF = NUM_LAYERS * Z_W;
  localparam STAGE_W = `MSF_COEF_SET_W - 8;
  localparam REFUSED_W = 2;
  localparam STAGES_W = 16;
  localparam [BCID_W-1:0] ORBIT_MIN = `MSF_ORBIT_MIN;
  localparam [BCID_W-1:0] ORBIT_RESET = `MSF_ORBIT_RESET;
  localparam [7:0] ORBIT_RESET_LOW = ORBIT_RESET[7:0];

  // Banked registers
  wire [2*NUM_LAYERS*Z_W-1:0] z_pos_reg;
  reg [2*NUM_LAYERS*Z_W-1:0] z_pos_next;
  wire [2*CFG4_W-1:0] threshold_reg;
  reg [2*CFG4_W-1:0] threshold_next;
  wire [2*CFG4_W-1:0] cluster_width_reg;
  reg [2*CFG4_W-1:0] cluster_width_next;
  wire [2*ROAD_W-1:0] road_width_reg;
  reg [2*ROAD_W-1:0] road_width_next;
  wire [2*CFG4_W-1:0] min_layers_reg;
  reg [2*CFG4_W-1:0] min_layers_next;
  wire [2*CFG4_W-1:0] qual_layers_reg;
  reg [2*CFG4_W-1:0] qual_layers_next;
  wire [2*CHI2_CUT_W-1:0] qual_chi2_reg;
  reg [2*CHI2_CUT_W-1:0] qual_chi2_next;

  // Global registers
  wire [BCID_W-1:0] orbit_length_reg;
  reg [BCID_W-1:0] orbit_length_next;
  wire [BCID_W-1:0] bcr_value_reg;
  reg [BCID_W-1:0] bcr_value_next;
  wire [7:0] cal_delay_reg;
  reg [7:0] cal_delay_next;
  wire [7:0] watchdog_reg;
  reg [7:0] watchdog_next;
  wire scrub_reg;
  reg scrub_next;
  wire orbit_refused_reg;
  reg orbit_refused_next;
  wire apply_refused_reg;
  reg apply_refused_next;
  wire [7:0] orbit_stage_reg;
  reg [7:0] orbit_stage_next;
  wire [7:0] bcr_stage_reg;
  reg [7:0] bcr_stage_next;

  // Coefficient staging
  wire [STAGE_W-1:0] coef_stage_reg;
  reg [STAGE_W-1:0] coef_stage_next;

  wire freed_bank = !live_bank;
  wire [LAYER_W:0] z_bank_layer = {addr_bank, z_layer};

  // Write the banked registers
  always @(*) begin
    z_pos_next = z_pos_reg;
    threshold_next = threshold_reg;
    cluster_width_next = cluster_width_reg;
    road_width_next = road_width_reg;
    min_layers_next = min_layers_reg;
    qual_layers_next = qual_layers_reg;
    qual_chi2_next = qual_chi2_reg;

    // Copy the live bank into the freed bank
    if (copy_start) begin
      z_pos_next[freed_bank*Z_HALF+:Z_HALF] = z_pos_reg[live_bank*Z_HALF+:Z_HALF];
      threshold_next[freed_bank*CFG4_W+:CFG4_W] = threshold_reg[live_bank*CFG4_W+:CFG4_W];
      cluster_width_next[freed_bank*CFG4_W+:CFG4_W] = cluster_width_reg[live_bank*CFG4_W+:CFG4_W];
      road_width_next[freed_bank*ROAD_W+:ROAD_W] = road_width_reg[live_bank*ROAD_W+:ROAD_W];
      min_layers_next[freed_bank*CFG4_W+:CFG4_W] = min_layers_reg[live_bank*CFG4_W+:CFG4_W];
      qual_layers_next[freed_bank*CFG4_W+:CFG4_W] = qual_layers_reg[live_bank*CFG4_W+:CFG4_W];
      qual_chi2_next[freed_bank*CHI2_CUT_W+:CHI2_CUT_W] = qual_chi2_reg[live_bank*CHI2_CUT_W+:CHI2_CUT_W];
    end

    // Apply a register write
    if (wr_z_pos) begin
      z_pos_next[z_bank_layer*Z_W+:Z_W] = access_data;
    end
    if (wr_threshold) begin
      threshold_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
    end
    if (wr_cluster_width) begin
      cluster_width_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
    end
    if (wr_road_width) begin
      road_width_next[addr_bank*ROAD_W+:ROAD_W] = access_data;
    end
    if (wr_min_layers) begin
      min_layers_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
    end
    if (wr_qual_layers) begin
      qual_layers_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
    end
    if (wr_qual_chi2) begin
      qual_chi2_next[addr_bank*CHI2_CUT_W+:CHI2_CUT_W] = access_data;
    end
  end

  msf_tmr_reg #(
      .WIDTH(2 * NUM_LAYERS * Z_W)
  ) u_z_pos (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(z_pos_next),
      .q(z_pos_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_threshold (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(threshold_next),
      .q(threshold_reg),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_cluster_width (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cluster_width_next),
      .q(cluster_width_reg),
      .mismatch(mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(2 * ROAD_W)
  ) u_road_width (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(road_width_next),
      .q(road_width_reg),
      .mismatch(mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_min_layers (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(min_layers_next),
      .q(min_layers_reg),
      .mismatch(mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_qual_layers (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(qual_layers_next),
      .q(qual_layers_reg),
      .mismatch(mismatch[5])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CHI2_CUT_W)
  ) u_qual_chi2 (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(qual_chi2_next),
      .q(qual_chi2_reg),
      .mismatch(mismatch[6])
  );

  // Write the global registers
  wire [BCID_W-1:0] orbit_written = {access_data[BCID_W-9:0], orbit_stage_reg};

  always @(*) begin
    orbit_length_next = orbit_length_reg;
    bcr_value_next = bcr_value_reg;
    cal_delay_next = cal_delay_reg;
    watchdog_next = watchdog_reg;
    scrub_next = scrub_reg;
    orbit_refused_next = orbit_refused_reg;
    apply_refused_next = apply_refused_reg;
    orbit_stage_next = orbit_stage_reg;
    bcr_stage_next = bcr_stage_reg;

    // Clear the refusal flags when STATUS is read
    if (status_read) begin
      orbit_refused_next = 1'b0;
      apply_refused_next = 1'b0;
    end

    // Flag a refused apply
    if (apply_refuse) begin
      apply_refused_next = 1'b1;
    end

    // Stage low bytes, commit on the high byte
    if (wr_orbit_length) begin
      if (!high_byte) begin
        orbit_stage_next = access_data;
      end else if (orbit_written < ORBIT_MIN) begin
        orbit_refused_next = 1'b1;
      end else begin
        orbit_length_next = orbit_written;
      end
    end
    if (wr_bcr_value) begin
      if (!high_byte) begin
        bcr_stage_next = access_data;
      end else begin
        bcr_value_next = {access_data[BCID_W-9:0], bcr_stage_reg};
      end
    end
    if (wr_cal_delay) begin
      cal_delay_next = access_data;
    end
    if (wr_watchdog) begin
      watchdog_next = access_data;
    end
    if (wr_scrub) begin
      scrub_next = access_data[0];
    end
  end

  msf_tmr_reg #(
      .WIDTH(BCID_W),
      .RESET_VALUE(ORBIT_RESET)
  ) u_orbit_length (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(orbit_length_next),
      .q(orbit_length_reg),
      .mismatch(mismatch[7])
  );

  msf_tmr_reg #(
      .WIDTH(BCID_W)
  ) u_bcr_value (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(bcr_value_next),
      .q(bcr_value_reg),
      .mismatch(mismatch[8])
  );

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_cal_delay (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cal_delay_next),
      .q(cal_delay_reg),
      .mismatch(mismatch[9])
  );

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_watchdog (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(watchdog_next),
      .q(watchdog_reg),
      .mismatch(mismatch[10])
  );

  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_scrub (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(scrub_next),
      .q(scrub_reg),
      .mismatch(mismatch[11])
  );

  msf_tmr_reg #(
      .WIDTH(REFUSED_W)
  ) u_refused (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({orbit_refused_next, apply_refused_next}),
      .q({orbit_refused_reg, apply_refused_reg}),
      .mismatch(mismatch[12])
  );

  // The stages start at the low bytes of the reset values, so a lone high-byte
  // write keeps the low byte
  msf_tmr_reg #(
      .WIDTH(STAGES_W),
      .RESET_VALUE({ORBIT_RESET_LOW, 8'd0})
  ) u_stages (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({orbit_stage_next, bcr_stage_next}),
      .q({orbit_stage_reg, bcr_stage_reg}),
      .mismatch(mismatch[13])
  );

  // Collect coefficient bytes 0 to 13
  always @(*) begin
    coef_stage_next = coef_stage_reg;
    if (wr_coef_stage) begin
      coef_stage_next[coef_byte*8+:8] = access_data;
    end
  end

  msf_tmr_reg #(
      .WIDTH(STAGE_W)
  ) u_coef_stage (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(coef_stage_next),
      .q(coef_stage_reg),
      .mismatch(mismatch[14])
  );

  assign z_pos = z_pos_reg;
  assign threshold = threshold_reg;
  assign cluster_width = cluster_width_reg;
  assign road_width = road_width_reg;
  assign min_layers = min_layers_reg;
  assign qual_layers = qual_layers_reg;
  assign qual_chi2 = qual_chi2_reg;
  assign orbit_length = orbit_length_reg;
  assign bcr_value = bcr_value_reg;
  assign cal_delay = cal_delay_reg;
  assign watchdog_margin = watchdog_reg;
  assign scrub_enable = scrub_reg;
  assign orbit_refused = orbit_refused_reg;
  assign apply_refused = apply_refused_reg;
  assign coef_stage = coef_stage_reg;

endmodule
