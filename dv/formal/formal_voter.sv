// Hough cell proof

module formal_voter #(
    parameter NUM_LAYERS = 2,
    parameter NUM_STRIPS = 32,
    parameter NUM_SLOPES = 4,
    parameter NUM_BINS   = 8,
    parameter CHECK_LANE = 0
) (
    input                          clk,
    input                          s_clu_valid,
    input [                   7:0] s_clu_seq,
    input                          s_clu_bank,
    input [$clog2(NUM_LAYERS)-1:0] s_clu_layer,
    input [$clog2(NUM_STRIPS)+2:0] s_clu_centroid,
    input                          s_close_valid,
    input                          resync_early,
    input [                   7:0] threshold,
    input [                   6:0] watch_seq,
    input [  $clog2(NUM_BINS)-1:0] watch_bin
);

  localparam LAYER_W = $clog2(NUM_LAYERS);
  localparam CENT_W = $clog2(NUM_STRIPS) + 3;
  localparam BIN_W = $clog2(NUM_BINS);
  localparam OFFSET_W = CENT_W + 1;
  localparam CHECK_W = 6;
  localparam CODE_W = OFFSET_W + CHECK_W;
  localparam ITEMS = 2 * NUM_LAYERS * NUM_SLOPES;
  localparam COUNT_W = 3;
  localparam TAG_W = 4;
  localparam CELL_W = 1 + TAG_W + COUNT_W + NUM_LAYERS;
  localparam TAG_LSB = NUM_LAYERS + COUNT_W;
  localparam WORD_W = 8 * CELL_W;
  localparam [1:0] KIND_VOTE = 2'd0;
  localparam [1:0] KIND_SWEEP = 2'd1;
  localparam [1:0] KIND_INIT = 2'd2;

  // Initialization visits every word once, in the first NUM_BINS cycles after reset
  localparam [3:0] INIT_CYCLES = NUM_BINS;
  localparam [7:0] FIRST_LIVE = 8'd64;

  // Last phase of a crossing
  localparam [3:0] LAST_PHASE = 4'd8;

  // Reset in the first cycle, then initialize
  reg started = 1'b0;
  reg [3:0] init_left;
  wire rst = !started;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      init_left <= INIT_CYCLES;
    end else if (init_left != 4'd0) begin
      init_left <= init_left - 4'd1;
    end
  end

  wire init_busy = started && init_left != 4'd0;

  // Announce the initialization state one cycle ahead, as the timer does
  wire init_busy_early = init_left > 4'd1;

  // Count crossings and phases, crossing 63 starting in the cycle after reset
  // so that crossing 64 is the first live one, as after a real reset
  reg [3:0] phase;
  reg [7:0] xing;

  always @(posedge clk) begin
    if (rst) begin
      phase <= 4'd0;
      xing  <= FIRST_LIVE - 8'd1;
    end else if (phase == LAST_PHASE) begin
      phase <= 4'd0;
      xing  <= xing + 8'd1;
    end else begin
      phase <= phase + 4'd1;
    end
  end

  // Register the resync and follow the close stream as the voter does
  reg resync_load;
  reg stall_seen;
  reg [7:0] closed;
  wire [7:0] close_seq = closed + 8'd1;
  wire [7:0] closed_next = init_busy ? FIRST_LIVE - 8'd1 :
      (resync_load ? xing : (s_close_valid ? close_seq : closed));

  always @(posedge clk) begin
    if (rst) begin
      resync_load <= 1'b0;
      closed <= FIRST_LIVE - 8'd1;
    end else begin
      resync_load <= resync_early;
      closed <= closed_next;
    end
  end

  wire vote_stall;

  always @(posedge clk) begin
    stall_seen <= vote_stall;
  end

  // Give every bank, layer and slope its own fixed offset
  // Offsets from -48 to 80 eighth-strips leave some centroids outside the
  // bins of each lane. Fixed offsets fold away the decoders, which keeps the
  // proof small, and the bin arithmetic is checked in simulation.
  wire [ITEMS*CODE_W-1:0] offsets;

  genvar item;
  generate
    for (item = 0; item < ITEMS; item = item + 1) begin : g_offset
      localparam integer OFFSET_VALUE = 16 * (item % 9) - 48;
      localparam [OFFSET_W-1:0] OFFSET_BITS = OFFSET_VALUE[OFFSET_W-1:0];

      msf_secded_enc #(
          .DATA_W (OFFSET_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data(OFFSET_BITS),
          .code(offsets[item*CODE_W+:CODE_W])
      );
    end
  endgenerate

  wire [           NUM_SLOPES-1:0] m_offer_valid;
  wire [                      7:0] m_offer_seq;
  wire [     NUM_SLOPES*BIN_W-1:0] m_offer_bin;
  wire [NUM_SLOPES*NUM_LAYERS-1:0] m_offer_mask;
  wire [   NUM_SLOPES*COUNT_W-1:0] m_offer_count;
  wire                             m_close_valid;
  wire [                      7:0] m_close_seq;
  wire [                      9:0] pipe_parity_count;
  wire [                      9:0] cell_parity_count;
  wire                             table_err_valid;
  wire [                      7:0] table_err_seq;
  wire [                      9:0] table_err_count;
  wire [                      9:0] vote_mismatch_count;

  msf_voter #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS  (NUM_BINS)
  ) u_voter (
      .clk                (clk),
      .rst                (rst),
      .init_busy_early    (init_busy_early),
      .resync_load_early  (resync_early),
      .seq                (xing),
      .first_live         (FIRST_LIVE),
      .s_clu_valid        (s_clu_valid),
      .s_clu_seq          (s_clu_seq),
      .s_clu_bank         (s_clu_bank),
      .s_clu_layer        (s_clu_layer),
      .s_clu_centroid     (s_clu_centroid),
      .s_close_valid      (s_close_valid),
      .s_close_seq        (close_seq),
      .vote_stall         (vote_stall),
      .offsets            (offsets),
      .threshold          (threshold),
      .m_offer_valid      (m_offer_valid),
      .m_offer_seq        (m_offer_seq),
      .m_offer_bin        (m_offer_bin),
      .m_offer_mask       (m_offer_mask),
      .m_offer_count      (m_offer_count),
      .m_close_valid      (m_close_valid),
      .m_close_seq        (m_close_seq),
      .pipe_parity_count  (pipe_parity_count),
      .cell_parity_count  (cell_parity_count),
      .table_err_valid    (table_err_valid),
      .table_err_seq      (table_err_seq),
      .table_err_count    (table_err_count),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Keep the merge contract and the crossing schedule
  // A crossing closes in order, no earlier than the end of its window (phase 0
  // of n + 7) and no later than its vote deadline (phase 0 of n + 10). A
  // cluster belongs to a crossing that has started and is at most eight past
  // the last close. A resync is decided in phase 7 and acts in phase 8.
  wire [7:0] closed_lag = xing - closed;
  wire [7:0] cluster_step = s_clu_seq - closed;
  wire [7:0] cluster_age = xing - s_clu_seq;

  always @(*) begin
    if (started) begin
      assume (closed_lag <= 8'd11);
    end
    if (rst || init_busy) begin
      assume (!s_clu_valid);
      assume (!s_close_valid);
    end
    if (resync_early) begin
      assume (phase == LAST_PHASE - 4'd1);
    end
    if (s_close_valid) begin
      assume (closed_lag >= 8'd8);
    end
    if (s_clu_valid) begin
      assume (cluster_step >= 8'd1 && cluster_step <= 8'd8);
      assume (cluster_age <= 8'd11);
      assume (!s_close_valid || close_seq != s_clu_seq);
      assume (!stall_seen);
    end
  end

  // Follow one cell of the checked lane, chosen by the solver
  // A cell tags its crossing with seven bits, so crossings 128 apart share
  // cells. The reference holds the votes of the latest crossing with the
  // watched number. It empties whenever that crossing is more than eight past
  // the last close, which happens before it can vote, and at a resync, which
  // discards every crossing that has started.
  wire [6:0] watch_ahead = watch_seq - closed[6:0];
  wire [6:0] watch_ahead_next = watch_seq - closed_next[6:0];
  wire watch_votable = watch_ahead >= 7'd1 && watch_ahead <= 7'd8;
  wire watch_waiting = watch_ahead >= 7'd9 && watch_ahead <= 7'd16;
  wire watch_stale = !watch_votable && !watch_waiting;
  wire [6:0] watch_start_gap = watch_seq - xing[6:0];
  wire ref_clear = rst || resync_load || watch_ahead_next > 7'd8;

  reg [NUM_LAYERS-1:0] ref_mask;
  reg [COUNT_W-1:0] ref_count;
  reg [NUM_LAYERS-1:0] ref_mask_next;
  reg [COUNT_W-1:0] ref_count_next;
  wire ref_hit;
  wire [LAYER_W-1:0] ref_layer;

  always @(*) begin
    ref_mask_next  = ref_mask;
    ref_count_next = ref_count;
    if (ref_hit) begin
      ref_mask_next[ref_layer] = 1'b1;
      if (ref_count != 3'd7) begin
        ref_count_next = ref_count + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ref_clear) begin
      ref_mask  <= {NUM_LAYERS{1'b0}};
      ref_count <= {COUNT_W{1'b0}};
    end else begin
      ref_mask  <= ref_mask_next;
      ref_count <= ref_count_next;
    end
  end

  // Carry each vote's expected cell, before and after it, to the modify and write stages
  // A resync drops a vote in the modify stage, so it never reaches the write stage.
  reg modify_hit;
  reg write_hit;
  reg [NUM_LAYERS-1:0] modify_old_mask;
  reg [COUNT_W-1:0] modify_old_count;
  reg [NUM_LAYERS-1:0] modify_new_mask;
  reg [NUM_LAYERS-1:0] write_new_mask;
  reg [COUNT_W-1:0] modify_new_count;
  reg [COUNT_W-1:0] write_new_count;

  always @(posedge clk) begin
    if (rst) begin
      modify_hit <= 1'b0;
      write_hit  <= 1'b0;
    end else begin
      modify_hit <= ref_hit;
      write_hit  <= modify_hit && !resync_load;
    end
    modify_old_mask  <= ref_mask;
    modify_old_count <= ref_count;
    modify_new_mask  <= ref_mask_next;
    modify_new_count <= ref_count_next;
    write_new_mask   <= modify_new_mask;
    write_new_count  <= modify_new_count;
  end

  // Count the cycles until the watched crossing number can open again
  // A resync in phase 8 of crossing watch_seq - 16 is the earliest way, so the
  // count runs down by one in every cycle, whatever the closes do.
  wire [6:0] reopen_gap = watch_seq - xing[6:0] - 7'd1;
  wire signed [13:0] reopen_xings = {7'd0, reopen_gap};
  wire signed [13:0] phase_now = {10'd0, phase};
  wire signed [13:0] reopen_wait = 14'sd9 * (reopen_xings - 14'sd15) + 14'sd8 - phase_now;

  // Count the most cycles the sweep can take to issue the watched word
  // With a vote in every cycle that the stall allows, the n-th sweep from now
  // is issued within 4 (64 - credit + n) - tick - 2 cycles.
  wire [BIN_W-1:0] sweep_steps = watch_bin - u_voter.visit_addr_reg;
  wire signed [13:0] sweep_count = {{(14 - BIN_W) {1'b0}}, sweep_steps};
  wire signed [13:0] credit_now = {7'd0, u_voter.credit_reg};
  wire signed [13:0] tick_now = {12'd0, u_voter.tick_reg};
  wire signed [13:0] sweep_wait_issue = 14'sd4 * (14'sd65 - credit_now + sweep_count) -
      tick_now - 14'sd2;

  // Name the pipeline of the lane under test
  // Each lane is its own task, so that the RAM of the other lanes falls outside the proof.
  wire read_valid = u_voter.gen_lane[CHECK_LANE].u_lane.read_valid_reg;
  wire [1:0] read_kind = u_voter.gen_lane[CHECK_LANE].u_lane.read_kind_reg;
  wire [BIN_W-1:0] read_visit = u_voter.gen_lane[CHECK_LANE].u_lane.read_visit_reg;
  wire modify_valid = u_voter.gen_lane[CHECK_LANE].u_lane.modify_valid_reg;
  wire [BIN_W-1:0] modify_addr = u_voter.gen_lane[CHECK_LANE].u_lane.modify_addr_reg;
  wire write_enable = u_voter.gen_lane[CHECK_LANE].u_lane.write_enable;
  wire [BIN_W-1:0] write_addr = u_voter.gen_lane[CHECK_LANE].u_lane.write_addr_reg;
  wire [WORD_W-1:0] write_data = u_voter.gen_lane[CHECK_LANE].u_lane.write_data_reg;
  wire [WORD_W-1:0] base_word = u_voter.gen_lane[CHECK_LANE].u_lane.base_word;
  wire [WORD_W-1:0] ram_word = u_voter.gen_lane[CHECK_LANE].u_lane.u_ram.mem[modify_addr];
  wire [WORD_W-1:0] watch_word = u_voter.gen_lane[CHECK_LANE].u_lane.u_ram.mem[watch_bin];

  // Pick out the watched votes
  assign ref_hit = u_voter.gen_lane[CHECK_LANE].u_lane.modify_valid_next &&
        u_voter.gen_lane[CHECK_LANE].u_lane.read_is_vote &&
        u_voter.gen_lane[CHECK_LANE].u_lane.read_addr == watch_bin &&
        u_voter.gen_lane[CHECK_LANE].u_lane.read_bank_reg == watch_seq[2:0] &&
        u_voter.gen_lane[CHECK_LANE].u_lane.read_tag_reg == watch_seq[6:3];
  assign ref_layer = u_voter.gen_lane[CHECK_LANE].u_lane.read_layer_reg;

  wire modify_is_watch = modify_valid &&
        u_voter.gen_lane[CHECK_LANE].u_lane.modify_kind_reg == KIND_VOTE &&
        modify_addr == watch_bin &&
        u_voter.gen_lane[CHECK_LANE].u_lane.modify_bank_reg == watch_seq[2:0] &&
        u_voter.gen_lane[CHECK_LANE].u_lane.modify_tag_reg == watch_seq[6:3];
  wire write_is_watch = u_voter.gen_lane[CHECK_LANE].u_lane.write_valid_reg &&
        u_voter.gen_lane[CHECK_LANE].u_lane.write_kind_reg == KIND_VOTE &&
        write_addr == watch_bin &&
        u_voter.gen_lane[CHECK_LANE].u_lane.write_bank_reg == watch_seq[2:0];

  // Note when initialization has cleared the watched word
  reg watch_cleared;
  wire init_enters_modify = u_voter.gen_lane[CHECK_LANE].u_lane.modify_valid_next &&
        read_kind == KIND_INIT && read_visit == watch_bin;

  always @(posedge clk) begin
    if (rst) begin
      watch_cleared <= 1'b0;
    end else if (init_enters_modify) begin
      watch_cleared <= 1'b1;
    end
  end

  // Find the watched cell once the operations in the write and modify stages are done
  wire [WORD_W-1:0] pending_word = (write_enable && write_addr == watch_bin) ? write_data :
        watch_word;
  wire [WORD_W-1:0] after_word = (u_voter.gen_lane[CHECK_LANE].u_lane.write_valid_next &&
        modify_addr == watch_bin) ? u_voter.gen_lane[CHECK_LANE].u_lane.write_data_next :
        pending_word;
  wire [CELL_W-1:0] after_cell = after_word[watch_seq[2:0]*CELL_W+:CELL_W];
  wire after_live = !(^after_cell) && after_cell[TAG_LSB+:TAG_W] == watch_seq[6:3];
  wire [NUM_LAYERS-1:0] after_mask = after_live ? after_cell[NUM_LAYERS-1:0] : {NUM_LAYERS{1'b0}};
  wire [COUNT_W-1:0] after_count = after_live ? after_cell[NUM_LAYERS+:COUNT_W] : {COUNT_W{1'b0}};
  wire after_dirty = after_mask != {NUM_LAYERS{1'b0}} || after_count != {COUNT_W{1'b0}};

  // Bound the wait for the sweep that clears the cell
  wire sweep_in_read = read_valid && read_kind == KIND_SWEEP && read_visit == watch_bin;
  wire signed [13:0] sweep_wait = sweep_in_read ? 14'sd1 : sweep_wait_issue + 14'sd1;

  // Check every read and write of the watched cell
  always @(*) begin
    if (!rst) begin
      assert (modify_is_watch == modify_hit);
      if (modify_hit) begin
        assert (u_voter.gen_lane[CHECK_LANE].u_lane.old_mask == modify_old_mask);
        assert (u_voter.gen_lane[CHECK_LANE].u_lane.old_count == modify_old_count);
      end
      if (write_hit) begin
        assert (write_is_watch);
        assert (u_voter.gen_lane[CHECK_LANE].u_lane.write_mask_reg == write_new_mask);
        assert (u_voter.gen_lane[CHECK_LANE].u_lane.write_count_reg == write_new_count);
      end
    end
  end

  // Forward the word at distance one from the write stage
  wire write_same_word = write_enable && write_addr == modify_addr;

  always @(*) begin
    if (!rst && modify_valid && write_same_word) begin
      assert (u_voter.gen_lane[CHECK_LANE].u_lane.modify_forward_write_reg);
      assert (base_word == write_data);
    end
  end

  // Forward the word at distance two from the word written a cycle ago
  always @(*) begin
    if (!rst && modify_valid && !write_same_word &&
        u_voter.gen_lane[CHECK_LANE].u_lane.modify_forward_hold_reg) begin
      assert (base_word == ram_word);
    end
  end

  // Read every other word from the RAM
  always @(*) begin
    if (!rst && modify_valid && !write_same_word &&
        !u_voter.gen_lane[CHECK_LANE].u_lane.modify_forward_hold_reg) begin
      assert (base_word == ram_word);
    end
  end

  // Tie the watched cell to the reference and to the sweep
  always @(*) begin
    if (!rst && watch_cleared) begin
      if (watch_votable && !resync_load) begin
        assert (after_mask == ref_mask && after_count == ref_count);
      end
      if (watch_votable && watch_start_gap >= 7'd1 && watch_start_gap <= 7'd8) begin
        assert (!after_dirty);
        assert (ref_mask == {NUM_LAYERS{1'b0}} && ref_count == {COUNT_W{1'b0}});
      end
      if (watch_waiting) begin
        assert (!after_dirty);
        assert (ref_mask == {NUM_LAYERS{1'b0}} && ref_count == {COUNT_W{1'b0}});
      end
      if (watch_stale && after_dirty) begin
        assert (sweep_wait < reopen_wait);
      end
    end
  end

  // Clear the watched word in initialization, in address order
  always @(*) begin
    if (!rst) begin
      assert (init_left <= INIT_CYCLES);
      assert (u_voter.init_busy_reg == (init_left != 4'd0));
      if (init_left != 4'd0) begin
        assert (u_voter.visit_addr_reg == INIT_CYCLES[BIN_W-1:0] - init_left[BIN_W-1:0]);
        assert (xing == FIRST_LIVE - 8'd1 && phase == INIT_CYCLES - init_left);
        assert (closed == FIRST_LIVE - 8'd1);
        assert (ref_mask == {NUM_LAYERS{1'b0}} && ref_count == {COUNT_W{1'b0}});
        assert (!watch_cleared || !after_dirty);
      end
      if (!watch_cleared) begin
        assert ((init_left != 4'd0 && watch_bin >= u_voter.visit_addr_reg) ||
                  (read_valid && read_kind == KIND_INIT && read_visit == watch_bin));
      end
    end
  end

  // Hold the watched cell and keep the wrapper in step with the voter
  reg [6:0] watch_seq_last;
  reg [BIN_W-1:0] watch_bin_last;

  always @(posedge clk) begin
    watch_seq_last <= watch_seq;
    watch_bin_last <= watch_bin;
  end

  always @(*) begin
    if (started) begin
      assume (watch_seq == watch_seq_last);
      assume (watch_bin == watch_bin_last);
    end
  end

  always @(*) begin
    if (!rst) begin
      assert (phase <= LAST_PHASE);
      assert (closed == u_voter.closed_through_reg);
      assert (resync_load == u_voter.resync_load_reg);
      assert (u_voter.mismatch == 0);
      assert (u_voter.stage_drop_reg == 0);
      assert (u_voter.lane_stage_drop == 0);
    end
  end

  // Show that the environment reaches closes, resyncs, forwarding, saturation and the clearing sweep
  always @(*) begin
    if (!rst) begin
      cover (s_close_valid);
      cover (resync_load && modify_hit);
      cover (modify_hit && u_voter.gen_lane[CHECK_LANE].u_lane.modify_forward_write_reg);
      cover (modify_hit && u_voter.gen_lane[CHECK_LANE].u_lane.modify_forward_hold_reg &&
             !write_same_word);
      cover (modify_hit && modify_old_count == 3'd7);
      cover (watch_stale && sweep_in_read && after_dirty);
    end
  end

endmodule
