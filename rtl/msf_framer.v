// Uplink framer

`include "msf_defs.vh"

module msf_framer #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS = 4,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter NUM_SEGMENTS = 4,
    parameter LINK_W = 32,
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter SLOPE_W = $clog2(NUM_SLOPES),
    parameter BIN_W = $clog2(NUM_BINS),
    parameter FIT_INT_W = CENT_W + 2,
    parameter CHI2_W = (LINK_W == 32) ? 8 : 7,
    parameter SEG_W = SLOPE_W + BIN_W + NUM_LAYERS + `MSF_QUAL_W + CHI2_W + `MSF_FIT_SLOPE_W + FIT_INT_W,
    parameter STATUS_W = (LINK_W == 32) ? 16 : 4
) (
    input                                   clk,
    input                                   rst,
    input                                   resync_load_early,
    input  [              `MSF_PHASE_W-1:0] phase,
    input                                   xing_start,
    input  [                `MSF_SEQ_W-1:0] seq,
    input  [               `MSF_BCID_W-1:0] bcid,
    input                                   init_busy_early,
    input  [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    input  [             `MSF_HB_BANKS-1:0] xing_epoch_first,
    input                                   s_fit_valid,
    input  [                `MSF_SEQ_W-1:0] s_fit_seq,
    input  [          `MSF_SEG_COUNT_W-1:0] s_fit_count,
    input  [        NUM_SEGMENTS*SEG_W-1:0] s_fit_segments,
    input  [                 NUM_PORTS-1:0] late_valid,
    input  [      NUM_PORTS*`MSF_SEQ_W-1:0] late_seq,
    input                                   queue_drop_valid,
    input  [                `MSF_SEQ_W-1:0] queue_drop_seq,
    input                                   hb_ovf_valid,
    input  [                `MSF_SEQ_W-1:0] hb_ovf_seq,
    input                                   cand_ovf_valid,
    input  [                `MSF_SEQ_W-1:0] cand_ovf_seq,
    input                                   clu_valid,
    input  [                `MSF_SEQ_W-1:0] clu_seq,
    input  [                 NUM_PORTS+1:0] table_err_valid,
    input  [  (NUM_PORTS+2)*`MSF_SEQ_W-1:0] table_err_seq,
    input                                   cal_valid,
    input  [                `MSF_SEQ_W-1:0] cal_seq,
    output                                  slot_missing_valid,
    output [       `MSF_VOTES_FRAMER_W-1:0] vote_mismatch_count,
    output [                    LINK_W-1:0] m_link_data
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam BCID_W = `MSF_BCID_W;
  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam NUM_VOTED = 5;
  localparam VOTES_W = `MSF_VOTES_FRAMER_W;
  localparam PHASE_W = `MSF_PHASE_W;
  localparam COUNT_W = `MSF_SEG_COUNT_W;
  localparam FLAGS_W = `MSF_FLAGS_W;
  localparam CRC_W = 16;

  // Crossing table and fit buffer sizes
  localparam XING_SLOTS = 16;
  localparam XING_INDEX_W = 4;
  localparam FIT_SLOTS = 4;
  localparam FIT_INDEX_W = 2;

  // Flags recorded from events, below the EPOCH flag
  localparam EVENT_FLAGS_W = `MSF_FLAG_EPOCH;

  // Frame geometry
  localparam LAST_WORD = `MSF_FRAME_WORDS - 1;
  localparam BLOCK_W = NUM_SEGMENTS * SEG_W;
  localparam FRAME_W = `MSF_FRAME_WORDS * LINK_W - CRC_W;
  localparam [PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [PHASE_W-1:0] BUILD_PHASE = `MSF_LAST_PHASE - 1;
  localparam [SEQ_W-1:0] BUILD_DELAY = `MSF_FRAME_DELAY - 1;
  localparam [SEQ_W-1:0] EVENT_WINDOW = `MSF_FRAME_DELAY - 1;
  localparam [XING_INDEX_W-1:0] ALIGN_XINGS = `MSF_FRAME_DELAY;

  // Field widths of the frame of each link width
  localparam FRAME_LARGE = (LINK_W == 32);
  localparam FRAME_SEGMENTS = FRAME_LARGE ? 4 : 2;
  localparam FRAME_SLOPE_BIN_W = FRAME_LARGE ? 6 : 5;
  localparam FRAME_BIN_W = FRAME_LARGE ? 7 : 6;
  localparam FRAME_MASK_W = FRAME_LARGE ? 8 : 4;
  localparam FRAME_CHI2_W = FRAME_LARGE ? 8 : 7;
  localparam FRAME_INT_W = FRAME_LARGE ? 14 : 13;
  localparam FRAME_STATUS_W = FRAME_LARGE ? 16 : 4;
  localparam FRAME_COUNT_W = FRAME_LARGE ? 3 : 2;
  localparam FRAME_SEG_W = FRAME_SLOPE_BIN_W + FRAME_BIN_W + FRAME_MASK_W + `MSF_QUAL_W +
      FRAME_CHI2_W + `MSF_FIT_SLOPE_W + FRAME_INT_W;
  localparam FRAME_BLOCK_W = FRAME_SEGMENTS * FRAME_SEG_W;

  // Stop elaboration of a parameter set whose frame cannot be laid out. Each
  // branch instantiates a module that does not exist, because Verilator only
  // warns on $fatal when warnings are not fatal.
  generate
    if (LINK_W != 16 && LINK_W != 32) begin : g_link_check
      msf_framer_link_width_unsupported u_stop ();
    end
    if (NUM_SEGMENTS < 1 || NUM_SEGMENTS > FRAME_SEGMENTS) begin : g_segment_check
      msf_framer_segment_count_unsupported u_stop ();
    end
    if (SLOPE_W > FRAME_SLOPE_BIN_W || BIN_W > FRAME_BIN_W || NUM_LAYERS > FRAME_MASK_W ||
        CHI2_W > FRAME_CHI2_W || FIT_INT_W > FRAME_INT_W) begin : g_field_check
      msf_framer_segment_field_too_wide u_stop ();
    end
    if (STATUS_W != FRAME_STATUS_W) begin : g_status_check
      msf_framer_status_width_unsupported u_stop ();
    end
  endgenerate

  // Accept an event only for a crossing whose frame is still to be built
  function automatic in_window;
    input [SEQ_W-1:0] current;
    input [SEQ_W-1:0] event_seq;
    reg [SEQ_W-1:0] age;
    begin
      age = current - event_seq;
      in_window = (age <= EVENT_WINDOW);
    end
  endfunction

  // Crossing table
  reg  [                  BCID_W-1:0] xing_bcid_mem      [0:XING_SLOTS-1];
  reg  [XING_SLOTS*EVENT_FLAGS_W-1:0] xing_flags_reg;
  reg  [XING_SLOTS*EVENT_FLAGS_W-1:0] xing_flags_next;
  reg  [     XING_SLOTS*STATUS_W-1:0] xing_status_reg;
  reg  [     XING_SLOTS*STATUS_W-1:0] xing_status_next;

  // Fit buffer
  wire [               FIT_SLOTS-1:0] fit_valid;
  reg  [               FIT_SLOTS-1:0] fit_valid_next;
  wire [         FIT_SLOTS*SEQ_W-1:0] fit_seq;
  reg  [         FIT_SLOTS*SEQ_W-1:0] fit_seq_next;
  wire                                fit_valid_mismatch;
  wire                                fit_seq_mismatch;
  reg  [                 COUNT_W-1:0] fit_count_mem      [ 0:FIT_SLOTS-1];
  reg  [                 BLOCK_W-1:0] fit_segments_mem   [ 0:FIT_SLOTS-1];

  // Frame assembly and link
  reg  [                 FRAME_W-1:0] frame_reg;
  reg  [                 FRAME_W-1:0] frame_next;
  reg  [                   CRC_W-1:0] crc_reg;
  wire [                   CRC_W-1:0] crc_value;
  wire                                slot_align;
  reg                                 slot_align_next;
  wire [            XING_INDEX_W-1:0] align_count;
  reg  [            XING_INDEX_W-1:0] align_count_next;
  wire                                align_mismatch;
  reg  [                  LINK_W-1:0] link_reg;
  reg  [                  LINK_W-1:0] link_next;
  reg                                 frame_missing_reg;
  reg                                 slot_missing_reg;

  // Copies of the initialization state and the resync
  wire                                init_busy_reg;
  wire                                resync_load_reg;
  wire                                init_busy_mismatch;
  wire                                resync_mismatch;

  // Keep copies of the initialization state and the resync
  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_init_busy (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (init_busy_early),
      .q       (init_busy_reg),
      .mismatch(init_busy_mismatch)
  );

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

  // Decode an event to its crossing slot
  function automatic [XING_SLOTS-1:0] slot_decode;
    input valid;
    input [SEQ_W-1:0] current;
    input [SEQ_W-1:0] event_seq;
    begin
      slot_decode = {XING_SLOTS{1'b0}};
      if (valid && in_window(current, event_seq)) begin
        slot_decode[event_seq[XING_INDEX_W-1:0]] = 1'b1;
      end
    end
  endfunction

  reg [XING_SLOTS-1:0] late_hit;
  reg [XING_SLOTS-1:0] table_hit;
  wire [XING_SLOTS-1:0] queue_hit = slot_decode(queue_drop_valid, seq, queue_drop_seq);
  wire [XING_SLOTS-1:0] hitbuf_hit = slot_decode(hb_ovf_valid, seq, hb_ovf_seq);
  wire [XING_SLOTS-1:0] cand_hit = slot_decode(cand_ovf_valid, seq, cand_ovf_seq);
  wire [XING_SLOTS-1:0] cal_hit = slot_decode(cal_valid, seq, cal_seq);
  wire [XING_SLOTS-1:0] cluster_hit = slot_decode(clu_valid, seq, clu_seq);
  wire [XING_SLOTS-1:0] start_hit = slot_decode(xing_start, seq, seq);
  reg [EVENT_FLAGS_W-1:0] event_set[0:XING_SLOTS-1];
  integer slot;
  integer port;
  integer source;

  always @(*) begin
    late_hit = {XING_SLOTS{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      late_hit = late_hit | slot_decode(late_valid[port], seq, late_seq[port*SEQ_W+:SEQ_W]);
    end
  end

  always @(*) begin
    table_hit = {XING_SLOTS{1'b0}};
    for (source = 0; source < NUM_PORTS + 2; source = source + 1) begin
      table_hit = table_hit |
          slot_decode(table_err_valid[source], seq, table_err_seq[source*SEQ_W+:SEQ_W]);
    end
  end

  // Gather the flags set in this cycle
  always @(*) begin
    for (slot = 0; slot < XING_SLOTS; slot = slot + 1) begin
      event_set[slot] = {EVENT_FLAGS_W{1'b0}};
      event_set[slot][`MSF_FLAG_LATE] = late_hit[slot];
      event_set[slot][`MSF_FLAG_QUEUE] = queue_hit[slot];
      event_set[slot][`MSF_FLAG_HITBUF] = hitbuf_hit[slot];
      event_set[slot][`MSF_FLAG_CANDIDATES] = cand_hit[slot];
      event_set[slot][`MSF_FLAG_TABLE] = table_hit[slot];
      event_set[slot][`MSF_FLAG_CAL] = cal_hit[slot];
    end
  end

  // Count clusters with saturation
  wire [STATUS_W-1:0] status_old = xing_status_reg[clu_seq[XING_INDEX_W-1:0]*STATUS_W+:STATUS_W];
  wire [STATUS_W-1:0] status_inc = (&status_old) ? status_old : status_old + 1'b1;
  wire [STATUS_W-1:0] status_one = {{(STATUS_W - 1) {1'b0}}, 1'b1};

  // Clear a slot when its crossing starts and merge the events
  always @(*) begin
    xing_flags_next  = xing_flags_reg;
    xing_status_next = xing_status_reg;
    for (slot = 0; slot < XING_SLOTS; slot = slot + 1) begin
      if (start_hit[slot]) begin
        xing_flags_next[slot*EVENT_FLAGS_W+:EVENT_FLAGS_W] = event_set[slot];
        xing_status_next[slot*STATUS_W+:STATUS_W] = cluster_hit[slot] ? status_one : {STATUS_W{1'b0}};
      end else begin
        xing_flags_next[slot*EVENT_FLAGS_W+:EVENT_FLAGS_W] =
            xing_flags_reg[slot*EVENT_FLAGS_W+:EVENT_FLAGS_W] | event_set[slot];
        if (cluster_hit[slot]) begin
          xing_status_next[slot*STATUS_W+:STATUS_W] = status_inc;
        end
      end
    end
  end

  always @(posedge clk) begin
    xing_flags_reg  <= xing_flags_next;
    xing_status_reg <= xing_status_next;
  end

  // Record the crossing ID
  always @(posedge clk) begin
    if (xing_start) begin
      xing_bcid_mem[seq[XING_INDEX_W-1:0]] <= bcid;
    end
  end

  // Select the crossing whose frame is built in this phase
  wire [       SEQ_W-1:0] build_seq = seq - BUILD_DELAY;
  wire [XING_INDEX_W-1:0] build_slot = build_seq[XING_INDEX_W-1:0];
  wire [ FIT_INDEX_W-1:0] build_fit = build_seq[FIT_INDEX_W-1:0];
  wire                    build_now = (phase == BUILD_PHASE);

  // Store fit results, and free an entry once its frame is built
  always @(*) begin
    fit_valid_next = fit_valid;
    fit_seq_next   = fit_seq;
    if (build_now) begin
      fit_valid_next[build_fit] = 1'b0;
    end
    if (s_fit_valid) begin
      fit_valid_next[s_fit_seq[FIT_INDEX_W-1:0]] = 1'b1;
      fit_seq_next[s_fit_seq[FIT_INDEX_W-1:0]*SEQ_W+:SEQ_W] = s_fit_seq;
    end
    if (resync_load_reg) begin
      fit_valid_next = {FIT_SLOTS{1'b0}};
    end
  end

  msf_tmr_reg #(
      .WIDTH(FIT_SLOTS)
  ) u_fit_valid (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (fit_valid_next),
      .q       (fit_valid),
      .mismatch(fit_valid_mismatch)
  );

  msf_tmr_reg #(
      .WIDTH(FIT_SLOTS * SEQ_W)
  ) u_fit_seq (
      .clk     (clk),
      .rst     (rst),
      .en      (s_fit_valid),
      .d       (fit_seq_next),
      .q       (fit_seq),
      .mismatch(fit_seq_mismatch)
  );

  // Reorder segments so that segment 0 leads the block
  reg [BLOCK_W-1:0] fit_block;
  integer segment;

  always @(*) begin
    for (segment = 0; segment < NUM_SEGMENTS; segment = segment + 1) begin
      if (segment < s_fit_count) begin
        fit_block[(NUM_SEGMENTS-1-segment)*SEG_W+:SEG_W] = s_fit_segments[segment*SEG_W+:SEG_W];
      end else begin
        fit_block[(NUM_SEGMENTS-1-segment)*SEG_W+:SEG_W] = {SEG_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (s_fit_valid) begin
      fit_count_mem[s_fit_seq[FIT_INDEX_W-1:0]] <= s_fit_count;
      fit_segments_mem[s_fit_seq[FIT_INDEX_W-1:0]] <= fit_block;
    end
  end

  // Gather the fields of the frame
  wire fit_found = fit_valid[build_fit] && (fit_seq[build_fit*SEQ_W+:SEQ_W] == build_seq);
  wire [COUNT_W-1:0] frame_count = fit_found ? fit_count_mem[build_fit] : {COUNT_W{1'b0}};
  wire [BLOCK_W-1:0] frame_block = fit_found ? fit_segments_mem[build_fit] : {BLOCK_W{1'b0}};
  wire [FLAGS_W-1:0] frame_flags = {
    1'b0, xing_epoch_first[build_slot], xing_flags_reg[build_slot*EVENT_FLAGS_W+:EVENT_FLAGS_W]
  };
  wire [EPOCH_W-1:0] frame_epoch = xing_epoch[build_slot*EPOCH_W+:EPOCH_W];
  wire [BCID_W-1:0] frame_bcid = xing_bcid_mem[build_slot];
  wire [STATUS_W-1:0] frame_status = xing_status_reg[build_slot*STATUS_W+:STATUS_W];
  wire frame_idle = (frame_count == {COUNT_W{1'b0}}) && (frame_flags == {FLAGS_W{1'b0}});

  // Widen each segment to the fields of the frame
  // Unsigned fields are zero-extended and the signed intercept is
  // sign-extended, so a receiver reads the same values at every build size.
  wire [FRAME_BLOCK_W-1:0] frame_segments;

  genvar position;
  generate
    for (position = 0; position < FRAME_SEGMENTS; position = position + 1) begin : g_frame_segment
      localparam FRAME_BASE = (FRAME_SEGMENTS - 1 - position) * FRAME_SEG_W;
      if (position < NUM_SEGMENTS) begin : g_used
        wire [SEG_W-1:0] fit_segment = frame_block[(NUM_SEGMENTS-1-position)*SEG_W+:SEG_W];
        wire [FIT_INT_W-1:0] intercept = fit_segment[0+:FIT_INT_W];
        wire [`MSF_FIT_SLOPE_W-1:0] slope = fit_segment[FIT_INT_W+:`MSF_FIT_SLOPE_W];
        wire [CHI2_W-1:0] chi2 = fit_segment[FIT_INT_W+`MSF_FIT_SLOPE_W+:CHI2_W];
        wire [`MSF_QUAL_W-1:0] quality = fit_segment[FIT_INT_W+`MSF_FIT_SLOPE_W+CHI2_W+:`MSF_QUAL_W];
        wire [NUM_LAYERS-1:0] layer_mask = fit_segment[SEG_W-SLOPE_W-BIN_W-NUM_LAYERS+:NUM_LAYERS];
        wire [BIN_W-1:0] bin = fit_segment[SEG_W-SLOPE_W-BIN_W+:BIN_W];
        wire [SLOPE_W-1:0] slope_bin = fit_segment[SEG_W-SLOPE_W+:SLOPE_W];

        assign frame_segments[FRAME_BASE+:FRAME_SEG_W] = {
          {(FRAME_SLOPE_BIN_W - SLOPE_W) {1'b0}},
          slope_bin,
          {(FRAME_BIN_W - BIN_W) {1'b0}},
          bin,
          {(FRAME_MASK_W - NUM_LAYERS) {1'b0}},
          layer_mask,
          quality,
          {(FRAME_CHI2_W - CHI2_W) {1'b0}},
          chi2,
          slope,
          {(FRAME_INT_W - FIT_INT_W) {intercept[FIT_INT_W-1]}},
          intercept
        };
      end else begin : g_unused
        assign frame_segments[FRAME_BASE+:FRAME_SEG_W] = {FRAME_SEG_W{1'b0}};
      end
    end
  endgenerate

  // Lay out the frame for the link width
  wire [FRAME_W-1:0] frame_fields;
  wire [ LINK_W-1:0] align_word;
  wire [ LINK_W-1:0] align_first;
  reg  [PHASE_W-1:0] word_index;

  generate
    if (FRAME_LARGE) begin : g_large
      assign frame_fields = {
        1'b1,
        frame_idle,
        frame_bcid,
        frame_epoch,
        frame_count,
        frame_flags,
        3'b000,
        frame_segments,
        frame_status
      };
      assign align_word = {`MSF_ALIGN_L_HI, word_index, `MSF_ALIGN_L_LO};
      assign align_first = {`MSF_ALIGN_L_HI, {PHASE_W{1'b0}}, `MSF_ALIGN_L_LO};
    end else begin : g_small
      assign frame_fields = {
        1'b1,
        frame_idle,
        frame_bcid,
        frame_count[FRAME_COUNT_W-1:0],
        frame_epoch,
        frame_flags,
        frame_status,
        frame_segments
      };
      assign align_word = {`MSF_ALIGN_S_HI, word_index, `MSF_ALIGN_S_LO};
      assign align_first = {`MSF_ALIGN_S_HI, {PHASE_W{1'b0}}, `MSF_ALIGN_S_LO};
    end
  endgenerate

  // Build the next frame in the second-last phase
  always @(*) begin
    frame_next = frame_reg;
    if (build_now) begin
      frame_next = frame_fields;
    end
  end

  always @(posedge clk) begin
    frame_reg <= frame_next;
  end

  // Report a live frame sent without its fit result
  // A resync acts in the last phase, after the next frame was built, so the
  // word leaving now is taken from the alignment pattern directly.
  wire slot_align_now = slot_align || resync_load_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_missing_reg <= 1'b0;
      slot_missing_reg  <= 1'b0;
    end else begin
      if (build_now) begin
        frame_missing_reg <= !fit_found;
      end
      slot_missing_reg <= (phase == LAST_PHASE) && !slot_align_now && frame_missing_reg;
    end
  end

  assign slot_missing_valid = slot_missing_reg;

  // Register the CRC in the last phase
  msf_crc16 #(
      .DATA_W(FRAME_W)
  ) u_crc (
      .data(frame_reg),
      .crc (crc_value)
  );

  always @(posedge clk) begin
    if (phase == LAST_PHASE) begin
      crc_reg <= crc_value;
    end
  end

  // Count the alignment frames after initialization and resync
  always @(*) begin
    slot_align_next  = slot_align;
    align_count_next = align_count;
    if (build_now) begin
      slot_align_next = init_busy_reg || (align_count != {XING_INDEX_W{1'b0}});
    end
    if (xing_start && !init_busy_reg && align_count != {XING_INDEX_W{1'b0}}) begin
      align_count_next = align_count - 1'b1;
    end
    if (resync_load_reg) begin
      slot_align_next  = 1'b1;
      align_count_next = ALIGN_XINGS;
    end
  end

  msf_tmr_reg #(
      .WIDTH(1 + XING_INDEX_W),
      .RESET_VALUE({1'b1, ALIGN_XINGS})
  ) u_align (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({slot_align_next, align_count_next}),
      .q       ({slot_align, align_count}),
      .mismatch(align_mismatch)
  );

  // Pick the word of the next cycle
  wire [`MSF_FRAME_WORDS*LINK_W-1:0] frame_words = {frame_reg, crc_reg};
  wire [`MSF_FRAME_WORDS*LINK_W-1:0] words_by_index;

  genvar word;
  generate
    for (word = 0; word <= LAST_WORD; word = word + 1) begin : g_word
      assign words_by_index[word*LINK_W+:LINK_W] = frame_words[(LAST_WORD-word)*LINK_W+:LINK_W];
    end
  endgenerate

  always @(*) begin
    if (phase == LAST_PHASE) begin
      word_index = {PHASE_W{1'b0}};
    end else begin
      word_index = phase + 1'b1;
    end
    if (slot_align_now) begin
      link_next = align_word;
    end else begin
      link_next = words_by_index[word_index*LINK_W+:LINK_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      link_reg <= align_first;
    end else begin
      link_reg <= link_next;
    end
  end

  assign m_link_data = link_reg;

  // Count the corrected registers
  wire [VOTES_W-1:0] mismatch_sum;
  reg  [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits({
        resync_mismatch, init_busy_mismatch, align_mismatch, fit_seq_mismatch, fit_valid_mismatch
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

  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
