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
    parameter OFFSET_W = CENT_W + 1,
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W
) (
    input                                              clk,
    input                                              rst,
    input                                              init_busy,
    input                                              xing_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low sequence bits index the crossing table.
    input  [                           `MSF_SEQ_W-1:0] seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                              reg_wr_valid,
    input                                              reg_rd_valid,
    input  [                      `MSF_REG_ADDR_W-1:0] reg_addr,
    input  [                                      7:0] reg_wr_data,
    output [                                      7:0] reg_rd_data,
    output                                             reg_rd_done,
    input                                              apply_receive,
    input                                              apply_load,
    input                                              resync_load,
    output                                             apply_accepted_valid,
    output                                             apply_refused_valid,
    input  [         `MSF_NUM_COUNTERS*`MSF_CNT_W-1:0] counters,
    output [                        `MSF_HB_BANKS-1:0] xing_bank,
    output [           `MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    output [                        `MSF_HB_BANKS-1:0] xing_epoch_first,
    input  [                            NUM_PORTS-1:0] mask_rd_bank,
    input  [                    NUM_PORTS*LAYER_W-1:0] mask_rd_layer,
    input  [                    NUM_PORTS*STRIP_W-1:0] mask_rd_strip,
    input  [                            NUM_PORTS-1:0] mask_rd_pair,
    output [                          2*NUM_PORTS-1:0] mask_rd_bit,
    output [                            NUM_PORTS-1:0] mask_rd_err,
    output [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets,
    output [                2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    output [                        2*`MSF_CFG4_W-1:0] threshold,
    output [                        2*`MSF_CFG4_W-1:0] cluster_width,
    output [                        2*`MSF_ROAD_W-1:0] road_width,
    output [                        2*`MSF_CFG4_W-1:0] min_layers,
    output [                        2*`MSF_CFG4_W-1:0] qual_layers,
    output [                    2*`MSF_CHI2_CUT_W-1:0] qual_chi2,
    input                                              coef_rd_valid,
    input                                              coef_rd_bank,
    input  [                           NUM_LAYERS-1:0] coef_rd_mask,
    output [                      `MSF_COEF_SET_W-1:0] coef_rd_data,
    output                                             coef_rd_err,
    output [                          `MSF_BCID_W-1:0] orbit_length,
    output [                          `MSF_BCID_W-1:0] bcr_value,
    output [                                      7:0] cal_delay,
    output [                                      7:0] watchdog_margin,
    output                                             scrub_enable,
    output [                       `MSF_CNT_INC_W-1:0] ecc_corrected,
    output [                       `MSF_CNT_INC_W-1:0] ecc_uncorrectable,
    output [                  `MSF_VOTES_CONFIG_W-1:0] vote_mismatch_count
);

  localparam ADDR_W = `MSF_REG_ADDR_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam ROAD_W = `MSF_ROAD_W;
  localparam CHI2_CUT_W = `MSF_CHI2_CUT_W;
  localparam Z_W = `MSF_Z_W;
  localparam CNT_W = `MSF_CNT_W;
  localparam INC_W = `MSF_CNT_INC_W;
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
  localparam COEF_ADDR_W = NUM_LAYERS + 1;
  localparam COEF_BYTES = COEF_SET_W / 8;
  localparam STAGE_W = COEF_SET_W - 8;
  localparam BANK_LAYER_W = LAYER_W + 1;
  localparam Z_HALF = NUM_LAYERS * Z_W;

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

  // Voted register groups
  localparam REQUEST_W = 2 + ADDR_W + 8;
  localparam REFUSED_W = 2;
  localparam STAGES_W = 16;
  localparam EPOCH_STATE_W = 4 + EPOCH_NUM_W;
  localparam DRAIN_STATE_W = 3 + DRAIN_W;
  localparam XING_TABLE_W = XING_SLOTS * (2 + EPOCH_W);
  localparam POST_W = 1 + ADDR_W + 8;
  localparam READ_W = RD_STATE_W + KIND_W + 4 + COEF_ADDR_W + CNT_W + 8 + 1;
  localparam REPORT_W = 2 + 2 * INC_W;
  localparam SCRUB_TABLES = 3;
  localparam OWN_VOTED = 22;
  localparam TABLES_VOTED = 4;
  localparam COEF_VOTED = 3;
  localparam NUM_VOTED = OWN_VOTED + TABLES_VOTED + COEF_VOTED;
  localparam VOTES_W = `MSF_VOTES_CONFIG_W;

  wire [OWN_VOTED-1:0] unit_mismatch;
  wire [TABLES_VOTED-1:0] tables_mismatch;
  wire [COEF_VOTED-1:0] coef_mismatch;

  // Register bus request
  wire req_wr_reg;
  wire req_rd_reg;
  wire [ADDR_W-1:0] req_addr_reg;
  wire [7:0] req_data_reg;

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

  // Epoch state and crossing table
  wire live_bank_reg;
  wire [EPOCH_NUM_W-1:0] epoch_reg;
  wire apply_recent_reg;
  wire apply_armed_reg;
  wire epoch_first_reg;
  wire drain_reg;
  wire [DRAIN_W-1:0] drain_left_reg;
  wire copy_reg;
  wire copy_start_reg;
  wire [XING_SLOTS-1:0] xing_bank_reg;
  reg [XING_SLOTS-1:0] xing_bank_next;
  wire [XING_SLOTS*EPOCH_W-1:0] xing_epoch_reg;
  reg [XING_SLOTS*EPOCH_W-1:0] xing_epoch_next;
  wire [XING_SLOTS-1:0] xing_epoch_first_reg;
  reg [XING_SLOTS-1:0] xing_epoch_first_next;

  // Posted shadow write
  wire post_valid_reg;
  wire [ADDR_W-1:0] post_addr_reg;
  wire [7:0] post_data_reg;

  // Register read pipeline
  wire [RD_STATE_W-1:0] rd_state_reg;
  reg [RD_STATE_W-1:0] rd_state_next;
  wire [KIND_W-1:0] rd_kind_reg;
  wire [3:0] rd_byte_reg;
  wire [COEF_ADDR_W-1:0] rd_coef_addr_reg;
  wire [CNT_W-1:0] rd_value_reg;
  wire [COEF_SET_W-1:0] capture_reg;
  reg [COEF_SET_W-1:0] capture_next;
  wire [7:0] rd_data_reg;
  reg [7:0] rd_data_next;
  wire rd_done_reg;
  reg rd_done_next;

  // Coefficient staging
  wire [STAGE_W-1:0] coef_stage_reg;
  reg [STAGE_W-1:0] coef_stage_next;

  // Counter reports
  wire apply_accepted_valid_reg;
  wire apply_refused_valid_reg;
  wire [INC_W-1:0] ecc_corrected_reg;
  wire [INC_W-1:0] ecc_uncorrectable_reg;

  // Register the bus request. Writes are dropped during initialization, when
  // the I2C target does not acknowledge, so the zeroing owns the RAM write port.
  wire req_load = reg_wr_valid || reg_rd_valid;

  msf_tmr_reg #(
      .WIDTH(REQUEST_W)
  ) u_request (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        reg_wr_valid && !init_busy,
        reg_rd_valid,
        req_load ? reg_addr : req_addr_reg,
        req_load ? reg_wr_data : req_data_reg
      }),
      .q({req_wr_reg, req_rd_reg, req_addr_reg, req_data_reg}),
      .mismatch(unit_mismatch[0])
  );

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
  wire [MASK_WORD_INDEX_W-2:0] mask_word = {mask_bank_layer, mask_byte_field[MASK_BYTE_W-1:3]};
  wire [2:0] mask_lane = mask_byte_field[2:0];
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

  // Keep the first posted write, a second one cannot arrive at the I2C rate
  wire post_take = post_write && !post_valid_reg;
  wire post_valid_next = post_write || (post_valid_reg && !replay);

  msf_tmr_reg #(
      .WIDTH(POST_W)
  ) u_post (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        post_valid_next,
        post_take ? req_addr_reg : post_addr_reg,
        post_take ? req_data_reg : post_data_reg
      }),
      .q({post_valid_reg, post_addr_reg, post_data_reg}),
      .mismatch(unit_mismatch[1])
  );

  // Accept shadow and global writes
  wire write_now = replay || (req_wr_reg && !(!addr_global && addr_live) && !post_write);
  wire wr_mask = write_now && target == T_MASK;
  wire wr_offset = write_now && target == T_OFFSET;
  wire wr_coef = write_now && target == T_COEF;
  wire coef_commit = wr_coef && coef_byte == COEF_LAST_BYTE;

  // Strip masks and offsets
  wire [7:0] access_mask_byte;
  wire [OFFSET_W-1:0] access_offset_value;
  wire mask_scrub_fixed;
  wire mask_scrub_double;
  wire offset_scrub_fixed;
  wire offset_scrub_double;

  msf_config_tables #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES),
      .LAYER_W(LAYER_W),
      .STRIP_W(STRIP_W),
      .CENT_W(CENT_W),
      .OFFSET_W(OFFSET_W),
      .MASK_WORD_INDEX_W(MASK_WORD_INDEX_W),
      .OFFSET_INDEX_W(OFFSET_INDEX_W),
      .OFFSET_CODE_W(OFFSET_CODE_W)
  ) u_tables (
      .clk(clk),
      .rst(rst),
      .scrub_enable(scrub_reg),
      .copy_start(copy_start_reg),
      .copy_from(live_bank_reg),
      .access_mask_word(mask_word),
      .access_mask_lane(mask_lane),
      .access_offset_item(offset_item),
      .access_offset_high(target_byte[0]),
      .access_data(access_data),
      .mask_wr_en(wr_mask),
      .offset_wr_en(wr_offset),
      .access_mask_byte(access_mask_byte),
      .access_offset_value(access_offset_value),
      .mask_rd_bank(mask_rd_bank),
      .mask_rd_layer(mask_rd_layer),
      .mask_rd_strip(mask_rd_strip),
      .mask_rd_pair(mask_rd_pair),
      .mask_rd_bit(mask_rd_bit),
      .mask_rd_err(mask_rd_err),
      .offsets(offsets),
      .mask_scrub_fixed(mask_scrub_fixed),
      .mask_scrub_double(mask_scrub_double),
      .offset_scrub_fixed(offset_scrub_fixed),
      .offset_scrub_double(offset_scrub_double),
      .mismatch(tables_mismatch)
  );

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

  msf_tmr_reg #(
      .WIDTH(2 * NUM_LAYERS * Z_W)
  ) u_z_pos (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(z_pos_next),
      .q(z_pos_reg),
      .mismatch(unit_mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_threshold (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(threshold_next),
      .q(threshold_reg),
      .mismatch(unit_mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_cluster_width (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cluster_width_next),
      .q(cluster_width_reg),
      .mismatch(unit_mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(2 * ROAD_W)
  ) u_road_width (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(road_width_next),
      .q(road_width_reg),
      .mismatch(unit_mismatch[5])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_min_layers (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(min_layers_next),
      .q(min_layers_reg),
      .mismatch(unit_mismatch[6])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CFG4_W)
  ) u_qual_layers (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(qual_layers_next),
      .q(qual_layers_reg),
      .mismatch(unit_mismatch[7])
  );

  msf_tmr_reg #(
      .WIDTH(2 * CHI2_CUT_W)
  ) u_qual_chi2 (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(qual_chi2_next),
      .q(qual_chi2_reg),
      .mismatch(unit_mismatch[8])
  );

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

  msf_tmr_reg #(
      .WIDTH(BCID_W),
      .RESET_VALUE(ORBIT_RESET)
  ) u_orbit_length (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(orbit_length_next),
      .q(orbit_length_reg),
      .mismatch(unit_mismatch[9])
  );

  msf_tmr_reg #(
      .WIDTH(BCID_W)
  ) u_bcr_value (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(bcr_value_next),
      .q(bcr_value_reg),
      .mismatch(unit_mismatch[10])
  );

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_cal_delay (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cal_delay_next),
      .q(cal_delay_reg),
      .mismatch(unit_mismatch[11])
  );

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_watchdog (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(watchdog_next),
      .q(watchdog_reg),
      .mismatch(unit_mismatch[12])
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
      .mismatch(unit_mismatch[13])
  );

  msf_tmr_reg #(
      .WIDTH(REFUSED_W)
  ) u_refused (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({orbit_refused_next, apply_refused_next}),
      .q({orbit_refused_reg, apply_refused_reg}),
      .mismatch(unit_mismatch[14])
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
      .mismatch(unit_mismatch[15])
  );

  // Collect coefficient bytes 0 to 13
  always @(*) begin
    coef_stage_next = coef_stage_reg;
    if (wr_coef && !coef_commit) begin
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
      .mismatch(unit_mismatch[16])
  );

  // Share the coefficient RAM read port. A register read takes it only in a
  // cycle without a fitter read, because the fitter is never stalled. The
  // fitter reads at most four cycles in a row, one per segment, so the read
  // still ends within eight cycles.
  wire rd_coef_first = (rd_state_reg == RD_DECODE) && (target == T_COEF) && (target_byte == 4'd0);
  wire rd_issue = (rd_coef_first || (rd_state_reg == RD_WAIT_RAM)) && !coef_rd_valid;
  wire [COEF_ADDR_W-1:0] rd_issue_addr = (rd_state_reg == RD_WAIT_RAM) ? rd_coef_addr_reg : coef_addr;
  wire copy_end;
  wire coef_scrub_fixed;
  wire coef_scrub_double;

  msf_config_coef #(
      .NUM_LAYERS (NUM_LAYERS),
      .COEF_ADDR_W(COEF_ADDR_W)
  ) u_coef (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .scrub_enable(scrub_reg),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_mask(coef_rd_mask),
      .coef_rd_data(coef_rd_data),
      .coef_rd_err(coef_rd_err),
      .reg_rd_en(rd_issue),
      .reg_rd_addr(rd_issue_addr),
      .commit_en(coef_commit),
      .commit_addr(coef_addr),
      .commit_data({access_data, coef_stage_reg}),
      .copy_begin(drain_end),
      .copy_active(copy_reg),
      .copy_from(live_bank_reg),
      .copy_end(copy_end),
      .scrub_fixed(coef_scrub_fixed),
      .scrub_double(coef_scrub_double),
      .mismatch(coef_mismatch)
  );

  // Select the value of the addressed register
  reg [CNT_W-1:0] target_value;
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
      T_MASK: target_value = {8'd0, access_mask_byte};
      T_OFFSET: target_value = {{(CNT_W - OFFSET_W) {1'b0}}, access_offset_value};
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

  // Hold the decoded read
  wire rd_hold = rd_state_reg == RD_DECODE;

  msf_tmr_reg #(
      .WIDTH(READ_W)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        rd_state_next,
        rd_hold ? target_kind : rd_kind_reg,
        rd_hold ? target_byte : rd_byte_reg,
        rd_hold ? coef_addr : rd_coef_addr_reg,
        rd_hold ? target_value : rd_value_reg,
        rd_data_next,
        rd_done_next
      }),
      .q({
        rd_state_reg,
        rd_kind_reg,
        rd_byte_reg,
        rd_coef_addr_reg,
        rd_value_reg,
        rd_data_reg,
        rd_done_reg
      }),
      .mismatch(unit_mismatch[17])
  );

  msf_tmr_reg #(
      .WIDTH(COEF_SET_W)
  ) u_capture (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(capture_next),
      .q(capture_reg),
      .mismatch(unit_mismatch[18])
  );

  // Track an accepted apply until its load in the next crossing
  reg apply_recent_next;
  reg apply_armed_next;
  reg live_bank_next;
  reg [EPOCH_NUM_W-1:0] epoch_next;
  reg epoch_first_next;

  // Arm an apply seen in phase 0 at once. The decoder reports an apply one
  // cycle after its transfer, so it was received in phase 8 of the crossing
  // before, and its load comes in phase 8 of this crossing.
  always @(*) begin
    if (xing_start) begin
      apply_recent_next = 1'b0;
      apply_armed_next  = apply_armed_reg || apply_recent_reg || apply_accept;
    end else begin
      apply_recent_next = apply_recent_reg || apply_accept;
      apply_armed_next  = apply_armed_reg && !apply_load;
    end
  end

  // Switch the live bank for crossing S
  always @(*) begin
    live_bank_next   = live_bank_reg;
    epoch_next       = epoch_reg;
    epoch_first_next = epoch_first_reg;
    if (epoch_switch) begin
      live_bank_next   = !live_bank_reg;
      epoch_next       = epoch_reg + 1'b1;
      epoch_first_next = 1'b1;
    end else if (xing_start) begin
      epoch_first_next = 1'b0;
    end
  end

  // Count the drain in cycles from phase 0 of S, then copy
  reg drain_next;
  reg [DRAIN_W-1:0] drain_left_next;
  reg copy_next;

  always @(*) begin
    drain_next = drain_reg;
    drain_left_next = drain_left_reg;
    if (epoch_switch) begin
      drain_next = 1'b1;
      drain_left_next = DRAIN_LAST;
    end else if (drain_end) begin
      drain_next = 1'b0;
    end else if (drain_reg) begin
      drain_left_next = drain_left_reg - 1'b1;
    end
    copy_next = drain_end || (copy_reg && !copy_end);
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

  msf_tmr_reg #(
      .WIDTH(EPOCH_STATE_W + DRAIN_STATE_W)
  ) u_epoch (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        live_bank_next,
        epoch_next,
        apply_recent_next,
        apply_armed_next,
        epoch_first_next,
        drain_next,
        drain_left_next,
        copy_next,
        drain_end
      }),
      .q({
        live_bank_reg,
        epoch_reg,
        apply_recent_reg,
        apply_armed_reg,
        epoch_first_reg,
        drain_reg,
        drain_left_reg,
        copy_reg,
        copy_start_reg
      }),
      .mismatch(unit_mismatch[19])
  );

  msf_tmr_reg #(
      .WIDTH(XING_TABLE_W)
  ) u_xing_table (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({xing_bank_next, xing_epoch_next, xing_epoch_first_next}),
      .q({xing_bank_reg, xing_epoch_reg, xing_epoch_first_reg}),
      .mismatch(unit_mismatch[20])
  );

  // Report apply decisions and scrub results to the counters
  wire [INC_W-1:0] scrub_fixed_count;
  wire [INC_W-1:0] scrub_double_count;

  msf_count_ones #(
      .IN_W (SCRUB_TABLES),
      .OUT_W(INC_W)
  ) u_scrub_fixed_count (
      .bits ({mask_scrub_fixed, offset_scrub_fixed, coef_scrub_fixed}),
      .count(scrub_fixed_count)
  );

  msf_count_ones #(
      .IN_W (SCRUB_TABLES),
      .OUT_W(INC_W)
  ) u_scrub_double_count (
      .bits ({mask_scrub_double, offset_scrub_double, coef_scrub_double}),
      .count(scrub_double_count)
  );

  msf_tmr_reg #(
      .WIDTH(REPORT_W)
  ) u_report (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({apply_accept, apply_refuse, scrub_fixed_count, scrub_double_count}),
      .q({
        apply_accepted_valid_reg, apply_refused_valid_reg, ecc_corrected_reg, ecc_uncorrectable_reg
      }),
      .mismatch(unit_mismatch[21])
  );

  // Count the corrected registers of the unit and its tables
  wire [VOTES_W-1:0] mismatch_sum;
  reg  [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits ({coef_mismatch, tables_mismatch, unit_mismatch}),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign reg_rd_data = rd_data_reg;
  assign reg_rd_done = rd_done_reg;
  assign apply_accepted_valid = apply_accepted_valid_reg;
  assign apply_refused_valid = apply_refused_valid_reg;
  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;
  assign xing_bank = xing_bank_reg;
  assign xing_epoch = xing_epoch_reg;
  assign xing_epoch_first = xing_epoch_first_reg;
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
