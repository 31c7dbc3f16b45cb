// Fitter unit testbench

`include "msf_defs.vh"

module tb_fitter;

  import msf_ecc_pkg::*;

  parameter NUM_LAYERS = 8;
  parameter NUM_STRIPS = 512;
  parameter NUM_SLOPES = 64;
  parameter NUM_BINS = 128;
  parameter NUM_SEGMENTS = 4;
  parameter LINK_W = 32;
  parameter HB_SLOTS = 8;

  localparam int LAYER_W = $clog2(NUM_LAYERS);
  localparam int STRIP_W = $clog2(NUM_STRIPS);
  localparam int CENT_W = STRIP_W + 3;
  localparam int SLOPE_W = $clog2(NUM_SLOPES);
  localparam int BIN_W = $clog2(NUM_BINS);
  localparam int OFFSET_W = CENT_W + 1;
  localparam int OFFSET_CODE_W = OFFSET_W + OffsetCheckW;
  localparam int FIT_INT_W = CENT_W + 2;
  localparam int CHI2_W = (LINK_W == 32) ? 8 : 7;
  localparam int SEG_W = SLOPE_W + BIN_W + NUM_LAYERS + 2 + CHI2_W + 11 + FIT_INT_W;
  localparam int FILL_W = $clog2(HB_SLOTS + 1);

  localparam int MAX_XINGS = 4096;
  localparam int MAX_HITS = 64;
  localparam int MAX_CYCLES = MAX_XINGS * `MSF_XING_CYCLES + 256;
  localparam int SLOT_BITS = NUM_LAYERS * HB_SLOTS;
  localparam int CENT_BITS = SLOT_BITS * CENT_W;
  localparam int COEF_ROWS = 2 << NUM_LAYERS;
  localparam int MAX_ERRORS = 20;
  localparam int WRITE_DONE = `MSF_CYC_DEADLINE + 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_prev = 1'b0;

  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    rst_prev <= rst;
  end

  // Crossing timer
  logic [`MSF_PHASE_W-1:0] phase;
  logic [`MSF_SEQ_W-1:0] seq;
  logic xing_start;
  int cycle;
  int xing;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= '0;
      seq   <= '0;
      cycle <= 0;
      xing  <= 0;
    end else begin
      cycle <= cycle + 1;
      if (phase == `MSF_LAST_PHASE) begin
        phase <= '0;
        seq   <= seq + 1'b1;
        xing  <= xing + 1;
      end else begin
        phase <= phase + 1'b1;
      end
    end
  end

  assign xing_start = phase == '0;

  // Vectors
  int num_xings;
  int bank_of[MAX_XINGS];
  int num_cands[MAX_XINGS];
  int cand_s[MAX_XINGS][NUM_SEGMENTS];
  int cand_b[MAX_XINGS][NUM_SEGMENTS];
  int num_hits[MAX_XINGS];
  int num_ovf[MAX_XINGS];
  int hit_layer[MAX_XINGS][MAX_HITS];
  int hit_cent[MAX_XINGS][MAX_HITS];
  int exp_count[MAX_XINGS];
  logic [63:0] exp_seg[MAX_XINGS][NUM_SEGMENTS];
  int write_at[MAX_CYCLES];
  logic [SLOT_BITS-1:0] mdl_valid[MAX_XINGS];
  logic [CENT_BITS-1:0] mdl_cent[MAX_XINGS];

  // Configuration
  logic [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets;
  logic [2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos;
  logic [2*`MSF_ROAD_W-1:0] road_width;
  logic [2*`MSF_CFG4_W-1:0] min_layers;
  logic [2*`MSF_CFG4_W-1:0] qual_layers;
  logic [2*`MSF_CHI2_CUT_W-1:0] qual_chi2;
  logic [`MSF_COEF_SET_W-1:0] coef_mem[COEF_ROWS];

  // Results
  int errors;
  int results;
  int segments_checked;
  int hb_compares;
  int ovf_reports;
  bit seen[MAX_XINGS];
  int ovf_seen[MAX_XINGS];

  task automatic error(input string text);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("tb_fitter: error at cycle %0d: %s", cycle, text);
    end
  endtask

  task automatic fail_now(input string text);
    $display("FAIL %s", text);
    $fatal(1, "tb_fitter failed");
  endtask

  function automatic int bank_at(input int n);
    return (n >= 0 && n < num_xings) ? bank_of[n] : 0;
  endfunction

  function automatic int xing_of(input logic [`MSF_SEQ_W-1:0] crossing_seq);
    return xing - int'(`MSF_SEQ_W'(seq - crossing_seq));
  endfunction

  // Read the vector file
  task automatic load(input string path);
    int fd;
    int count;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int cur;
    int cand_index;
    int hit_index;
    logic [63:0] word_c;
    logic [63:0] word_b;
    logic [63:0] word_a;
    string tag;

    fd = $fopen(path, "r");
    if (fd == 0) fail_now({"cannot open ", path});
    for (int i = 0; i < MAX_CYCLES; i++) write_at[i] = -1;
    for (int i = 0; i < COEF_ROWS; i++) coef_mem[i] = '0;
    for (int i = 0; i < 2 * NUM_LAYERS * NUM_SLOPES; i++) offsets[i*OFFSET_CODE_W+:OFFSET_CODE_W] = '0;
    z_pos = '0;
    cur = -1;
    num_xings = 0;
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1) break;
      if (tag == "B") begin
        count = $fscanf(fd, "%d %d %d %d %d %d", a, b, c, d, e, f);
        if (count != 6 || a != NUM_LAYERS || b != NUM_SLOPES || c != NUM_BINS
            || d != HB_SLOTS || e != NUM_SEGMENTS || f != SEG_W) begin
          fail_now("vector file is for another build");
        end
      end else if (tag == "N") begin
        count = $fscanf(fd, "%d", num_xings);
        if (count != 1 || num_xings < 1 || num_xings > MAX_XINGS) fail_now("bad crossing count");
      end else if (tag == "R") begin
        count = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
        if (count != 5) fail_now("bad R record");
        road_width[a*`MSF_ROAD_W+:`MSF_ROAD_W] = `MSF_ROAD_W'(b);
        min_layers[a*`MSF_CFG4_W+:`MSF_CFG4_W] = `MSF_CFG4_W'(c);
        qual_layers[a*`MSF_CFG4_W+:`MSF_CFG4_W] = `MSF_CFG4_W'(d);
        qual_chi2[a*`MSF_CHI2_CUT_W+:`MSF_CHI2_CUT_W] = `MSF_CHI2_CUT_W'(e);
      end else if (tag == "Z") begin
        count = $fscanf(fd, "%d %d %d", a, b, c);
        if (count != 3) fail_now("bad Z record");
        z_pos[(a*NUM_LAYERS+b)*`MSF_Z_W+:`MSF_Z_W] = `MSF_Z_W'(c);
      end else if (tag == "O") begin
        count = $fscanf(fd, "%d %d %d %d", a, b, c, d);
        if (count != 4) fail_now("bad O record");
        offsets[((a*NUM_LAYERS+b)*NUM_SLOPES+c)*OFFSET_CODE_W+:OFFSET_CODE_W] = OFFSET_CODE_W'(
            encode(MaxDataW'(OFFSET_W'(d)), OFFSET_W, OffsetCheckW));
      end else if (tag == "F") begin
        count = $fscanf(fd, "%d %d %h %h %h", a, b, word_c, word_b, word_a);
        if (count != 5) fail_now("bad F record");
        coef_mem[(a<<NUM_LAYERS)+b] = {
          word_c[`MSF_COEF_W-1:0], word_b[`MSF_COEF_W-1:0], word_a[`MSF_COEF_W-1:0]
        };
      end else if (tag == "X") begin
        count = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
        if (count != 5 || a != cur + 1 || a >= num_xings || c > NUM_SEGMENTS || d > MAX_HITS) begin
          fail_now("bad X record");
        end
        cur = a;
        bank_of[cur] = b;
        num_cands[cur] = c;
        num_hits[cur] = d;
        num_ovf[cur] = e;
        cand_index = 0;
        hit_index = 0;
      end else if (tag == "C") begin
        count = $fscanf(fd, "%d %d", a, b);
        if (count != 2 || cur < 0 || cand_index >= num_cands[cur]) fail_now("bad C record");
        cand_s[cur][cand_index] = a;
        cand_b[cur][cand_index] = b;
        cand_index++;
      end else if (tag == "H") begin
        count = $fscanf(fd, "%d %d %d", a, b, c);
        if (count != 3 || cur < 0 || hit_index >= num_hits[cur] || c < 0 || c >= MAX_CYCLES
            || write_at[c] != -1) begin
          fail_now("bad H record");
        end
        hit_layer[cur][hit_index] = a;
        hit_cent[cur][hit_index] = b;
        write_at[c] = cur * MAX_HITS + hit_index;
        hit_index++;
      end else if (tag == "E") begin
        count = $fscanf(fd, "%d", a);
        if (count != 1 || cur < 0 || cand_index != num_cands[cur] || hit_index != num_hits[cur]) begin
          fail_now("bad E record");
        end
        exp_count[cur] = a;
        for (int k = 0; k < NUM_SEGMENTS; k++) begin
          count = $fscanf(fd, "%h", word_a);
          if (count != 1) fail_now("bad E record");
          exp_seg[cur][k] = word_a;
        end
      end else begin
        fail_now({"unknown record ", tag});
      end
    end
    $fclose(fd);
    if (num_xings == 0 || cur != num_xings - 1) fail_now("vector file incomplete");

    // Model the hit-buffer contents of every crossing
    for (int n = 0; n < num_xings; n++) begin
      int fill[NUM_LAYERS];
      for (int l = 0; l < NUM_LAYERS; l++) fill[l] = 0;
      mdl_valid[n] = '0;
      for (int i = 0; i < CENT_BITS; i += 16) begin
        mdl_cent[n][i+:16] = 16'($urandom);
      end
      for (int j = 0; j < num_hits[n]; j++) begin
        int l = hit_layer[n][j];
        if (fill[l] < HB_SLOTS) begin
          mdl_valid[n][l*HB_SLOTS+fill[l]] = 1'b1;
          mdl_cent[n][(l*HB_SLOTS+fill[l])*CENT_W+:CENT_W] = CENT_W'(hit_cent[n][j]);
          fill[l]++;
        end
      end
    end
    $display("tb_fitter: loaded %0d crossings from %s", num_xings, path);
  endtask

  // Per-crossing bank table
  logic [`MSF_HB_BANKS-1:0] xing_bank;

  always_ff @(posedge clk) begin
    if (rst) begin
      xing_bank <= '0;
      xing_bank[0] <= bank_at(0) != 0;
    end else if (phase == `MSF_LAST_PHASE) begin
      xing_bank[4'(seq+1'b1)] <= bank_at(xing + 1) != 0;
    end
  end

  // Device under test
  logic [`MSF_SEQ_W-1:0] closed_through;
  logic [`MSF_SEQ_W-1:0] cand_rd_seq;
  logic [NUM_SEGMENTS-1:0] cand_valid;
  logic [NUM_SEGMENTS*SLOPE_W-1:0] cand_slope;
  logic [NUM_SEGMENTS*BIN_W-1:0] cand_bin;
  logic [`MSF_SEQ_W-1:0] hb_rd_seq;
  logic [SLOT_BITS-1:0] hb_rd_valid;
  logic [CENT_BITS-1:0] hb_rd_centroid;
  logic coef_rd_valid;
  logic coef_rd_bank;
  logic [NUM_LAYERS-1:0] coef_rd_mask;
  logic [`MSF_COEF_SET_W-1:0] coef_rd_data;
  logic coef_rd_err = 1'b0;
  logic table_err_valid;
  logic [`MSF_SEQ_W-1:0] table_err_seq;
  logic resync_load_early;
  logic [`MSF_VOTES_FITTER_W-1:0] vote_mismatch_count;
  logic m_fit_valid;
  logic [`MSF_SEQ_W-1:0] m_fit_seq;
  logic [`MSF_SEG_COUNT_W-1:0] m_fit_count;
  logic [NUM_SEGMENTS*SEG_W-1:0] m_fit_segments;

  msf_fitter #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_STRIPS  (NUM_STRIPS),
      .NUM_SLOPES  (NUM_SLOPES),
      .NUM_BINS    (NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W      (LINK_W),
      .HB_SLOTS    (HB_SLOTS)
  ) u_fitter (
      .clk                (clk),
      .rst                (rst),
      .resync_load_early  (resync_load_early),
      .phase              (phase),
      .seq                (seq),
      .xing_bank          (xing_bank),
      .closed_through     (closed_through),
      .cand_rd_seq        (cand_rd_seq),
      .cand_valid         (cand_valid),
      .cand_slope         (cand_slope),
      .cand_bin           (cand_bin),
      .hb_rd_seq          (hb_rd_seq),
      .hb_rd_valid        (hb_rd_valid),
      .hb_rd_centroid     (hb_rd_centroid),
      .coef_rd_valid      (coef_rd_valid),
      .coef_rd_bank       (coef_rd_bank),
      .coef_rd_mask       (coef_rd_mask),
      .coef_rd_data       (coef_rd_data),
      .coef_rd_err        (coef_rd_err),
      .offsets            (offsets),
      .z_pos              (z_pos),
      .road_width         (road_width),
      .min_layers         (min_layers),
      .qual_layers        (qual_layers),
      .qual_chi2          (qual_chi2),
      .m_fit_valid        (m_fit_valid),
      .m_fit_seq          (m_fit_seq),
      .m_fit_count        (m_fit_count),
      .m_fit_segments     (m_fit_segments),
      .table_err_valid    (table_err_valid),
      .table_err_seq      (table_err_seq),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Resync acting at the start of crossing resync_xing, announced to the
  // units one cycle before its phase 8
  int resync_xing = -1;
  int resync_results = 0;

  assign resync_load_early = !rst && resync_xing > 0 && xing == resync_xing - 1
      && phase == `MSF_LAST_PHASE - 1;

  function automatic bit discarded(input int n);
    return resync_xing > 0 && n >= resync_xing - `MSF_CYC_FIT / `MSF_XING_CYCLES && n < resync_xing;
  endfunction

  // Merge close model
  // Crossing n closes at cycle 72, in phase 0 of n + 8. From held_xing on the
  // closes stop until the resync, as a merge that misses its forced close
  // would leave them, so the crossings from held_xing whose results are due
  // before the resync must get none.
  localparam int CloseXings = 8;
  int held_xing = -1;

  always_ff @(posedge clk) begin
    if (rst) begin
      closed_through <= `MSF_SEQ_W'(-CloseXings);
    end else if (phase == `MSF_LAST_PHASE) begin
      if (held_xing < 0 || xing + 1 - CloseXings < held_xing || xing + 1 >= resync_xing) begin
        closed_through <= seq + 1'b1 - `MSF_SEQ_W'(CloseXings);
      end
    end
  end

  function automatic bit held(input int n);
    return held_xing >= 0 && n >= held_xing && !discarded(n) && n < resync_xing;
  endfunction

  // Count corrected upsets
  int flips = 0;
  int mismatches = 0;

  // Add the hit buffer's corrections, which stay zero because no copy of its
  // voted registers is flipped
  logic [`MSF_VOTES_HITBUF_W-1:0] hitbuf_vote_mismatch_count;

  always @(posedge clk) begin
    if (!rst) mismatches += int'(vote_mismatch_count) + int'(hitbuf_vote_mismatch_count);
  end

  // Flip one bit of one copy of a voted register
  task automatic flip_copy(input int choice);
    int bit_index;
    @(negedge clk);
    case (choice % 6)
      0: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_read.u_copy_a.value_reg) - 1);
        u_fitter.u_read.u_copy_a.value_reg[bit_index] = ~u_fitter.u_read.u_copy_a.value_reg[bit_index];
      end
      1: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_read.u_copy_b.value_reg) - 1);
        u_fitter.u_read.u_copy_b.value_reg[bit_index] = ~u_fitter.u_read.u_copy_b.value_reg[bit_index];
      end
      2: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_read.u_copy_c.value_reg) - 1);
        u_fitter.u_read.u_copy_c.value_reg[bit_index] = ~u_fitter.u_read.u_copy_c.value_reg[bit_index];
      end
      3: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_queue_left.u_copy_a.value_reg) - 1);
        u_fitter.u_queue_left.u_copy_a.value_reg[bit_index] =
            ~u_fitter.u_queue_left.u_copy_a.value_reg[bit_index];
      end
      4: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_queue_left.u_copy_b.value_reg) - 1);
        u_fitter.u_queue_left.u_copy_b.value_reg[bit_index] =
            ~u_fitter.u_queue_left.u_copy_b.value_reg[bit_index];
      end
      default: begin
        bit_index = $urandom_range(0, $bits(u_fitter.u_queue_left.u_copy_c.value_reg) - 1);
        u_fitter.u_queue_left.u_copy_c.value_reg[bit_index] =
            ~u_fitter.u_queue_left.u_copy_c.value_reg[bit_index];
      end
    endcase
    flips++;
  endtask

  // Collector result model, with noise in the unused slots
  always_ff @(posedge clk) begin
    int n;
    n = xing_of(cand_rd_seq);
    for (int k = 0; k < NUM_SEGMENTS; k++) begin
      if (n >= 0 && n < num_xings && k < num_cands[n]) begin
        cand_valid[k] <= 1'b1;
        cand_slope[k*SLOPE_W+:SLOPE_W] <= SLOPE_W'(cand_s[n][k]);
        cand_bin[k*BIN_W+:BIN_W] <= BIN_W'(cand_b[n][k]);
      end else begin
        cand_valid[k] <= 1'b0;
        cand_slope[k*SLOPE_W+:SLOPE_W] <= SLOPE_W'($urandom);
        cand_bin[k*BIN_W+:BIN_W] <= BIN_W'($urandom);
      end
    end
  end

  // Hit-buffer read model
  int hb_mdl_xing;

  always_ff @(posedge clk) begin
    int n;
    n = xing_of(hb_rd_seq);
    hb_mdl_xing <= n;
    if (n >= 0 && n < num_xings) begin
      hb_rd_valid <= mdl_valid[n];
      hb_rd_centroid <= mdl_cent[n];
    end else begin
      hb_rd_valid <= '0;
      for (int i = 0; i < CENT_BITS; i += 16) begin
        hb_rd_centroid[i+:16] <= 16'($urandom);
      end
    end
  end

  // Coefficient read model, noise when not read
  always_ff @(posedge clk) begin
    if (coef_rd_valid) begin
      coef_rd_data <= coef_mem[{coef_rd_bank, coef_rd_mask}];
    end else begin
      coef_rd_data <= `MSF_COEF_SET_W'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  // Hit buffer under test, written with the clusters of the vectors
  logic clu_valid;
  logic [`MSF_SEQ_W-1:0] clu_seq;
  logic [LAYER_W-1:0] clu_layer;
  logic [CENT_W-1:0] clu_centroid;
  logic [SLOT_BITS-1:0] buf_rd_valid;
  logic [CENT_BITS-1:0] buf_rd_centroid;
  logic buf_ovf_valid;
  logic [`MSF_SEQ_W-1:0] buf_ovf_seq;

  always_comb begin
    int index;
    clu_valid = 1'b0;
    clu_seq = '0;
    clu_layer = '0;
    clu_centroid = '0;
    index = (cycle >= 0 && cycle < MAX_CYCLES) ? write_at[cycle] : -1;
    if (!rst && index >= 0) begin
      clu_valid = 1'b1;
      clu_seq = `MSF_SEQ_W'(index / MAX_HITS);
      clu_layer = LAYER_W'(hit_layer[index/MAX_HITS][index%MAX_HITS]);
      clu_centroid = CENT_W'(hit_cent[index/MAX_HITS][index%MAX_HITS]);
    end
  end

  msf_hitbuf #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .HB_SLOTS  (HB_SLOTS)
  ) u_hitbuf (
      .clk           (clk),
      .rst           (rst),
      .resync_load_early(resync_load_early),
      .xing_start    (xing_start),
      .seq           (seq),
      .s_clu_valid   (clu_valid),
      .s_clu_seq     (clu_seq),
      .s_clu_layer   (clu_layer),
      .s_clu_centroid(clu_centroid),
      .rd_seq        (hb_rd_seq),
      .rd_valid      (buf_rd_valid),
      .rd_centroid   (buf_rd_centroid),
      .ovf_valid     (buf_ovf_valid),
      .ovf_seq       (buf_ovf_seq),
      .vote_mismatch_count(hitbuf_vote_mismatch_count)
  );

  // Compare the hit buffer with its model once a crossing is complete. A
  // crossing discarded by the resync may have lost its last cluster there.
  always @(posedge clk) begin
    logic [CENT_BITS-1:0] used;
    if (!rst && !rst_prev && hb_mdl_xing >= 0 && hb_mdl_xing < num_xings
        && !discarded(hb_mdl_xing) && cycle >= `MSF_XING_CYCLES * hb_mdl_xing + WRITE_DONE) begin
      for (int i = 0; i < SLOT_BITS; i++) used[i*CENT_W+:CENT_W] = {CENT_W{hb_rd_valid[i]}};
      hb_compares++;
      if (buf_rd_valid != hb_rd_valid || (buf_rd_centroid & used) != (hb_rd_centroid & used)) begin
        error($sformatf("hit buffer read of crossing %0d differs from the model", hb_mdl_xing));
      end
    end
    if (rst) begin
      for (int n = 0; n < MAX_XINGS; n++) ovf_seen[n] = 0;
    end else if (buf_ovf_valid) begin
      int n;
      n = xing_of(buf_ovf_seq);
      ovf_reports++;
      if (n < 0 || n >= num_xings) error("hit-buffer overflow outside the vectors");
      else ovf_seen[n]++;
    end
  end

  // Check every fit result
  always @(posedge clk) begin
    if (rst) begin
      for (int n = 0; n < MAX_XINGS; n++) seen[n] = 1'b0;
      if (rst_prev && m_fit_valid) error("result during reset");
    end else if (m_fit_valid) begin
      int n;
      n = xing_of(m_fit_seq);
      results++;
      if (n < 0) begin
        error($sformatf("result for crossing %0d before reset", n));
      end else if (n >= num_xings) begin
        if (m_fit_count != '0 || m_fit_segments != '0) error("segments after the last crossing");
      end else if (discarded(n) && xing >= resync_xing) begin
        resync_results++;
        error($sformatf("result for crossing %0d discarded by the resync", n));
      end else if (held(n)) begin
        error($sformatf("result for crossing %0d, which never closed", n));
      end else begin
        if (seen[n]) error($sformatf("second result for crossing %0d", n));
        seen[n] = 1'b1;
        if (cycle - `MSF_XING_CYCLES * n > `MSF_CYC_FIT) begin
          error($sformatf("result of crossing %0d at cycle %0d", n, cycle - `MSF_XING_CYCLES * n));
        end
        if (int'(m_fit_count) != exp_count[n]) begin
          error($sformatf("crossing %0d: %0d segments, expected %0d", n, m_fit_count, exp_count[n]
                ));
        end
        for (int k = 0; k < NUM_SEGMENTS; k++) begin
          segments_checked += int'(k < exp_count[n]);
          if (m_fit_segments[k*SEG_W+:SEG_W] != exp_seg[n][k][SEG_W-1:0]) begin
            error($sformatf(
                  "crossing %0d segment %0d: %h, expected %h",
                  n,
                  k,
                  m_fit_segments[k*SEG_W+:SEG_W],
                  exp_seg[n][k][SEG_W-1:0]
                  ));
          end
        end
      end
    end
  end

  // Report progress
  always @(posedge clk) begin
    if (!rst && phase == '0 && xing % 250 == 0 && xing > 0) begin
      $display("tb_fitter: crossing %0d, %0d results, %0d errors", xing, results, errors);
    end
  end

  // Run a pass cut by a reset in mid-traffic, then a full pass
  initial begin
    string path;
    int seed;
    int cut;
    int first_results;

    errors = 0;
    results = 0;
    segments_checked = 0;
    hb_compares = 0;
    ovf_reports = 0;
    if (!$value$plusargs("vectors=%s", path)) fail_now("no +vectors=FILE given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load(path);

    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    cut = (num_xings / 3) * `MSF_XING_CYCLES + int'($urandom % `MSF_XING_CYCLES);
    $display("tb_fitter: first pass, reset at cycle %0d", cut);
    repeat (cut) @(posedge clk);
    rst <= 1'b1;
    first_results = results;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    if (first_results == 0) error("no result before the reset");

    // Resync in mid-traffic and flip voted bits throughout
    resync_xing = (2 * num_xings) / 3 + 1;
    held_xing = resync_xing - `MSF_CYC_FIT / `MSF_XING_CYCLES - 3;
    $display("tb_fitter: second pass, %0d crossings, closes held from %0d, resync at crossing %0d",
             num_xings, held_xing, resync_xing);
    for (int cycle_left = (num_xings + `MSF_FRAME_DELAY) * `MSF_XING_CYCLES; cycle_left > 0;) begin
      int gap = $urandom_range(3, 40);
      if (gap > cycle_left) gap = cycle_left;
      repeat (gap) @(posedge clk);
      cycle_left -= gap;
      if (cycle_left > 0) flip_copy($urandom);
    end
    repeat (2) @(posedge clk);
    $display("tb_fitter: %0d voted bits flipped, %0d corrections reported", flips, mismatches);
    if (mismatches != flips) error("corrections do not match the flipped bits");

    // Check completeness
    for (int n = 0; n < num_xings; n++) begin
      if (discarded(n)) begin
        if (seen[n]) error($sformatf("crossing %0d was fitted across the resync", n));
      end else if (held(n)) begin
        if (seen[n]) error($sformatf("crossing %0d was fitted without a close", n));
      end else if (!seen[n]) error($sformatf("no result for crossing %0d", n));
      // The cluster presented with the resync is removed uncounted, so a
      // discarded crossing may count one overflow fewer.
      if (ovf_seen[n] > num_ovf[n] || ovf_seen[n] + (discarded(n) ? 1 : 0) < num_ovf[n]) begin
        error($sformatf(
              "crossing %0d: %0d hit-buffer overflows, expected %0d", n, ovf_seen[n], num_ovf[n]));
      end
    end
    if (hb_compares == 0) error("hit buffer never compared");
    $display("tb_fitter: %0d results, %0d segments, %0d hit-buffer reads compared, %0d overflows",
             results, segments_checked, hb_compares, ovf_reports);
    if (errors != 0) fail_now($sformatf("%0d errors", errors));
    $display("PASS");
    $finish;
  end

endmodule
