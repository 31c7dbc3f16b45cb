// Segment fitter

`include "msf_defs.vh"

module msf_fitter #(
    parameter NUM_LAYERS    = 8,
    parameter NUM_STRIPS    = 512,
    parameter NUM_SLOPES    = 64,
    parameter NUM_BINS      = 128,
    parameter NUM_SEGMENTS  = 4,
    parameter LINK_W        = 32,
    parameter HB_SLOTS      = 8,
    parameter LAYER_W       = $clog2(NUM_LAYERS),
    parameter STRIP_W       = $clog2(NUM_STRIPS),
    parameter CENT_W        = STRIP_W + 3,
    parameter SLOPE_W       = $clog2(NUM_SLOPES),
    parameter BIN_W         = $clog2(NUM_BINS),
    parameter OFFSET_W      = CENT_W + 1,
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W,
    parameter FIT_INT_W     = CENT_W + 2,
    parameter CHI2_W        = (LINK_W == 32) ? 8 : 7,
    parameter SEG_W         = SLOPE_W + BIN_W + NUM_LAYERS + 2 + CHI2_W + 11 + FIT_INT_W
) (
    input clk,
    input rst,
    input resync_load_early,

    input [`MSF_PHASE_W-1:0] phase,
    input [`MSF_SEQ_W-1:0] seq,
    input [`MSF_HB_BANKS-1:0] xing_bank,
    input [`MSF_SEQ_W-1:0] closed_through,

    output [          `MSF_SEQ_W-1:0] cand_rd_seq,
    input  [        NUM_SEGMENTS-1:0] cand_valid,
    input  [NUM_SEGMENTS*SLOPE_W-1:0] cand_slope,
    input  [  NUM_SEGMENTS*BIN_W-1:0] cand_bin,

    output [                `MSF_SEQ_W-1:0] hb_rd_seq,
    input  [       NUM_LAYERS*HB_SLOTS-1:0] hb_rd_valid,
    input  [NUM_LAYERS*HB_SLOTS*CENT_W-1:0] hb_rd_centroid,

    output                       coef_rd_valid,
    output                       coef_rd_bank,
    output [     NUM_LAYERS-1:0] coef_rd_mask,
    input  [`MSF_COEF_SET_W-1:0] coef_rd_data,
    input                        coef_rd_err,

    input [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets,
    input [                2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    input [                        2*`MSF_ROAD_W-1:0] road_width,
    input [                        2*`MSF_CFG4_W-1:0] min_layers,
    input [                        2*`MSF_CFG4_W-1:0] qual_layers,
    input [                    2*`MSF_CHI2_CUT_W-1:0] qual_chi2,

    output                          m_fit_valid,
    output [        `MSF_SEQ_W-1:0] m_fit_seq,
    output [  `MSF_SEG_COUNT_W-1:0] m_fit_count,
    output [NUM_SEGMENTS*SEG_W-1:0] m_fit_segments,

    output table_err_valid,
    output [`MSF_SEQ_W-1:0] table_err_seq,

    output [`MSF_VOTES_FITTER_W-1:0] vote_mismatch_count
);

  // Datapath widths
  localparam Z_W = `MSF_Z_W;
  localparam NUM_VOTED = 3;
  localparam VOTES_W = `MSF_VOTES_FITTER_W;
  localparam COEF_W = `MSF_COEF_W;
  localparam FRAC = `MSF_COEF_FRAC;
  localparam SLOPE_FIT_W = `MSF_FIT_SLOPE_W;
  localparam SLOPE_FRAC = 6;
  localparam SLOPE_SHIFT = FRAC - SLOPE_FRAC;
  localparam VAL_W = CENT_W + 1;
  localparam ZV_W = Z_W + VAL_W;
  localparam NUM_W = LAYER_W + 1;
  localparam SUM_V_W = VAL_W + LAYER_W;
  localparam OP_W = ZV_W + LAYER_W;
  localparam PROD_W = COEF_W + OP_W + 1;
  localparam INTER_W = FIT_INT_W + 1;
  localparam ERR_ABS_W = 11;
  localparam SQ_W = 2 * ERR_ABS_W;
  localparam SQ_SUM_W = SQ_W + LAYER_W;
  localparam TREE_W = (SQ_SUM_W > OP_W) ? SQ_SUM_W : OP_W;
  localparam TREE_TERMS = 8;
  localparam CHI2_SHIFT = 14;
  localparam CHI2_MAX = (1 << CHI2_W) - 1;
  localparam [CHI2_W-1:0] CHI2_TOP = CHI2_MAX;
  localparam integer QUEUE_LAST = NUM_SEGMENTS - 1;
  localparam [`MSF_SEG_COUNT_W-1:0] QUEUE_FILL = QUEUE_LAST[`MSF_SEG_COUNT_W-1:0];
  localparam WARM_W = 4;
  localparam READ_W = WARM_W + 1 + `MSF_SEQ_W + 1 + 2;
  localparam [4:0] BIN_HALF = 5'd16;

  // Schedule
  localparam [`MSF_PHASE_W-1:0] LOAD_PHASE = `MSF_FIT_RD_PHASE - 1;
  localparam [`MSF_PHASE_W-1:0] CAND_PHASE = `MSF_FIT_RD_PHASE + 1;
  localparam [`MSF_PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [`MSF_SEQ_W-1:0] XING_DELAY = `MSF_FIT_XING_DELAY;
  localparam integer RESULT_XING_COUNT = `MSF_CYC_FIT / `MSF_XING_CYCLES;
  localparam integer OUT_PHASE_INDEX = `MSF_CYC_FIT % `MSF_XING_CYCLES - 1;
  localparam [`MSF_SEQ_W-1:0] RESULT_XINGS = RESULT_XING_COUNT[`MSF_SEQ_W-1:0];
  localparam [`MSF_PHASE_W-1:0] OUT_PHASE = OUT_PHASE_INDEX[`MSF_PHASE_W-1:0];
  localparam [WARM_W-1:0] WARM_READ = XING_DELAY[WARM_W-1:0];
  localparam [WARM_W-1:0] WARM_DONE = RESULT_XING_COUNT[WARM_W-1:0];

  // The read crossing starts 11 crossings behind crossing 0, so the idle
  // reader never addresses a crossing that is being written.
  localparam [`MSF_SEQ_W-1:0] RD_SEQ_RESET = -XING_DELAY;

  // Pipeline stages, numbered by the register that ends them
  localparam ST_ROAD = 0;
  localparam ST_PICK = 2;
  localparam ST_VALUE = 3;
  localparam ST_SUM = 4;
  localparam ST_PROD = ST_SUM + 4;
  localparam ST_SAT = ST_PROD + 1;
  localparam ST_CHI = ST_SAT + 3;

  // Sideband fields
  localparam SIDE_CAND = 0;
  localparam SIDE_BANK = 1;
  localparam SIDE_BIN = 2;
  localparam SIDE_SLOPE = SIDE_BIN + BIN_W;
  localparam SIDE_SEQ = SIDE_SLOPE + SLOPE_W;
  localparam SIDE_W = SIDE_SEQ + `MSF_SEQ_W;

  // Keep a copy of the resync
  wire resync_load_reg;
  wire resync_mismatch;

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync_load (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (resync_load_early),
      .q       (resync_load_reg),
      .mismatch(resync_mismatch)
  );

  // Load the read crossing in phase 3
  // The read crossing is held until the next phase 3, because the choice
  // stages read the registered hit-buffer output directly for nine cycles.
  // The warm-up count restarts on a resync, so the crossings read or fitted
  // before the first live one give no result.
  wire [WARM_W-1:0] warm;
  wire rd_live;
  wire [`MSF_SEQ_W-1:0] rd_seq;
  wire rd_bank;
  wire [1:0] rd_closed;
  reg [WARM_W-1:0] warm_next;
  reg rd_live_next;
  reg [`MSF_SEQ_W-1:0] rd_seq_next;
  reg rd_bank_next;
  reg [1:0] rd_closed_next;
  wire read_mismatch;

  wire [`MSF_SEQ_W-1:0] rd_seq_load = seq - XING_DELAY;

  // Note in phase 5 whether the read crossing has closed
  // A crossing still open then was held past its forced close, so it gets no
  // result and its frame slot reports a missing fit. The flag of n is kept
  // beside that of n + 1 until the result of n leaves.
  wire [`MSF_SEQ_W-1:0] rd_close_distance = closed_through - rd_seq;
  wire rd_closed_now = rd_live && (rd_close_distance <= XING_DELAY);

  always @(*) begin
    warm_next = warm;
    rd_live_next = rd_live;
    rd_seq_next = rd_seq;
    rd_bank_next = rd_bank;
    rd_closed_next = rd_closed;
    if (phase == LAST_PHASE && warm != WARM_DONE) begin
      warm_next = warm + 1'b1;
    end
    if (phase == LOAD_PHASE) begin
      rd_live_next = warm >= WARM_READ;
      rd_seq_next  = rd_seq_load;
      rd_bank_next = xing_bank[rd_seq_load[`MSF_HB_BANK_W-1:0]];
    end
    if (phase == CAND_PHASE) begin
      rd_closed_next = {rd_closed[0], rd_closed_now};
    end
    if (resync_load_reg) begin
      warm_next = {WARM_W{1'b0}};
      rd_live_next = 1'b0;
      rd_closed_next = 2'b00;
    end
  end

  msf_tmr_reg #(
      .WIDTH(READ_W),
      .RESET_VALUE({{WARM_W{1'b0}}, 1'b0, RD_SEQ_RESET, 1'b0, 2'b00})
  ) u_read (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({warm_next, rd_live_next, rd_seq_next, rd_bank_next, rd_closed_next}),
      .q       ({warm, rd_live, rd_seq, rd_bank, rd_closed}),
      .mismatch(read_mismatch)
  );

  assign cand_rd_seq = rd_seq;
  assign hb_rd_seq   = rd_seq;

  // Issue one candidate a cycle
  wire [`MSF_SEG_COUNT_W-1:0] queue_left;
  reg [`MSF_SEG_COUNT_W-1:0] queue_left_next;
  wire queue_mismatch;
  reg [NUM_SEGMENTS-1:0] queue_valid_reg;
  reg [NUM_SEGMENTS*SLOPE_W-1:0] queue_slope_reg;
  reg [NUM_SEGMENTS*BIN_W-1:0] queue_bin_reg;

  wire issue_first = rd_live && phase == CAND_PHASE;
  wire issue_rest = queue_left != 0;
  wire issue_valid = issue_first || issue_rest;
  wire issue_cand = issue_first ? cand_valid[0] : queue_valid_reg[0];
  wire [SLOPE_W-1:0] issue_slope = issue_first ? cand_slope[SLOPE_W-1:0] : queue_slope_reg[SLOPE_W-1:0];
  wire [BIN_W-1:0] issue_bin = issue_first ? cand_bin[BIN_W-1:0] : queue_bin_reg[BIN_W-1:0];

  always @(*) begin
    queue_left_next = queue_left;
    if (issue_first) begin
      queue_left_next = QUEUE_FILL;
    end else if (issue_rest) begin
      queue_left_next = queue_left - 1'b1;
    end
    if (resync_load_reg) begin
      queue_left_next = {`MSF_SEG_COUNT_W{1'b0}};
    end
  end

  msf_tmr_reg #(
      .WIDTH(`MSF_SEG_COUNT_W)
  ) u_queue_left (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (queue_left_next),
      .q       (queue_left),
      .mismatch(queue_mismatch)
  );

  // Hold the remaining candidates
  // They are captured in phase 5, so the collector output may change later.
  always @(posedge clk) begin
    if (issue_first) begin
      queue_valid_reg <= cand_valid >> 1;
      queue_slope_reg <= cand_slope >> SLOPE_W;
      queue_bin_reg   <= cand_bin >> BIN_W;
    end else if (issue_rest) begin
      queue_valid_reg <= queue_valid_reg >> 1;
      queue_slope_reg <= queue_slope_reg >> SLOPE_W;
      queue_bin_reg   <= queue_bin_reg >> BIN_W;
    end
  end

  // Carry valid and sideband down the pipeline
  reg [ST_CHI:ST_ROAD] valid_reg;
  reg [SIDE_W-1:0] side_reg[ST_ROAD:ST_CHI];

  wire [SIDE_W-1:0] issue_side = {rd_seq, issue_slope, issue_bin, rd_bank, issue_cand};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ST_CHI - ST_ROAD + 1{1'b0}};
    end else begin
      valid_reg <= {valid_reg[ST_CHI-1:ST_ROAD], issue_valid} & {ST_CHI - ST_ROAD + 1{!resync_load_reg}};
    end
  end

  always @(posedge clk) begin : side_shift
    integer stage;
    side_reg[ST_ROAD] <= issue_side;
    for (stage = ST_ROAD + 1; stage <= ST_CHI; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
  end

  // Centre the roads and choose the nearest hits
  wire issue_offset_err;
  wire [NUM_LAYERS-1:0] pick_hit;
  wire [NUM_LAYERS*VAL_W-1:0] hit_value;
  wire [NUM_LAYERS*ZV_W-1:0] hit_weighted;
  wire [NUM_LAYERS-1:0] hit_mask;
  wire [NUM_W-1:0] hit_count;

  msf_fit_road #(
      .NUM_LAYERS   (NUM_LAYERS),
      .NUM_SLOPES   (NUM_SLOPES),
      .HB_SLOTS     (HB_SLOTS),
      .CENT_W       (CENT_W),
      .BIN_W        (BIN_W),
      .LAYER_W      (LAYER_W),
      .SLOPE_W      (SLOPE_W),
      .OFFSET_W     (OFFSET_W),
      .OFFSET_CODE_W(OFFSET_CODE_W),
      .VAL_W        (VAL_W),
      .ZV_W         (ZV_W),
      .NUM_W        (NUM_W)
  ) u_road (
      .clk             (clk),
      .issue_bank      (rd_bank),
      .issue_slope     (issue_slope),
      .issue_bin       (issue_bin),
      .road_bank       (side_reg[ST_ROAD][SIDE_BANK]),
      .pick_bank       (side_reg[ST_PICK][SIDE_BANK]),
      .pick_bin        (side_reg[ST_PICK][SIDE_BIN+:BIN_W]),
      .offsets         (offsets),
      .z_pos           (z_pos),
      .road_width      (road_width),
      .hb_rd_valid     (hb_rd_valid),
      .hb_rd_centroid  (hb_rd_centroid),
      .issue_offset_err(issue_offset_err),
      .pick_mask       (pick_hit),
      .hit_value       (hit_value),
      .hit_weighted    (hit_weighted),
      .hit_mask        (hit_mask),
      .hit_count       (hit_count)
  );

  // Report a double error of an offset or a coefficient set with the
  // candidate's crossing, once the coefficients are back
  reg [ST_VALUE:ST_ROAD] offset_err_reg;
  reg table_err_valid_reg;
  reg [`MSF_SEQ_W-1:0] table_err_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      offset_err_reg <= {ST_VALUE - ST_ROAD + 1{1'b0}};
      table_err_valid_reg <= 1'b0;
      table_err_seq_reg <= {`MSF_SEQ_W{1'b0}};
    end else begin
      offset_err_reg <= {
        offset_err_reg[ST_VALUE-1:ST_ROAD], issue_valid && issue_cand && issue_offset_err
      };
      table_err_valid_reg <= offset_err_reg[ST_VALUE] ||
          (valid_reg[ST_VALUE] && side_reg[ST_VALUE][SIDE_CAND] && coef_rd_err);
      table_err_seq_reg <= side_reg[ST_VALUE][SIDE_SEQ+:`MSF_SEQ_W];
    end
  end

  assign table_err_valid = table_err_valid_reg;
  assign table_err_seq = table_err_seq_reg;

  // Read the coefficients of the chosen mask
  assign coef_rd_valid = valid_reg[ST_PICK] && side_reg[ST_PICK][SIDE_CAND];
  assign coef_rd_bank = side_reg[ST_PICK][SIDE_BANK];
  assign coef_rd_mask = pick_hit;

  // Carry the hit values to the later stages
  reg [NUM_LAYERS*VAL_W-1:0] value_reg[ST_SUM:ST_PROD];
  reg [NUM_LAYERS-1:0] mask_reg[ST_SUM:ST_CHI];
  reg [NUM_W-1:0] num_reg[ST_SUM:ST_CHI];

  always @(posedge clk) begin : value_shift
    integer stage;
    value_reg[ST_SUM] <= hit_value;
    mask_reg[ST_SUM]  <= hit_mask;
    num_reg[ST_SUM]   <= hit_count;
    for (stage = ST_SUM + 1; stage <= ST_PROD; stage = stage + 1) begin
      value_reg[stage] <= value_reg[stage-1];
    end
    for (stage = ST_SUM + 1; stage <= ST_CHI; stage = stage + 1) begin
      mask_reg[stage] <= mask_reg[stage-1];
      num_reg[stage]  <= num_reg[stage-1];
    end
  end

  // Reduce three addends to a sum and a carry word
  function automatic [2*TREE_W-1:0] compress;
    input [TREE_W-1:0] first;
    input [TREE_W-1:0] second;
    input [TREE_W-1:0] third;
    begin
      compress = {
        ((first & second) | (first & third) | (second & third)) << 1, first ^ second ^ third
      };
    end
  endfunction

  // Add the per-layer terms in a carry-save tree
  // Four compressor levels and one carry propagate add replace a chain of
  // seven adds, which would not fit the clock period.
  function automatic [TREE_W-1:0] tree_sum;
    input [TREE_TERMS*TREE_W-1:0] terms;
    reg [2*TREE_W-1:0] level_a;
    reg [2*TREE_W-1:0] level_b;
    reg [2*TREE_W-1:0] level_c;
    reg [2*TREE_W-1:0] level_d;
    reg [2*TREE_W-1:0] level_e;
    reg [2*TREE_W-1:0] level_f;
    begin
      level_a = compress(terms[0+:TREE_W], terms[TREE_W+:TREE_W], terms[2*TREE_W+:TREE_W]);
      level_b = compress(terms[3*TREE_W+:TREE_W], terms[4*TREE_W+:TREE_W], terms[5*TREE_W+:TREE_W]);
      level_c = compress(level_a[TREE_W-1:0], level_a[2*TREE_W-1:TREE_W], level_b[TREE_W-1:0]);
      level_d =
          compress(level_b[2*TREE_W-1:TREE_W], terms[6*TREE_W+:TREE_W], terms[7*TREE_W+:TREE_W]);
      level_e = compress(level_c[TREE_W-1:0], level_c[2*TREE_W-1:TREE_W], level_d[TREE_W-1:0]);
      level_f =
          compress(level_e[TREE_W-1:0], level_e[2*TREE_W-1:TREE_W], level_d[2*TREE_W-1:TREE_W]);
      tree_sum = level_f[TREE_W-1:0] + level_f[2*TREE_W-1:TREE_W];
    end
  endfunction

  // Sum values and weighted values
  reg signed [VAL_W-1:0] value_item;
  reg signed [ZV_W-1:0] zv_item;
  reg [TREE_TERMS*TREE_W-1:0] value_terms;
  reg [TREE_TERMS*TREE_W-1:0] zv_terms;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tree is as wide as its widest use, and narrower sums drop the top.
  reg [TREE_W-1:0] value_total;
  reg [TREE_W-1:0] zv_total;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SUM_V_W-1:0] sum_v_next;
  reg signed [OP_W-1:0] sum_zv_next;
  reg signed [SUM_V_W-1:0] sum_v_reg;
  reg signed [OP_W-1:0] sum_zv_reg;
  reg [`MSF_COEF_SET_W-1:0] coef_reg;

  always @(*) begin : value_sums
    integer layer;
    value_terms = {TREE_TERMS * TREE_W{1'b0}};
    zv_terms = {TREE_TERMS * TREE_W{1'b0}};
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      value_item = hit_value[layer*VAL_W+:VAL_W];
      zv_item = hit_weighted[layer*ZV_W+:ZV_W];
      value_terms[layer*TREE_W+:TREE_W] = {{(TREE_W - VAL_W) {value_item[VAL_W-1]}}, value_item};
      zv_terms[layer*TREE_W+:TREE_W] = {{(TREE_W - ZV_W) {zv_item[ZV_W-1]}}, zv_item};
    end
    value_total = tree_sum(value_terms);
    zv_total = tree_sum(zv_terms);
    sum_v_next = value_total[SUM_V_W-1:0];
    sum_zv_next = zv_total[OP_W-1:0];
  end

  always @(posedge clk) begin
    sum_v_reg  <= sum_v_next;
    sum_zv_reg <= sum_zv_next;
    coef_reg   <= coef_rd_data;
  end

  // Multiply by the coefficients
  wire signed [COEF_W-1:0] coef_a = coef_reg[COEF_W-1:0];
  wire signed [COEF_W-1:0] coef_b = coef_reg[2*COEF_W-1:COEF_W];
  wire signed [COEF_W-1:0] coef_c = coef_reg[3*COEF_W-1:2*COEF_W];
  wire signed [  OP_W-1:0] sum_v_ext = {{(OP_W - SUM_V_W) {sum_v_reg[SUM_V_W-1]}}, sum_v_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the rounding point only carry into the kept bits.
  wire signed [PROD_W-1:0] prod_slope;
  wire signed [PROD_W-1:0] prod_inter;
  /* verilator lint_on UNUSEDSIGNAL */

  msf_fit_arith #(
      .COEF_W   (COEF_W),
      .OP_W     (OP_W),
      .ROUND_BIT(SLOPE_SHIFT - 1),
      .SUM_W    (PROD_W)
  ) u_arith_slope (
      .clk   (clk),
      .coef_a(coef_a),
      .coef_b(coef_b),
      .op_a  (sum_zv_reg),
      .op_b  (sum_v_ext),
      .sum   (prod_slope)
  );

  msf_fit_arith #(
      .COEF_W   (COEF_W),
      .OP_W     (OP_W),
      .ROUND_BIT(FRAC - 1),
      .SUM_W    (PROD_W)
  ) u_arith_inter (
      .clk   (clk),
      .coef_a(coef_b),
      .coef_b(coef_c),
      .op_a  (sum_zv_reg),
      .op_b  (sum_v_ext),
      .sum   (prod_inter)
  );

  // Round and saturate slope and intercept
  // The intercept is clamped to one bit more than its field. This still
  // saturates the field and forces every residual of 2^11 or more, so the
  // residual datapath stays narrow.
  wire [PROD_W-SLOPE_SHIFT-1:0] slope_raw = prod_slope[PROD_W-1:SLOPE_SHIFT];
  wire [PROD_W-FRAC-1:0] inter_raw = prod_inter[PROD_W-1:FRAC];
  wire slope_fits = &slope_raw[PROD_W-SLOPE_SHIFT-1:SLOPE_FIT_W-1]
      || ~|slope_raw[PROD_W-SLOPE_SHIFT-1:SLOPE_FIT_W-1];
  wire inter_fits = &inter_raw[PROD_W-FRAC-1:INTER_W-1] || ~|inter_raw[PROD_W-FRAC-1:INTER_W-1];
  wire signed [SLOPE_FIT_W-1:0] slope_sat = slope_fits ? slope_raw[SLOPE_FIT_W-1:0]
      : {slope_raw[PROD_W-SLOPE_SHIFT-1], {(SLOPE_FIT_W - 1) {~slope_raw[PROD_W-SLOPE_SHIFT-1]}}};
  wire signed [INTER_W-1:0] inter_sat = inter_fits ? inter_raw[INTER_W-1:0]
      : {inter_raw[PROD_W-FRAC-1], {(INTER_W - 1) {~inter_raw[PROD_W-FRAC-1]}}};

  // Add the bin centre
  wire signed [INTER_W:0] sat_base = {
    {(INTER_W + 1 - BIN_W - 5) {1'b0}}, side_reg[ST_PROD][SIDE_BIN+:BIN_W], BIN_HALF
  };
  wire signed [INTER_W:0] inter_full = inter_sat + sat_base;
  wire inter_full_fits = inter_full[INTER_W:FIT_INT_W-1] == {(INTER_W - FIT_INT_W + 2) {1'b0}}
      || inter_full[INTER_W:FIT_INT_W-1] == {(INTER_W - FIT_INT_W + 2) {1'b1}};
  wire [FIT_INT_W-1:0] intercept_next = inter_full_fits ? inter_full[FIT_INT_W-1:0]
      : {inter_full[INTER_W], {(FIT_INT_W - 1) {~inter_full[INTER_W]}}};

  reg [SLOPE_FIT_W-1:0] slope_reg[ST_SAT:ST_CHI];
  reg [FIT_INT_W-1:0] intercept_reg[ST_SAT:ST_CHI];

  always @(posedge clk) begin : fit_shift
    integer stage;
    slope_reg[ST_SAT] <= slope_sat;
    intercept_reg[ST_SAT] <= intercept_next;
    for (stage = ST_SAT + 1; stage <= ST_CHI; stage = stage + 1) begin
      slope_reg[stage] <= slope_reg[stage-1];
      intercept_reg[stage] <= intercept_reg[stage-1];
    end
  end

  // Square the residual of every layer
  wire [NUM_LAYERS*SQ_W-1:0] residual_square;
  wire residual_big;

  msf_fit_residual #(
      .NUM_LAYERS(NUM_LAYERS),
      .VAL_W     (VAL_W),
      .INTER_W   (INTER_W),
      .SLOPE_FRAC(SLOPE_FRAC),
      .ERR_ABS_W (ERR_ABS_W),
      .SQ_W      (SQ_W)
  ) u_residual (
      .clk       (clk),
      .bank      (side_reg[ST_PROD][SIDE_BANK]),
      .z_pos     (z_pos),
      .value     (value_reg[ST_PROD]),
      .mask      (mask_reg[ST_SAT]),
      .slope     (slope_sat),
      .intercept (inter_sat),
      .square    (residual_square),
      .square_big(residual_big)
  );

  // Sum squares into the chi-square
  reg [TREE_TERMS*TREE_W-1:0] square_terms;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the chi-square field and above the sum width are dropped.
  reg [TREE_W-1:0] square_total;
  reg [SQ_SUM_W-1:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CHI2_W-1:0] chi2_reg;

  always @(*) begin : square_sums
    integer layer;
    square_terms = {TREE_TERMS * TREE_W{1'b0}};
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      square_terms[layer*TREE_W+:TREE_W] = {
        {(TREE_W - SQ_W) {1'b0}}, residual_square[layer*SQ_W+:SQ_W]
      };
    end
    square_total = tree_sum(square_terms);
    square_sum   = square_total[SQ_SUM_W-1:0];
  end

  wire chi2_over = residual_big || square_sum[SQ_SUM_W-1:CHI2_SHIFT] > CHI2_MAX;

  always @(posedge clk) begin
    chi2_reg <= chi2_over ? CHI2_TOP : square_sum[CHI2_SHIFT+:CHI2_W];
  end

  // Grade and pack the segment
  wire [SIDE_W-1:0] chi_side = side_reg[ST_CHI];
  wire chi_bank = chi_side[SIDE_BANK];
  wire [NUM_W-1:0] chi_num = num_reg[ST_CHI];
  wire [`MSF_CFG4_W-1:0] chi_min_layers = chi_bank ? min_layers[`MSF_CFG4_W+:`MSF_CFG4_W]
      : min_layers[0+:`MSF_CFG4_W];
  wire [`MSF_CFG4_W-1:0] chi_qual_layers = chi_bank ? qual_layers[`MSF_CFG4_W+:`MSF_CFG4_W]
      : qual_layers[0+:`MSF_CFG4_W];
  wire [`MSF_CHI2_CUT_W-1:0] chi_qual_chi2 = chi_bank ? qual_chi2[`MSF_CHI2_CUT_W+:`MSF_CHI2_CUT_W]
      : qual_chi2[0+:`MSF_CHI2_CUT_W];
  wire [`MSF_QUAL_W-1:0] quality = {
    {{(`MSF_CFG4_W - NUM_W) {1'b0}}, chi_num} >= chi_qual_layers,
    {{(`MSF_CHI2_CUT_W - CHI2_W) {1'b0}}, chi2_reg} <= chi_qual_chi2
  };
  wire give = valid_reg[ST_CHI] && chi_side[SIDE_CAND]
      && {{(`MSF_CFG4_W - NUM_W) {1'b0}}, chi_num} >= chi_min_layers;
  wire [SEG_W-1:0] segment = {
    chi_side[SIDE_SLOPE+:SLOPE_W],
    chi_side[SIDE_BIN+:BIN_W],
    mask_reg[ST_CHI],
    quality,
    chi2_reg,
    slope_reg[ST_CHI],
    intercept_reg[ST_CHI]
  };

  // Append to the result of the crossing
  // The result leaves at a fixed phase with the crossing taken from the
  // timer, so an upset in the pipeline never moves a result to another
  // crossing or suppresses one.
  reg [`MSF_SEG_COUNT_W-1:0] acc_count_reg;
  reg [NUM_SEGMENTS*SEG_W-1:0] acc_segments_reg;
  reg [`MSF_SEG_COUNT_W-1:0] count_next;
  reg [NUM_SEGMENTS*SEG_W-1:0] segments_next;
  reg m_fit_valid_reg;
  reg [`MSF_SEQ_W-1:0] m_fit_seq_reg;
  reg [`MSF_SEG_COUNT_W-1:0] m_fit_count_reg;
  reg [NUM_SEGMENTS*SEG_W-1:0] m_fit_segments_reg;

  wire out_now = phase == OUT_PHASE;
  wire out_live = warm == WARM_DONE;

  always @(*) begin : append
    integer slot;
    count_next = acc_count_reg;
    segments_next = acc_segments_reg;
    for (slot = 0; slot < NUM_SEGMENTS; slot = slot + 1) begin
      if (give && count_next == slot[`MSF_SEG_COUNT_W-1:0]) begin
        segments_next[slot*SEG_W+:SEG_W] = segment;
      end
    end
    count_next = count_next + give;
  end

  always @(posedge clk) begin
    if (rst || resync_load_reg || out_now) begin
      acc_count_reg <= {`MSF_SEG_COUNT_W{1'b0}};
      acc_segments_reg <= {NUM_SEGMENTS * SEG_W{1'b0}};
    end else begin
      acc_count_reg <= count_next;
      acc_segments_reg <= segments_next;
    end
  end

  // Present the result in the budget phase
  always @(posedge clk) begin
    if (rst) begin
      m_fit_valid_reg <= 1'b0;
      m_fit_seq_reg <= {`MSF_SEQ_W{1'b0}};
      m_fit_count_reg <= {`MSF_SEG_COUNT_W{1'b0}};
      m_fit_segments_reg <= {NUM_SEGMENTS * SEG_W{1'b0}};
    end else begin
      m_fit_valid_reg <= out_now && out_live && rd_closed[1] && !resync_load_reg;
      if (out_now) begin
        m_fit_seq_reg <= seq - RESULT_XINGS;
        m_fit_count_reg <= count_next;
        m_fit_segments_reg <= segments_next;
      end
    end
  end

  assign m_fit_valid = m_fit_valid_reg;
  assign m_fit_seq = m_fit_seq_reg;
  assign m_fit_count = m_fit_count_reg;
  assign m_fit_segments = m_fit_segments_reg;

  // Count the corrected registers
  wire [VOTES_W-1:0] mismatch_sum;
  reg  [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits ({resync_mismatch, queue_mismatch, read_mismatch}),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
