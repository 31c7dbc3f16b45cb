// Hough cell proof

module formal_voter #(
    parameter NUM_LAYERS = 2,
    parameter NUM_STRIPS = 32,
    parameter NUM_SLOPES = 4,
    parameter NUM_BINS = 8,
    parameter INIT_CYCLES = 8,
    parameter CHECK_LANE = 0,
    parameter FREE_START = 0,
    parameter FREE_CELL = 0
) (
    input                          clk,
    input                          rst,
    input [                   7:0] seq,
    input                          s_clu_valid,
    input [                   7:0] s_clu_seq,
    input                          s_clu_bank,
    input [$clog2(NUM_LAYERS)-1:0] s_clu_layer,
    input [$clog2(NUM_STRIPS)+2:0] s_clu_centroid,
    input                          s_close_valid,
    input [                   7:0] s_close_seq,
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
  localparam CELL_W = 1 + 4 + COUNT_W + NUM_LAYERS;
  localparam NUM_GROUPS = (NUM_SLOPES + 7) / 8;

  // Reset in the first cycle, then run a short initialization
  // Initialization lasts INIT_CYCLES instead of 64 crossings. The voter
  // clears one word a cycle, so every word is cleared either way. With
  // FREE_START the proof starts after initialization from a free state
  // instead, so that sweeps can run from the first cycle.
  reg started = 1'b0;
  reg [3:0] init_left;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      init_left <= INIT_CYCLES;
    end else if (init_left != 0) begin
      init_left <= init_left - 4'd1;
    end
  end

  wire init_busy = !FREE_START && started && init_left != 0;

  // Announce the initialization state one cycle ahead, as the timer does
  wire init_busy_early = !FREE_START && (init_left > 4'd1);

  always @(*) begin
    assume (rst == (!FREE_START && !started));
  end

  // Take crossing 64 as the first live one, as after a reset
  wire [      7:0] first_live = 8'd64;

  // Hold the watched cell steady
  reg  [      6:0] watch_seq_last;
  reg  [BIN_W-1:0] watch_bin_last;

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

  wire                             vote_stall;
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
      .resync_load_early  (1'b0),
      .seq                (seq),
      .first_live         (first_live),
      .s_clu_valid        (s_clu_valid),
      .s_clu_seq          (s_clu_seq),
      .s_clu_bank         (s_clu_bank),
      .s_clu_layer        (s_clu_layer),
      .s_clu_centroid     (s_clu_centroid),
      .s_close_valid      (s_close_valid),
      .s_close_seq        (s_close_seq),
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

  // Follow the close stream as the merge sends it
  reg [7:0] closed;
  reg       stall_seen;

  always @(posedge clk) begin
    stall_seen <= vote_stall;
    if (init_busy) begin
      closed <= first_live - 8'd1;
    end else if (s_close_valid) begin
      closed <= s_close_seq;
    end
  end

  // Keep the merge contract: no traffic in initialization, closes in order,
  // clusters of the eight crossings after the last close, none in a stalled cycle
  wire [7:0] cluster_step = s_clu_seq - closed;

  always @(*) begin
    if ((!FREE_START && !started) || init_busy) begin
      assume (!s_clu_valid);
      assume (!s_close_valid);
    end
    if (s_close_valid) begin
      assume (s_close_seq == closed + 8'd1);
    end
    if (s_clu_valid) begin
      assume (cluster_step >= 8'd1 && cluster_step <= 8'd8);
      assume (!s_close_valid || s_close_seq != s_clu_seq);
      assume (!stall_seen);
    end
  end

  // Follow one cell of every slope, chosen by the solver
  // A cell tags its crossing with seven bits, so crossings 128 apart share
  // cells. The merge contract keeps them from being open together.
  // A vote is accepted when it leaves the read stage of its lane for the
  // modify stage. The intercept arithmetic that picks its bin is checked in
  // simulation and is not part of this proof.
  reg     [NUM_SLOPES*NUM_LAYERS-1:0] ref_mask;
  reg     [   NUM_SLOPES*COUNT_W-1:0] ref_count;
  reg     [NUM_SLOPES*NUM_LAYERS-1:0] ref_mask_next;
  reg     [   NUM_SLOPES*COUNT_W-1:0] ref_count_next;
  wire    [           NUM_SLOPES-1:0] ref_hit;
  wire    [   NUM_SLOPES*LAYER_W-1:0] ref_layer;
  integer                             slope;

  always @(*) begin
    ref_mask_next  = ref_mask;
    ref_count_next = ref_count;
    for (slope = 0; slope < NUM_SLOPES; slope = slope + 1) begin
      if (ref_hit[slope]) begin
        ref_mask_next[slope*NUM_LAYERS+ref_layer[slope*LAYER_W+:LAYER_W]] = 1'b1;
        if (ref_count[slope*COUNT_W+:COUNT_W] != 3'd7) begin
          ref_count_next[slope*COUNT_W+:COUNT_W] = ref_count[slope*COUNT_W+:COUNT_W] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ref_mask  <= {NUM_SLOPES * NUM_LAYERS{1'b0}};
      ref_count <= {NUM_SLOPES * COUNT_W{1'b0}};
    end else begin
      ref_mask  <= ref_mask_next;
      ref_count <= ref_count_next;
    end
  end

  // Carry each vote's expected cell, before and after it, to the modify and write stages
  reg [NUM_SLOPES-1:0] modify_hit;
  reg [NUM_SLOPES-1:0] write_hit;
  reg [NUM_SLOPES*NUM_LAYERS-1:0] modify_old_mask;
  reg [NUM_SLOPES*COUNT_W-1:0] modify_old_count;
  reg [NUM_SLOPES*NUM_LAYERS-1:0] modify_new_mask;
  reg [NUM_SLOPES*NUM_LAYERS-1:0] write_new_mask;
  reg [NUM_SLOPES*COUNT_W-1:0] modify_new_count;
  reg [NUM_SLOPES*COUNT_W-1:0] write_new_count;

  always @(posedge clk) begin
    if (rst) begin
      modify_hit <= {NUM_SLOPES{1'b0}};
      write_hit  <= {NUM_SLOPES{1'b0}};
    end else begin
      modify_hit <= ref_hit;
      write_hit  <= modify_hit;
    end
    modify_old_mask  <= ref_mask;
    modify_old_count <= ref_count;
    modify_new_mask  <= ref_mask_next;
    modify_new_count <= ref_count_next;
    write_new_mask   <= modify_new_mask;
    write_new_count  <= modify_new_count;
  end

  // Check every read and write of the cell in one lane
  // Each lane is checked by its own run, so that the logic of the other
  // lanes falls outside the proof and the solver sees one lane's RAM.
  genvar lane;
  generate
    for (lane = 0; lane < NUM_SLOPES; lane = lane + 1) begin : g_check
      if (lane != CHECK_LANE) begin : g_other
        assign ref_hit[lane] = 1'b0;
        assign ref_layer[lane*LAYER_W+:LAYER_W] = {LAYER_W{1'b0}};
      end else begin : g_lane
        assign ref_hit[lane] = u_voter.gen_lane[lane].u_lane.modify_valid_next &&
            u_voter.gen_lane[lane].u_lane.read_is_vote &&
            u_voter.gen_lane[lane].u_lane.read_addr == watch_bin &&
            u_voter.gen_lane[lane].u_lane.read_bank_reg == watch_seq[2:0] &&
            u_voter.gen_lane[lane].u_lane.read_tag_reg == watch_seq[6:3];
        assign ref_layer[lane*LAYER_W+:LAYER_W] = u_voter.gen_lane[lane].u_lane.read_layer_reg;

        wire modify_is_watch = u_voter.gen_lane[lane].u_lane.modify_valid_reg &&
            u_voter.gen_lane[lane].u_lane.modify_kind_reg == 2'd0 &&
            u_voter.gen_lane[lane].u_lane.modify_addr_reg == watch_bin &&
            u_voter.gen_lane[lane].u_lane.modify_bank_reg == watch_seq[2:0] &&
            u_voter.gen_lane[lane].u_lane.modify_tag_reg == watch_seq[6:3];
        wire write_is_watch = u_voter.gen_lane[lane].u_lane.write_valid_reg &&
            u_voter.gen_lane[lane].u_lane.write_kind_reg == 2'd0 &&
            u_voter.gen_lane[lane].u_lane.write_addr_reg == watch_bin &&
            u_voter.gen_lane[lane].u_lane.write_bank_reg == watch_seq[2:0];

        // Start a free state with an empty pipeline and no vote of the watched crossing
        // With FREE_CELL the watched cell itself may already hold votes of
        // its crossing, any mask and count, and the reference starts from
        // them. The crossing must then be open, and the other cells of the
        // bank hold none of its votes.
        integer word;
        reg [CELL_W-1:0] start_cell;
        wire [CELL_W-1:0] watch_cell =
            u_voter.gen_lane[lane].u_lane.u_ram.mem[watch_bin][watch_seq[2:0]*CELL_W+:CELL_W];
        wire watch_cell_live = !(^watch_cell) && watch_cell[CELL_W-2-:4] == watch_seq[6:3];
        wire [6:0] watch_open_step = watch_seq - closed[6:0];

        always @(*) begin
          if (FREE_START && !started) begin
            assume (!u_voter.gen_lane[lane].u_lane.read_valid_reg);
            assume (!u_voter.gen_lane[lane].u_lane.modify_valid_reg);
            assume (!u_voter.gen_lane[lane].u_lane.write_valid_reg);
            for (word = 0; word < NUM_BINS; word = word + 1) begin
              start_cell = u_voter.gen_lane[lane].u_lane.u_ram.mem[word][watch_seq[2:0]*CELL_W+:CELL_W];
              if (!FREE_CELL || word != watch_bin) begin
                assume ((^start_cell) || start_cell[CELL_W-2-:4] != watch_seq[6:3]);
              end
            end
            if (FREE_CELL) begin
              assume (!watch_cell_live || (watch_open_step >= 7'd1 && watch_open_step <= 7'd8));
              assume (ref_mask[lane*NUM_LAYERS+:NUM_LAYERS] ==
                      (watch_cell_live ? watch_cell[NUM_LAYERS-1:0] : {NUM_LAYERS{1'b0}}));
              assume (ref_count[lane*COUNT_W+:COUNT_W] ==
                      (watch_cell_live ? watch_cell[NUM_LAYERS+:COUNT_W] : {COUNT_W{1'b0}}));
            end
          end
        end

        always @(*) begin
          if (!rst) begin
            assert (modify_is_watch == modify_hit[lane]);
            if (modify_hit[lane]) begin
              assert (u_voter.gen_lane[lane].u_lane.old_mask ==
                      modify_old_mask[lane*NUM_LAYERS+:NUM_LAYERS]);
              assert (u_voter.gen_lane[lane].u_lane.old_count ==
                      modify_old_count[lane*COUNT_W+:COUNT_W]);
            end
            if (write_hit[lane]) begin
              assert (write_is_watch);
              assert (u_voter.gen_lane[lane].u_lane.write_mask_reg ==
                      write_new_mask[lane*NUM_LAYERS+:NUM_LAYERS]);
              assert (u_voter.gen_lane[lane].u_lane.write_count_reg ==
                      write_new_count[lane*COUNT_W+:COUNT_W]);
            end
          end
        end
      end
    end
  endgenerate

  // Start a free state with the merge's view and the reference empty
  always @(*) begin
    if (FREE_START && !started) begin
      assume (closed == u_voter.closed_through_reg);
      assume (u_voter.u_closed_through.u_copy_a.value_reg ==
              u_voter.u_closed_through.u_copy_b.value_reg);
      assume (u_voter.u_closed_through.u_copy_a.value_reg ==
              u_voter.u_closed_through.u_copy_c.value_reg);
      assume (!stall_seen);
      assume (!u_voter.init_busy_reg);
      assume (!u_voter.resync_load_reg);
      assume (u_voter.sweep_ready_reg == (!u_voter.vote_stall_reg && u_voter.credit_reg != 7'd0));
      assume (u_voter.group_op_init == {NUM_GROUPS{1'b0}});
      assume (u_voter.group_flush == {NUM_GROUPS{1'b0}});
      assume (u_voter.group_op_sweep == {NUM_GROUPS{u_voter.op_sweep}});
      assume (u_voter.group_visit_addr == {NUM_GROUPS{u_voter.visit_addr_reg}});
      if (!FREE_CELL) begin
        assume (ref_mask == {NUM_SLOPES * NUM_LAYERS{1'b0}});
        assume (ref_count == {NUM_SLOPES * COUNT_W{1'b0}});
      end
      assume (modify_hit == {NUM_SLOPES{1'b0}});
      assume (write_hit == {NUM_SLOPES{1'b0}});
    end
  end

endmodule
