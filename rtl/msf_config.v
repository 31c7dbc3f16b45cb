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
    input  [                           `MSF_SEQ_W-1:0] seq,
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
  localparam CFG4_W = `MSF_CFG4_W;
  localparam ROAD_W = `MSF_ROAD_W;
  localparam CHI2_CUT_W = `MSF_CHI2_CUT_W;
  localparam Z_W = `MSF_Z_W;
  localparam CNT_W = `MSF_CNT_W;
  localparam INC_W = `MSF_CNT_INC_W;
  localparam COEF_SET_W = `MSF_COEF_SET_W;
  localparam WORD_W = `MSF_MASK_WORD_W;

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

  // Voted register groups
  localparam REQUEST_W = 2 + ADDR_W + 8;
  localparam POST_W = 1 + ADDR_W + 8;
  localparam REPORT_W = 2 + 2 * INC_W;
  localparam SCRUB_TABLES = 3;
  localparam OWN_VOTED = 3;
  localparam EPOCH_VOTED = 2;
  localparam READ_VOTED = 2;
  localparam REGISTERS_VOTED = 15;
  localparam TABLES_VOTED = 6;
  localparam COEF_VOTED = 3;
  localparam NUM_VOTED = OWN_VOTED + EPOCH_VOTED + READ_VOTED + REGISTERS_VOTED + TABLES_VOTED +
      COEF_VOTED;
  localparam VOTES_W = `MSF_VOTES_CONFIG_W;

  wire [OWN_VOTED-1:0] unit_mismatch;
  wire [EPOCH_VOTED-1:0] epoch_mismatch;
  wire [READ_VOTED-1:0] read_mismatch;
  wire [REGISTERS_VOTED-1:0] registers_mismatch;
  wire [TABLES_VOTED-1:0] tables_mismatch;
  wire [COEF_VOTED-1:0] coef_mismatch;

  // Register bus request
  wire req_wr_reg;
  wire req_rd_reg;
  wire [ADDR_W-1:0] req_addr_reg;
  wire [7:0] req_data_reg;

  // Posted shadow write
  wire post_valid_reg;
  wire [ADDR_W-1:0] post_addr_reg;
  wire [7:0] post_data_reg;

  // Epoch state
  wire apply_accept;
  wire apply_refuse;
  wire live_bank;
  wire [7:0] epoch;
  wire drain;
  wire drain_end;
  wire copy;
  wire copy_start;
  wire copy_end;

  // Registers
  wire orbit_refused;
  wire apply_refused;
  wire [STAGE_W-1:0] coef_stage;

  // Register read pipeline
  wire read_decode;
  wire rd_issue;
  wire [COEF_ADDR_W-1:0] rd_issue_addr;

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

  // Epoch switch, drain, copy and crossing table
  msf_config_epoch u_epoch_control (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .xing_start(xing_start),
      .seq(seq),
      .apply_receive(apply_receive),
      .apply_load(apply_load),
      .resync_load(resync_load),
      .copy_end(copy_end),
      .apply_accept(apply_accept),
      .apply_refuse(apply_refuse),
      .live_bank(live_bank),
      .epoch(epoch),
      .drain(drain),
      .drain_end(drain_end),
      .copy(copy),
      .copy_start(copy_start),
      .xing_bank(xing_bank),
      .xing_epoch(xing_epoch),
      .xing_epoch_first(xing_epoch_first),
      .mismatch(epoch_mismatch)
  );

  // Replay a posted write when the copy is over. It waits for a cycle in which
  // no request or read decode needs the address decoder.
  wire replay = post_valid_reg && !drain && !copy && !req_wr_reg && !read_decode;
  wire [ADDR_W-1:0] access_addr = replay ? post_addr_reg : req_addr_reg;
  wire [7:0] access_data = replay ? post_data_reg : req_data_reg;

  // Split the address into bank and offset
  wire addr_global = access_addr[`MSF_REG_GLOBAL_BIT];
  wire addr_live = access_addr[`MSF_REG_LIVE_BIT];
  wire [ADDR_W-1:0] bank_offset = {2'b00, access_addr[`MSF_REG_LIVE_BIT-1:0]};
  wire addr_bank = addr_live ? live_bank : !live_bank;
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
  wire [MASK_WORD_INDEX_W-2:0] mask_word;
  wire [2:0] mask_lane = mask_byte_field[2:0];
  wire [OFFSET_INDEX_W-1:0] offset_item = {offset_bank_layer, offset_slope_field[SLOPE_W-1:0]};
  wire [COEF_ADDR_W-1:0] coef_addr = {addr_bank, coef_mask_field[NUM_LAYERS-1:0]};
  wire [5:0] counter_index = counter_field[5:0];

  // Select the strip-mask word, none below the byte lane when a layer fits one word
  generate
    if (MASK_BYTE_W > 3) begin : g_mask_word_field
      assign mask_word = {mask_bank_layer, mask_byte_field[MASK_BYTE_W-1:3]};
    end else begin : g_mask_one_word
      assign mask_word = mask_bank_layer;
    end
  endgenerate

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
  wire bank_hold = drain || copy || post_valid_reg;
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
  wire status_read = read_decode && target == T_STATUS;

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
      .scrub_enable(scrub_enable),
      .copy_start(copy_start),
      .copy_from(live_bank),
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

  // Banked and global registers
  msf_config_registers #(
      .NUM_LAYERS(NUM_LAYERS),
      .LAYER_W(LAYER_W)
  ) u_registers (
      .clk(clk),
      .rst(rst),
      .copy_start(copy_start),
      .live_bank(live_bank),
      .addr_bank(addr_bank),
      .z_layer(z_layer_field[LAYER_W-1:0]),
      .high_byte(target_byte[0]),
      .coef_byte(coef_byte),
      .access_data(access_data),
      .wr_z_pos(write_now && target == T_Z_POS),
      .wr_threshold(write_now && target == T_THRESHOLD),
      .wr_cluster_width(write_now && target == T_CLUSTER_WIDTH),
      .wr_road_width(write_now && target == T_ROAD_WIDTH),
      .wr_min_layers(write_now && target == T_MIN_LAYERS),
      .wr_qual_layers(write_now && target == T_QUAL_LAYERS),
      .wr_qual_chi2(write_now && target == T_QUAL_CHI2),
      .wr_orbit_length(write_now && target == T_ORBIT_LENGTH),
      .wr_bcr_value(write_now && target == T_BCR_VALUE),
      .wr_cal_delay(write_now && target == T_CAL_DELAY),
      .wr_watchdog(write_now && target == T_WATCHDOG),
      .wr_scrub(write_now && target == T_SCRUB),
      .wr_coef_stage(wr_coef && !coef_commit),
      .status_read(status_read),
      .apply_refuse(apply_refuse),
      .z_pos(z_pos),
      .threshold(threshold),
      .cluster_width(cluster_width),
      .road_width(road_width),
      .min_layers(min_layers),
      .qual_layers(qual_layers),
      .qual_chi2(qual_chi2),
      .orbit_length(orbit_length),
      .bcr_value(bcr_value),
      .cal_delay(cal_delay),
      .watchdog_margin(watchdog_margin),
      .scrub_enable(scrub_enable),
      .orbit_refused(orbit_refused),
      .apply_refused(apply_refused),
      .coef_stage(coef_stage),
      .mismatch(registers_mismatch)
  );

  // Coefficient table
  wire coef_scrub_fixed;
  wire coef_scrub_double;

  msf_config_coef #(
      .NUM_LAYERS (NUM_LAYERS),
      .COEF_ADDR_W(COEF_ADDR_W)
  ) u_coef (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .scrub_enable(scrub_enable),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_mask(coef_rd_mask),
      .coef_rd_data(coef_rd_data),
      .coef_rd_err(coef_rd_err),
      .reg_rd_en(rd_issue),
      .reg_rd_addr(rd_issue_addr),
      .commit_en(coef_commit),
      .commit_addr(coef_addr),
      .commit_data({access_data, coef_stage}),
      .copy_begin(drain_end),
      .copy_active(copy),
      .copy_from(live_bank),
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
    status_value[STATUS_LIVE] = live_bank;
    status_value[STATUS_DRAIN] = drain;
    status_value[STATUS_COPY] = copy;
    status_value[STATUS_INIT] = init_busy;
    status_value[STATUS_ORBIT_REFUSED] = orbit_refused;
    status_value[STATUS_APPLY_REFUSED] = apply_refused;
  end

  always @(*) begin
    case (target)
      T_MASK: target_value = {8'd0, access_mask_byte};
      T_OFFSET: target_value = {{(CNT_W - OFFSET_W) {1'b0}}, access_offset_value};
      T_Z_POS: target_value = {8'd0, z_pos[z_bank_layer*Z_W+:Z_W]};
      T_THRESHOLD: target_value = {12'd0, threshold[addr_bank*CFG4_W+:CFG4_W]};
      T_CLUSTER_WIDTH: target_value = {12'd0, cluster_width[addr_bank*CFG4_W+:CFG4_W]};
      T_ROAD_WIDTH: target_value = {8'd0, road_width[addr_bank*ROAD_W+:ROAD_W]};
      T_MIN_LAYERS: target_value = {12'd0, min_layers[addr_bank*CFG4_W+:CFG4_W]};
      T_QUAL_LAYERS: target_value = {12'd0, qual_layers[addr_bank*CFG4_W+:CFG4_W]};
      T_QUAL_CHI2: target_value = {8'd0, qual_chi2[addr_bank*CHI2_CUT_W+:CHI2_CUT_W]};
      T_ID: target_value = `MSF_ID_VALUE;
      T_BUILD: target_value = {8'd0, BUILD_VALUE};
      T_ORBIT_LENGTH: target_value = {4'd0, orbit_length};
      T_BCR_VALUE: target_value = {4'd0, bcr_value};
      T_CAL_DELAY: target_value = {8'd0, cal_delay};
      T_WATCHDOG: target_value = {8'd0, watchdog_margin};
      T_SCRUB: target_value = {15'd0, scrub_enable};
      T_STATUS: target_value = {8'd0, status_value};
      T_EPOCH: target_value = {8'd0, epoch};
      T_COUNTER: target_value = counters[counter_index*CNT_W+:CNT_W];
      default: target_value = {CNT_W{1'b0}};
    endcase
  end

  // Register read pipeline
  msf_config_read #(
      .COEF_ADDR_W(COEF_ADDR_W)
  ) u_register_read (
      .clk(clk),
      .rst(rst),
      .req_rd(req_rd_reg),
      .target_none(target == T_NONE),
      .target_wide(target_wide),
      .target_coef(target == T_COEF),
      .target_byte(target_byte),
      .target_value(target_value),
      .coef_addr(coef_addr),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_data(coef_rd_data),
      .decode(read_decode),
      .rd_issue(rd_issue),
      .rd_issue_addr(rd_issue_addr),
      .reg_rd_data(reg_rd_data),
      .reg_rd_done(reg_rd_done),
      .mismatch(read_mismatch)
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
      .mismatch(unit_mismatch[2])
  );

  // Count the corrected registers of the unit and its tables
  wire [VOTES_W-1:0] mismatch_sum;
  reg  [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits({
        coef_mismatch,
        tables_mismatch,
        registers_mismatch,
        read_mismatch,
        epoch_mismatch,
        unit_mismatch
      }),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign apply_accepted_valid = apply_accepted_valid_reg;
  assign apply_refused_valid = apply_refused_valid_reg;
  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
