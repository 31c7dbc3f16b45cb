// Configuration banks and register map

`include "msf_defs.vh"

module msf_config #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS = 4,
    parameter NUM_SLOPES = 64,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter SLOPE_W = $clog2(NUM_SLOPES),
    parameter CENT_W = STRIP_W + 3,
    parameter OFFSET_W = CENT_W + 1
) (
    input                                         clk,
    input                                         rst,
    input                                         init_busy,
    input                                         xing_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low sequence bits index the crossing table.
    input  [                      `MSF_SEQ_W-1:0] seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                         reg_wr_valid,
    input                                         reg_rd_valid,
    input  [                 `MSF_REG_ADDR_W-1:0] reg_addr,
    input  [                                 7:0] reg_wr_data,
    output [                                 7:0] reg_rd_data,
    output                                        reg_rd_done,
    input                                         apply_receive,
    input                                         apply_load,
    input                                         resync_load,
    output                                        apply_accepted_valid,
    output                                        apply_refused_valid,
    input  [    `MSF_NUM_COUNTERS*`MSF_CNT_W-1:0] counters,
    output [                   `MSF_HB_BANKS-1:0] xing_bank,
    output [      `MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    output [                   `MSF_HB_BANKS-1:0] xing_epoch_first,
    input  [                       NUM_PORTS-1:0] mask_rd_bank,
    input  [               NUM_PORTS*LAYER_W-1:0] mask_rd_layer,
    input  [               NUM_PORTS*STRIP_W-1:0] mask_rd_strip,
    output [                       NUM_PORTS-1:0] mask_rd_bit,
    output [2*NUM_LAYERS*NUM_SLOPES*OFFSET_W-1:0] offsets,
    output [           2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    output [                   2*`MSF_CFG4_W-1:0] threshold,
    output [                   2*`MSF_CFG4_W-1:0] cluster_width,
    output [                   2*`MSF_ROAD_W-1:0] road_width,
    output [                   2*`MSF_CFG4_W-1:0] min_layers,
    output [                   2*`MSF_CFG4_W-1:0] qual_layers,
    output [               2*`MSF_CHI2_CUT_W-1:0] qual_chi2,
    input                                         coef_rd_valid,
    input                                         coef_rd_bank,
    input  [                      NUM_LAYERS-1:0] coef_rd_mask,
    output [                 `MSF_COEF_SET_W-1:0] coef_rd_data,
    output [                     `MSF_BCID_W-1:0] orbit_length,
    output [                     `MSF_BCID_W-1:0] bcr_value,
    output [                                 7:0] cal_delay,
    output [                                 7:0] watchdog_margin,
    output                                        scrub_enable
);

  localparam ADDR_W = `MSF_REG_ADDR_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam ROAD_W = `MSF_ROAD_W;
  localparam CHI2_CUT_W = `MSF_CHI2_CUT_W;
  localparam Z_W = `MSF_Z_W;
  localparam CNT_W = `MSF_CNT_W;
  localparam COEF_SET_W = `MSF_COEF_SET_W;
  localparam WORD_W = `MSF_MASK_WORD_W;
  localparam XING_SLOTS = `MSF_HB_BANKS;
  localparam XING_INDEX_W = `MSF_HB_BANK_W;

  // Table sizes
  localparam MASK_WORDS_PER_LAYER = NUM_STRIPS / WORD_W;
  localparam MASK_WORDS = 2 * NUM_LAYERS * MASK_WORDS_PER_LAYER;
  localparam MASK_WORD_INDEX_W = $clog2(MASK_WORDS);
  localparam MASK_BYTES_PER_LAYER = NUM_STRIPS / 8;
  localparam MASK_BYTE_W = $clog2(MASK_BYTES_PER_LAYER);
  localparam OFFSET_ITEMS = 2 * NUM_LAYERS * NUM_SLOPES;
  localparam OFFSET_INDEX_W = $clog2(OFFSET_ITEMS);
  localparam COEF_WORDS = 2 << NUM_LAYERS;
  localparam COEF_ADDR_W = NUM_LAYERS + 1;
  localparam COEF_BYTES = COEF_SET_W / 8;
  localparam STAGE_W = COEF_SET_W - 8;
  localparam BANK_LAYER_W = LAYER_W + 1;
  localparam MASK_HALF = MASK_WORDS / 2;
  localparam OFFSET_HALF = OFFSET_ITEMS / 2;
  localparam Z_HALF = NUM_LAYERS * Z_W;
  localparam COPY_INDEX_W = NUM_LAYERS + 1;

  // Epoch switch
  localparam EPOCH_NUM_W = 8;
  localparam DRAIN_CYCLES = `MSF_FRAME_DELAY * `MSF_XING_CYCLES;
  localparam DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_CYCLES - 1;

  // STATUS bits
  localparam STATUS_LIVE = 0;
  localparam STATUS_DRAIN = 1;
  localparam STATUS_COPY = 2;
  localparam STATUS_INIT = 3;
  localparam STATUS_ORBIT_REFUSED = 4;
  localparam STATUS_APPLY_REFUSED = 5;

  // Register fields
  localparam integer COEF_LAST = COEF_BYTES - 1;
  localparam [3:0] COEF_LAST_BYTE = COEF_LAST[3:0];
  localparam [8:0] COEF_MASKS = 9'd1 << NUM_LAYERS;
  localparam integer LAYER_TOTAL = NUM_LAYERS;
  localparam integer SLOPE_TOTAL = NUM_SLOPES;
  localparam [3:0] LAYER_COUNT = LAYER_TOTAL[3:0];
  localparam [7:0] SLOPE_COUNT = SLOPE_TOTAL[7:0];
  localparam [6:0] MASK_BYTE_COUNT = MASK_BYTES_PER_LAYER[6:0];
  localparam [6:0] COUNTER_COUNT = `MSF_NUM_COUNTERS;
  localparam [7:0] BUILD_VALUE = (NUM_LAYERS < 8) ? 8'd1 : 8'd0;
  localparam [BCID_W-1:0] ORBIT_MIN = `MSF_ORBIT_MIN;
  localparam [BCID_W-1:0] ORBIT_RESET = `MSF_ORBIT_RESET;
  localparam [7:0] ORBIT_RESET_LOW = ORBIT_RESET[7:0];
  localparam [ADDR_W-1:0] OFFSET_BASE = `MSF_REG_OFFSET_BASE;
  localparam [ADDR_W-1:0] OFFSET_END = `MSF_REG_Z_BASE;
  localparam [ADDR_W-1:0] Z_BASE = `MSF_REG_Z_BASE;

  // Register targets
  localparam TARGET_W = 5;
  localparam [TARGET_W-1:0] T_NONE = 5'd0;
  localparam [TARGET_W-1:0] T_MASK = 5'd1;
  localparam [TARGET_W-1:0] T_OFFSET = 5'd2;
  localparam [TARGET_W-1:0] T_Z_POS = 5'd3;
  localparam [TARGET_W-1:0] T_THRESHOLD = 5'd4;
  localparam [TARGET_W-1:0] T_CLUSTER_WIDTH = 5'd5;
  localparam [TARGET_W-1:0] T_ROAD_WIDTH = 5'd6;
  localparam [TARGET_W-1:0] T_MIN_LAYERS = 5'd7;
  localparam [TARGET_W-1:0] T_QUAL_LAYERS = 5'd8;
  localparam [TARGET_W-1:0] T_QUAL_CHI2 = 5'd9;
  localparam [TARGET_W-1:0] T_COEF = 5'd10;
  localparam [TARGET_W-1:0] T_ID = 5'd11;
  localparam [TARGET_W-1:0] T_BUILD = 5'd12;
  localparam [TARGET_W-1:0] T_ORBIT_LENGTH = 5'd13;
  localparam [TARGET_W-1:0] T_BCR_VALUE = 5'd14;
  localparam [TARGET_W-1:0] T_CAL_DELAY = 5'd15;
  localparam [TARGET_W-1:0] T_WATCHDOG = 5'd16;
  localparam [TARGET_W-1:0] T_SCRUB = 5'd17;
  localparam [TARGET_W-1:0] T_STATUS = 5'd18;
  localparam [TARGET_W-1:0] T_EPOCH = 5'd19;
  localparam [TARGET_W-1:0] T_COUNTER = 5'd20;

  // Read reply kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] K_ZERO = 2'd0;
  localparam [KIND_W-1:0] K_SINGLE = 2'd1;
  localparam [KIND_W-1:0] K_CAPTURE = 2'd2;
  localparam [KIND_W-1:0] K_CAPTURED = 2'd3;

  // Read states
  localparam RD_STATE_W = 3;
  localparam [RD_STATE_W-1:0] RD_IDLE = 3'd0;
  localparam [RD_STATE_W-1:0] RD_DECODE = 3'd1;
  localparam [RD_STATE_W-1:0] RD_WAIT_RAM = 3'd2;
  localparam [RD_STATE_W-1:0] RD_RAM = 3'd3;
  localparam [RD_STATE_W-1:0] RD_REPLY = 3'd4;

  // Flop tables
  reg     [            WORD_W-1:0] mask_mem                 [  0:MASK_WORDS-1];
  reg     [          OFFSET_W-1:0] offset_mem               [0:OFFSET_ITEMS-1];

  // Banked registers
  reg     [  2*NUM_LAYERS*Z_W-1:0] z_pos_reg;
  reg     [  2*NUM_LAYERS*Z_W-1:0] z_pos_next;
  reg     [          2*CFG4_W-1:0] threshold_reg;
  reg     [          2*CFG4_W-1:0] threshold_next;
  reg     [          2*CFG4_W-1:0] cluster_width_reg;
  reg     [          2*CFG4_W-1:0] cluster_width_next;
  reg     [          2*ROAD_W-1:0] road_width_reg;
  reg     [          2*ROAD_W-1:0] road_width_next;
  reg     [          2*CFG4_W-1:0] min_layers_reg;
  reg     [          2*CFG4_W-1:0] min_layers_next;
  reg     [          2*CFG4_W-1:0] qual_layers_reg;
  reg     [          2*CFG4_W-1:0] qual_layers_next;
  reg     [      2*CHI2_CUT_W-1:0] qual_chi2_reg;
  reg     [      2*CHI2_CUT_W-1:0] qual_chi2_next;

  // Global registers
  reg     [            BCID_W-1:0] orbit_length_reg;
  reg     [            BCID_W-1:0] orbit_length_next;
  reg     [            BCID_W-1:0] bcr_value_reg;
  reg     [            BCID_W-1:0] bcr_value_next;
  reg     [                   7:0] cal_delay_reg;
  reg     [                   7:0] cal_delay_next;
  reg     [                   7:0] watchdog_reg;
  reg     [                   7:0] watchdog_next;
  reg                              scrub_reg;
  reg                              scrub_next;
  reg                              orbit_refused_reg;
  reg                              orbit_refused_next;
  reg                              apply_refused_reg;
  reg                              apply_refused_next;
  reg     [                   7:0] orbit_stage_reg;
  reg     [                   7:0] orbit_stage_next;
  reg     [                   7:0] bcr_stage_reg;
  reg     [                   7:0] bcr_stage_next;

  // Epoch state and crossing table
  reg                              live_bank_reg;
  reg     [       EPOCH_NUM_W-1:0] epoch_reg;
  reg                              apply_recent_reg;
  reg                              apply_armed_reg;
  reg                              epoch_first_reg;
  reg                              drain_reg;
  reg     [           DRAIN_W-1:0] drain_left_reg;
  reg                              apply_accepted_valid_reg;
  reg                              apply_refused_valid_reg;
  reg     [        XING_SLOTS-1:0] xing_bank_reg;
  reg     [        XING_SLOTS-1:0] xing_bank_next;
  reg     [XING_SLOTS*EPOCH_W-1:0] xing_epoch_reg;
  reg     [XING_SLOTS*EPOCH_W-1:0] xing_epoch_next;
  reg     [        XING_SLOTS-1:0] xing_epoch_first_reg;
  reg     [        XING_SLOTS-1:0] xing_epoch_first_next;

  // Register bus request
  reg                              req_wr_reg;
  reg                              req_rd_reg;
  reg     [            ADDR_W-1:0] req_addr_reg;
  reg     [                   7:0] req_data_reg;

  // Register read pipeline
  reg     [        RD_STATE_W-1:0] rd_state_reg;
  reg     [        RD_STATE_W-1:0] rd_state_next;
  reg     [            KIND_W-1:0] rd_kind_reg;
  reg     [                   3:0] rd_byte_reg;
  reg     [       COEF_ADDR_W-1:0] rd_coef_addr_reg;
  reg     [             CNT_W-1:0] rd_value_reg;
  reg     [        COEF_SET_W-1:0] capture_reg;
  reg     [        COEF_SET_W-1:0] capture_next;
  reg     [                   7:0] rd_data_reg;
  reg     [                   7:0] rd_data_next;
  reg                              rd_done_reg;
  reg                              rd_done_next;

  // Bank copy
  reg                              copy_reg;
  reg                              copy_start_reg;
  reg     [      COPY_INDEX_W-1:0] copy_index_reg;
  reg                              copy_rd_valid_reg;
  reg     [        NUM_LAYERS-1:0] copy_rd_mask_reg;
  reg                              copy_wr_valid_reg;
  reg     [        NUM_LAYERS-1:0] copy_wr_mask_reg;
  reg     [        COEF_SET_W-1:0] copy_data_reg;

  // Posted shadow write
  reg                              post_valid_reg;
  reg     [            ADDR_W-1:0] post_addr_reg;
  reg     [                   7:0] post_data_reg;

  // Coefficient staging and initialization
  reg     [           STAGE_W-1:0] coef_stage_reg;
  reg     [           STAGE_W-1:0] coef_stage_next;
  reg     [       COEF_ADDR_W-1:0] init_addr_reg;
  reg                              init_done_reg;

  // Mask read ports
  reg     [         NUM_PORTS-1:0] mask_rd_bit_reg;

  integer                          index;

  // Register the bus request. Writes are dropped during initialization, when
  // the I2C target does not acknowledge, so the zeroing owns the RAM write port.
  always @(posedge clk) begin
    if (rst) begin
      req_wr_reg <= 1'b0;
      req_rd_reg <= 1'b0;
    end else begin
      req_wr_reg <= reg_wr_valid && !init_busy;
      req_rd_reg <= reg_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (reg_wr_valid || reg_rd_valid) begin
      req_addr_reg <= reg_addr;
      req_data_reg <= reg_wr_data;
    end
  end

  // Judge an apply at receipt
  wire apply_take = apply_receive && !init_busy;
  wire apply_busy = apply_recent_reg || apply_armed_reg || drain_reg || copy_reg;
  wire apply_accept = apply_take && !apply_busy;
  wire apply_refuse = apply_take && apply_busy;
  wire epoch_switch = apply_load && apply_armed_reg;
  wire freed_bank = !live_bank_reg;

  // End the drain after 14 crossings, or at once on a resync
  wire drain_end = drain_reg && (drain_left_reg == {DRAIN_W{1'b0}} || resync_load);

  // Replay a posted write when the copy is over. It waits for a cycle in which
  // no request or read decode needs the address decoder.
  wire replay = post_valid_reg && !drain_reg && !copy_reg && !req_wr_reg && rd_state_reg != RD_DECODE;
  wire [ADDR_W-1:0] access_addr = replay ? post_addr_reg : req_addr_reg;
  wire [7:0] access_data = replay ? post_data_reg : req_data_reg;

  // Split the address into bank and offset
  wire addr_global = access_addr[`MSF_REG_GLOBAL_BIT];
  wire addr_live = access_addr[`MSF_REG_LIVE_BIT];
  wire [ADDR_W-1:0] bank_offset = {2'b00, access_addr[`MSF_REG_LIVE_BIT-1:0]};
  wire addr_bank = addr_live ? live_bank_reg : !live_bank_reg;
  wire [9:0] offset_rel = bank_offset[9:0] - OFFSET_BASE[9:0];

  // Fields of each table address
  wire [2:0] mask_layer_field = bank_offset[8:6];
  wire [5:0] mask_byte_field = bank_offset[5:0];
  wire [2:0] offset_layer_field = offset_rel[9:7];
  wire [5:0] offset_slope_field = offset_rel[6:1];
  wire [2:0] z_layer_field = bank_offset[2:0];
  wire [7:0] coef_mask_field = bank_offset[11:4];
  wire [3:0] coef_byte = bank_offset[3:0];
  wire [6:0] counter_field = access_addr[7:1];

  wire [BANK_LAYER_W-1:0] mask_bank_layer = {addr_bank, mask_layer_field[LAYER_W-1:0]};
  wire [BANK_LAYER_W-1:0] offset_bank_layer = {addr_bank, offset_layer_field[LAYER_W-1:0]};
  wire [BANK_LAYER_W-1:0] z_bank_layer = {addr_bank, z_layer_field[LAYER_W-1:0]};
  wire [MASK_WORD_INDEX_W-1:0] mask_word = {mask_bank_layer, mask_byte_field[MASK_BYTE_W-1:2]};
  wire [1:0] mask_lane = mask_byte_field[1:0];
  wire [OFFSET_INDEX_W-1:0] offset_item = {offset_bank_layer, offset_slope_field[SLOPE_W-1:0]};
  wire [COEF_ADDR_W-1:0] coef_addr = {addr_bank, coef_mask_field[NUM_LAYERS-1:0]};
  wire [4:0] counter_index = counter_field[4:0];

  // Decode the target register
  reg [TARGET_W-1:0] target;
  reg [3:0] target_byte;
  reg target_wide;

  always @(*) begin
    target = T_NONE;
    target_byte = 4'd0;
    target_wide = 1'b0;
    if (!addr_global) begin
      if (bank_offset < OFFSET_BASE) begin
        if ({1'b0, mask_layer_field} < LAYER_COUNT && {1'b0, mask_byte_field} < MASK_BYTE_COUNT) begin
          target = T_MASK;
        end
      end else if (bank_offset < OFFSET_END) begin
        if ({1'b0, offset_layer_field} < LAYER_COUNT && {2'b00, offset_slope_field} < SLOPE_COUNT) begin
          target = T_OFFSET;
          target_byte = {3'b000, offset_rel[0]};
          target_wide = 1'b1;
        end
      end else if (bank_offset[13:3] == Z_BASE[13:3]) begin
        if ({1'b0, z_layer_field} < LAYER_COUNT) begin
          target = T_Z_POS;
        end
      end else if (bank_offset[13:12] == 2'b01) begin
        if ({1'b0, coef_mask_field} < COEF_MASKS && coef_byte <= COEF_LAST_BYTE) begin
          target = T_COEF;
          target_byte = coef_byte;
          target_wide = 1'b1;
        end
      end else begin
        case (bank_offset)
          `MSF_REG_THRESHOLD: target = T_THRESHOLD;
          `MSF_REG_CLUSTER_WIDTH: target = T_CLUSTER_WIDTH;
          `MSF_REG_ROAD_WIDTH: target = T_ROAD_WIDTH;
          `MSF_REG_MIN_LAYERS: target = T_MIN_LAYERS;
          `MSF_REG_QUAL_LAYERS: target = T_QUAL_LAYERS;
          `MSF_REG_QUAL_CHI2: target = T_QUAL_CHI2;
          default: target = T_NONE;
        endcase
      end
    end else if (access_addr[14:8] == 7'h01) begin
      if (counter_field < COUNTER_COUNT) begin
        target = T_COUNTER;
        target_byte = {3'b000, access_addr[0]};
        target_wide = 1'b1;
      end
    end else begin
      case (access_addr)
        `MSF_REG_ID, `MSF_REG_ID + 16'd1: target = T_ID;
        `MSF_REG_BUILD: target = T_BUILD;
        `MSF_REG_ORBIT_LENGTH, `MSF_REG_ORBIT_LENGTH + 16'd1: target = T_ORBIT_LENGTH;
        `MSF_REG_BCR_VALUE, `MSF_REG_BCR_VALUE + 16'd1: target = T_BCR_VALUE;
        `MSF_REG_CAL_DELAY: target = T_CAL_DELAY;
        `MSF_REG_WATCHDOG: target = T_WATCHDOG;
        `MSF_REG_SCRUB: target = T_SCRUB;
        `MSF_REG_STATUS: target = T_STATUS;
        `MSF_REG_EPOCH: target = T_EPOCH;
        default: target = T_NONE;
      endcase
      if (target == T_ID || target == T_ORBIT_LENGTH || target == T_BCR_VALUE) begin
        target_byte = {3'b000, access_addr[0]};
        target_wide = 1'b1;
      end
    end
  end

  // Post shadow writes while the banks are busy
  wire addr_shadow = !addr_global && !addr_live;
  wire bank_hold = drain_reg || copy_reg || post_valid_reg;
  wire post_write = req_wr_reg && addr_shadow && bank_hold;

  always @(posedge clk) begin
    if (rst) begin
      post_valid_reg <= 1'b0;
    end else if (post_write) begin
      post_valid_reg <= 1'b1;
    end else if (replay) begin
      post_valid_reg <= 1'b0;
    end
  end

  // Keep the first posted write, a second one cannot arrive at the I2C rate
  always @(posedge clk) begin
    if (post_write && !post_valid_reg) begin
      post_addr_reg <= req_addr_reg;
      post_data_reg <= req_data_reg;
    end
  end

  // Accept shadow and global writes
  wire write_now = replay || (req_wr_reg && !(!addr_global && addr_live) && !post_write);
  wire wr_mask = write_now && target == T_MASK;
  wire wr_offset = write_now && target == T_OFFSET;
  wire wr_coef = write_now && target == T_COEF;
  wire coef_commit = wr_coef && coef_byte == COEF_LAST_BYTE;

  // Write the strip masks
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < MASK_WORDS; index = index + 1) begin
        mask_mem[index] <= {WORD_W{1'b0}};
      end
    end else if (copy_start_reg) begin
      for (index = 0; index < MASK_HALF; index = index + 1) begin
        if (live_bank_reg) begin
          mask_mem[index] <= mask_mem[index+MASK_HALF];
        end else begin
          mask_mem[index+MASK_HALF] <= mask_mem[index];
        end
      end
    end else if (wr_mask) begin
      mask_mem[mask_word][mask_lane*8+:8] <= access_data;
    end
  end

  // Write the offsets, one byte at a time
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < OFFSET_ITEMS; index = index + 1) begin
        offset_mem[index] <= {OFFSET_W{1'b0}};
      end
    end else if (copy_start_reg) begin
      for (index = 0; index < OFFSET_HALF; index = index + 1) begin
        if (live_bank_reg) begin
          offset_mem[index] <= offset_mem[index+OFFSET_HALF];
        end else begin
          offset_mem[index+OFFSET_HALF] <= offset_mem[index];
        end
      end
    end else if (wr_offset) begin
      if (target_byte[0]) begin
        offset_mem[offset_item][OFFSET_W-1:8] <= access_data[OFFSET_W-9:0];
      end else begin
        offset_mem[offset_item][7:0] <= access_data;
      end
    end
  end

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
    if (copy_start_reg) begin
      z_pos_next[freed_bank*Z_HALF+:Z_HALF] = z_pos_reg[live_bank_reg*Z_HALF+:Z_HALF];
      threshold_next[freed_bank*CFG4_W+:CFG4_W] = threshold_reg[live_bank_reg*CFG4_W+:CFG4_W];
      cluster_width_next[freed_bank*CFG4_W+:CFG4_W] = cluster_width_reg[live_bank_reg*CFG4_W+:CFG4_W];
      road_width_next[freed_bank*ROAD_W+:ROAD_W] = road_width_reg[live_bank_reg*ROAD_W+:ROAD_W];
      min_layers_next[freed_bank*CFG4_W+:CFG4_W] = min_layers_reg[live_bank_reg*CFG4_W+:CFG4_W];
      qual_layers_next[freed_bank*CFG4_W+:CFG4_W] = qual_layers_reg[live_bank_reg*CFG4_W+:CFG4_W];
      qual_chi2_next[freed_bank*CHI2_CUT_W+:CHI2_CUT_W] = qual_chi2_reg[live_bank_reg*CHI2_CUT_W+:CHI2_CUT_W];
    end

    // Apply a register write
    if (write_now) begin
      case (target)
        T_Z_POS: z_pos_next[z_bank_layer*Z_W+:Z_W] = access_data;
        T_THRESHOLD: threshold_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
        T_CLUSTER_WIDTH: cluster_width_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
        T_ROAD_WIDTH: road_width_next[addr_bank*ROAD_W+:ROAD_W] = access_data;
        T_MIN_LAYERS: min_layers_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
        T_QUAL_LAYERS: qual_layers_next[addr_bank*CFG4_W+:CFG4_W] = access_data[CFG4_W-1:0];
        T_QUAL_CHI2: qual_chi2_next[addr_bank*CHI2_CUT_W+:CHI2_CUT_W] = access_data;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      z_pos_reg <= {2 * NUM_LAYERS * Z_W{1'b0}};
      threshold_reg <= {2 * CFG4_W{1'b0}};
      cluster_width_reg <= {2 * CFG4_W{1'b0}};
      road_width_reg <= {2 * ROAD_W{1'b0}};
      min_layers_reg <= {2 * CFG4_W{1'b0}};
      qual_layers_reg <= {2 * CFG4_W{1'b0}};
      qual_chi2_reg <= {2 * CHI2_CUT_W{1'b0}};
    end else begin
      z_pos_reg <= z_pos_next;
      threshold_reg <= threshold_next;
      cluster_width_reg <= cluster_width_next;
      road_width_reg <= road_width_next;
      min_layers_reg <= min_layers_next;
      qual_layers_reg <= qual_layers_next;
      qual_chi2_reg <= qual_chi2_next;
    end
  end

  // Write the global registers
  wire [BCID_W-1:0] orbit_written = {access_data[BCID_W-9:0], orbit_stage_reg};
  wire status_read = rd_state_reg == RD_DECODE && target == T_STATUS;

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
    if (write_now) begin
      case (target)
        T_ORBIT_LENGTH: begin
          if (!target_byte[0]) begin
            orbit_stage_next = access_data;
          end else if (orbit_written < ORBIT_MIN) begin
            orbit_refused_next = 1'b1;
          end else begin
            orbit_length_next = orbit_written;
          end
        end
        T_BCR_VALUE: begin
          if (!target_byte[0]) begin
            bcr_stage_next = access_data;
          end else begin
            bcr_value_next = {access_data[BCID_W-9:0], bcr_stage_reg};
          end
        end
        T_CAL_DELAY: cal_delay_next = access_data;
        T_WATCHDOG: watchdog_next = access_data;
        T_SCRUB: scrub_next = access_data[0];
        default: ;
      endcase
    end
  end

  // The stages start at the low bytes of the reset values, so a lone high-byte
  // write keeps the low byte
  always @(posedge clk) begin
    if (rst) begin
      orbit_length_reg <= `MSF_ORBIT_RESET;
      bcr_value_reg <= {BCID_W{1'b0}};
      cal_delay_reg <= 8'd0;
      watchdog_reg <= 8'd0;
      scrub_reg <= 1'b1;
      orbit_refused_reg <= 1'b0;
      apply_refused_reg <= 1'b0;
      orbit_stage_reg <= ORBIT_RESET_LOW;
      bcr_stage_reg <= 8'd0;
    end else begin
      orbit_length_reg <= orbit_length_next;
      bcr_value_reg <= bcr_value_next;
      cal_delay_reg <= cal_delay_next;
      watchdog_reg <= watchdog_next;
      scrub_reg <= scrub_next;
      orbit_refused_reg <= orbit_refused_next;
      apply_refused_reg <= apply_refused_next;
      orbit_stage_reg <= orbit_stage_next;
      bcr_stage_reg <= bcr_stage_next;
    end
  end

  // Collect coefficient bytes 0 to 13
  always @(*) begin
    coef_stage_next = coef_stage_reg;
    if (wr_coef && !coef_commit) begin
      coef_stage_next[coef_byte*8+:8] = access_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      coef_stage_reg <= {STAGE_W{1'b0}};
    end else begin
      coef_stage_reg <= coef_stage_next;
    end
  end

  // Zero every coefficient word during initialization
  wire init_write = init_busy && !init_done_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      init_addr_reg <= {COEF_ADDR_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (init_write) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      init_done_reg <= (init_addr_reg == COEF_WORDS - 1);
    end
  end

  // Share the coefficient RAM ports. A register read takes the read port only
  // in a cycle without a fitter read, because the fitter is never stalled. The
  // fitter reads at most four cycles in a row, one per segment, so the read
  // still ends within eight cycles.
  wire rd_coef_first = (rd_state_reg == RD_DECODE) && (target == T_COEF) && (target_byte == 4'd0);
  wire rd_issue = (rd_coef_first || (rd_state_reg == RD_WAIT_RAM)) && !coef_rd_valid;
  wire [COEF_ADDR_W-1:0] rd_issue_addr = (rd_state_reg == RD_WAIT_RAM) ? rd_coef_addr_reg : coef_addr;

  // Copy one coefficient word in each cycle that the fitter and the register
  // bus leave the read port free. The fitter leaves at least five cycles of
  // every crossing, so the 256 words of the large build take about 460 cycles.
  wire copy_reads_done = copy_index_reg[NUM_LAYERS];
  wire copy_read = copy_reg && !copy_reads_done && !coef_rd_valid && !rd_issue;
  wire copy_end = copy_reg && copy_reads_done && !copy_rd_valid_reg && !copy_wr_valid_reg;
  wire [COEF_ADDR_W-1:0] copy_rd_addr = {live_bank_reg, copy_index_reg[NUM_LAYERS-1:0]};
  wire [COEF_ADDR_W-1:0] copy_wr_addr = {freed_bank, copy_wr_mask_reg};

  // Select the RAM requests, the fitter first
  wire ram_rd_en = coef_rd_valid || rd_issue || copy_read;
  wire [COEF_ADDR_W-1:0] ram_rd_addr = coef_rd_valid ? {coef_rd_bank, coef_rd_mask} :
      rd_issue ? rd_issue_addr : copy_rd_addr;
  wire ram_wr_en = init_write || copy_wr_valid_reg || coef_commit;
  wire [COEF_ADDR_W-1:0] ram_wr_addr = init_write ? init_addr_reg :
      copy_wr_valid_reg ? copy_wr_addr : coef_addr;
  wire [COEF_SET_W-1:0] ram_wr_data = init_write ? {COEF_SET_W{1'b0}} :
      copy_wr_valid_reg ? copy_data_reg : {access_data, coef_stage_reg};

  msf_ram_1r1w #(
      .DEPTH(COEF_WORDS),
      .WIDTH(COEF_SET_W)
  ) u_coef_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(coef_rd_data)
  );

  // Select the value of the addressed register
  reg [CNT_W-1:0] target_value;
  wire [WORD_W-1:0] mask_word_value = mask_mem[mask_word];
  reg [7:0] status_value;

  always @(*) begin
    status_value = 8'd0;
    status_value[STATUS_LIVE] = live_bank_reg;
    status_value[STATUS_DRAIN] = drain_reg;
    status_value[STATUS_COPY] = copy_reg;
    status_value[STATUS_INIT] = init_busy;
    status_value[STATUS_ORBIT_REFUSED] = orbit_refused_reg;
    status_value[STATUS_APPLY_REFUSED] = apply_refused_reg;
  end

  always @(*) begin
    case (target)
      T_MASK: target_value = {8'd0, mask_word_value[mask_lane*8+:8]};
      T_OFFSET: target_value = {{(CNT_W - OFFSET_W) {1'b0}}, offset_mem[offset_item]};
      T_Z_POS: target_value = {8'd0, z_pos_reg[z_bank_layer*Z_W+:Z_W]};
      T_THRESHOLD: target_value = {12'd0, threshold_reg[addr_bank*CFG4_W+:CFG4_W]};
      T_CLUSTER_WIDTH: target_value = {12'd0, cluster_width_reg[addr_bank*CFG4_W+:CFG4_W]};
      T_ROAD_WIDTH: target_value = {8'd0, road_width_reg[addr_bank*ROAD_W+:ROAD_W]};
      T_MIN_LAYERS: target_value = {12'd0, min_layers_reg[addr_bank*CFG4_W+:CFG4_W]};
      T_QUAL_LAYERS: target_value = {12'd0, qual_layers_reg[addr_bank*CFG4_W+:CFG4_W]};
      T_QUAL_CHI2: target_value = {8'd0, qual_chi2_reg[addr_bank*CHI2_CUT_W+:CHI2_CUT_W]};
      T_ID: target_value = `MSF_ID_VALUE;
      T_BUILD: target_value = {8'd0, BUILD_VALUE};
      T_ORBIT_LENGTH: target_value = {4'd0, orbit_length_reg};
      T_BCR_VALUE: target_value = {4'd0, bcr_value_reg};
      T_CAL_DELAY: target_value = {8'd0, cal_delay_reg};
      T_WATCHDOG: target_value = {8'd0, watchdog_reg};
      T_SCRUB: target_value = {15'd0, scrub_reg};
      T_STATUS: target_value = {8'd0, status_value};
      T_EPOCH: target_value = {8'd0, epoch_reg};
      T_COUNTER: target_value = counters[counter_index*CNT_W+:CNT_W];
      default: target_value = {CNT_W{1'b0}};
    endcase
  end

  // Classify the reply
  reg [KIND_W-1:0] target_kind;

  always @(*) begin
    if (target == T_NONE) begin
      target_kind = K_ZERO;
    end else if (!target_wide) begin
      target_kind = K_SINGLE;
    end else if (target_byte == 4'd0) begin
      target_kind = K_CAPTURE;
    end else begin
      target_kind = K_CAPTURED;
    end
  end

  // Step the read pipeline
  wire [COEF_SET_W-1:0] reply_value = (rd_state_reg == RD_RAM) ? coef_rd_data :
      {{(COEF_SET_W - CNT_W) {1'b0}}, rd_value_reg};

  always @(*) begin
    rd_state_next = rd_state_reg;
    capture_next  = capture_reg;
    rd_data_next  = rd_data_reg;
    rd_done_next  = 1'b0;
    case (rd_state_reg)
      RD_IDLE: begin
        if (req_rd_reg) begin
          rd_state_next = RD_DECODE;
        end
      end
      RD_DECODE: begin
        if (rd_coef_first) begin
          rd_state_next = rd_issue ? RD_RAM : RD_WAIT_RAM;
        end else begin
          rd_state_next = RD_REPLY;
        end
      end
      RD_WAIT_RAM: begin
        if (rd_issue) begin
          rd_state_next = RD_RAM;
        end
      end
      RD_RAM, RD_REPLY: begin
        rd_state_next = RD_IDLE;
        rd_done_next  = 1'b1;
        case (rd_kind_reg)
          K_SINGLE: rd_data_next = reply_value[7:0];
          K_CAPTURE: begin
            rd_data_next = reply_value[7:0];
            capture_next = reply_value;
          end
          K_CAPTURED: rd_data_next = capture_reg[rd_byte_reg*8+:8];
          default: rd_data_next = 8'd0;
        endcase
      end
      default: rd_state_next = RD_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_state_reg <= RD_IDLE;
      rd_done_reg  <= 1'b0;
      rd_data_reg  <= 8'd0;
      capture_reg  <= {COEF_SET_W{1'b0}};
    end else begin
      rd_state_reg <= rd_state_next;
      rd_done_reg  <= rd_done_next;
      rd_data_reg  <= rd_data_next;
      capture_reg  <= capture_next;
    end
  end

  // Hold the decoded read
  always @(posedge clk) begin
    if (rd_state_reg == RD_DECODE) begin
      rd_kind_reg <= target_kind;
      rd_byte_reg <= target_byte;
      rd_coef_addr_reg <= coef_addr;
      rd_value_reg <= target_value;
    end
  end

  // Track an accepted apply until its load in the next crossing
  always @(posedge clk) begin
    if (rst) begin
      apply_recent_reg <= 1'b0;
      apply_armed_reg  <= 1'b0;
    end else if (xing_start) begin
      apply_recent_reg <= apply_accept;
      apply_armed_reg  <= apply_recent_reg;
    end else begin
      apply_recent_reg <= apply_recent_reg || apply_accept;
      apply_armed_reg  <= apply_armed_reg && !apply_load;
    end
  end

  // Switch the live bank for crossing S
  always @(posedge clk) begin
    if (rst) begin
      live_bank_reg <= 1'b0;
      epoch_reg <= {EPOCH_NUM_W{1'b0}};
      epoch_first_reg <= 1'b0;
    end else if (epoch_switch) begin
      live_bank_reg <= !live_bank_reg;
      epoch_reg <= epoch_reg + 1'b1;
      epoch_first_reg <= 1'b1;
    end else if (xing_start) begin
      epoch_first_reg <= 1'b0;
    end
  end

  // Count the drain in cycles from phase 0 of S
  always @(posedge clk) begin
    if (rst) begin
      drain_reg <= 1'b0;
      drain_left_reg <= {DRAIN_W{1'b0}};
    end else if (epoch_switch) begin
      drain_reg <= 1'b1;
      drain_left_reg <= DRAIN_LAST;
    end else if (drain_end) begin
      drain_reg <= 1'b0;
    end else if (drain_reg) begin
      drain_left_reg <= drain_left_reg - 1'b1;
    end
  end

  // Step the bank copy
  always @(posedge clk) begin
    if (rst) begin
      copy_reg <= 1'b0;
      copy_start_reg <= 1'b0;
      copy_index_reg <= {COPY_INDEX_W{1'b0}};
      copy_rd_valid_reg <= 1'b0;
      copy_wr_valid_reg <= 1'b0;
    end else begin
      copy_start_reg <= drain_end;
      copy_rd_valid_reg <= copy_read;
      copy_wr_valid_reg <= copy_rd_valid_reg;
      if (drain_end) begin
        copy_reg <= 1'b1;
        copy_index_reg <= {COPY_INDEX_W{1'b0}};
      end else begin
        if (copy_end) begin
          copy_reg <= 1'b0;
        end
        if (copy_read) begin
          copy_index_reg <= copy_index_reg + 1'b1;
        end
      end
    end
  end

  // Register the copied word before its write
  always @(posedge clk) begin
    if (copy_read) begin
      copy_rd_mask_reg <= copy_index_reg[NUM_LAYERS-1:0];
    end
    if (copy_rd_valid_reg) begin
      copy_wr_mask_reg <= copy_rd_mask_reg;
      copy_data_reg <= coef_rd_data;
    end
  end

  // Report apply decisions to the counters
  always @(posedge clk) begin
    if (rst) begin
      apply_accepted_valid_reg <= 1'b0;
      apply_refused_valid_reg  <= 1'b0;
    end else begin
      apply_accepted_valid_reg <= apply_accept;
      apply_refused_valid_reg  <= apply_refuse;
    end
  end

  // Record the bank and epoch of each crossing
  always @(*) begin
    xing_bank_next = xing_bank_reg;
    xing_epoch_next = xing_epoch_reg;
    xing_epoch_first_next = xing_epoch_first_reg;
    if (xing_start) begin
      xing_bank_next[seq[XING_INDEX_W-1:0]] = live_bank_reg;
      xing_epoch_next[seq[XING_INDEX_W-1:0]*EPOCH_W+:EPOCH_W] = epoch_reg[EPOCH_W-1:0];
      xing_epoch_first_next[seq[XING_INDEX_W-1:0]] = epoch_first_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      xing_bank_reg <= {XING_SLOTS{1'b0}};
      xing_epoch_reg <= {XING_SLOTS * EPOCH_W{1'b0}};
      xing_epoch_first_reg <= {XING_SLOTS{1'b0}};
    end else begin
      xing_bank_reg <= xing_bank_next;
      xing_epoch_reg <= xing_epoch_next;
      xing_epoch_first_reg <= xing_epoch_first_next;
    end
  end

  // Read one mask bit per port
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_mask_port
      wire [LAYER_W-1:0] layer = mask_rd_layer[port*LAYER_W+:LAYER_W];
      wire [STRIP_W-1:0] strip = mask_rd_strip[port*STRIP_W+:STRIP_W];
      wire [MASK_WORD_INDEX_W-1:0] word = {mask_rd_bank[port], layer, strip[STRIP_W-1:5]};
      wire [WORD_W-1:0] word_value = mask_mem[word];

      always @(posedge clk) begin
        mask_rd_bit_reg[port] <= word_value[strip[4:0]];
      end
    end
  endgenerate

  // Flatten the tables
  genvar item;
  generate
    for (item = 0; item < OFFSET_ITEMS; item = item + 1) begin : g_offset
      assign offsets[item*OFFSET_W+:OFFSET_W] = offset_mem[item];
    end
  endgenerate

  assign reg_rd_data = rd_data_reg;
  assign reg_rd_done = rd_done_reg;
  assign apply_accepted_valid = apply_accepted_valid_reg;
  assign apply_refused_valid = apply_refused_valid_reg;
  assign xing_bank = xing_bank_reg;
  assign xing_epoch = xing_epoch_reg;
  assign xing_epoch_first = xing_epoch_first_reg;
  assign mask_rd_bit = mask_rd_bit_reg;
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

endmodule
