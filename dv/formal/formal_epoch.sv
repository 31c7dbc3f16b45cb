// Configuration epoch proof

`include "msf_defs.vh"

module formal_epoch #(
    parameter NUM_LAYERS = 4,
    parameter NUM_STRIPS = 128,
    parameter NUM_PORTS = 2,
    parameter NUM_SLOPES = 4,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter LINK_W = 16,
    parameter SEG_W = 48,
    parameter NUM_SEGMENTS = 2
) (
    input                                            clk,
    input                                            rst,
    input                                            s_fcmd_valid,
    input      [                                7:0] s_fcmd_data,
    input                                            watchdog_resync_early,
    input                                            reg_wr_valid,
    input                                            reg_rd_valid,
    input      [               `MSF_REG_ADDR_W-1:0] reg_addr,
    input      [                                7:0] reg_wr_data,
    input      [`MSF_NUM_COUNTERS*`MSF_CNT_W-1:0]   counters,
    input      [                      NUM_PORTS-1:0] mask_rd_bank,
    input      [              NUM_PORTS*LAYER_W-1:0] mask_rd_layer,
    input      [              NUM_PORTS*STRIP_W-1:0] mask_rd_strip,
    input      [                      NUM_PORTS-1:0] mask_rd_pair,
    input                                            coef_rd_valid,
    input                                            coef_rd_bank,
    input      [                     NUM_LAYERS-1:0] coef_rd_mask,
    input                                            s_fit_valid,
    input      [                     `MSF_SEQ_W-1:0] s_fit_seq,
    input      [               `MSF_SEG_COUNT_W-1:0] s_fit_count,
    input      [             NUM_SEGMENTS*SEG_W-1:0] s_fit_segments,
    input      [                      NUM_PORTS-1:0] late_valid,
    input      [           NUM_PORTS*`MSF_SEQ_W-1:0] late_seq,
    input                                            queue_drop_valid,
    input      [                     `MSF_SEQ_W-1:0] queue_drop_seq,
    input                                            hb_ovf_valid,
    input      [                     `MSF_SEQ_W-1:0] hb_ovf_seq,
    input                                            cand_ovf_valid,
    input      [                     `MSF_SEQ_W-1:0] cand_ovf_seq,
    input                                            clu_valid,
    input      [                     `MSF_SEQ_W-1:0] clu_seq,
    input      [                      NUM_PORTS+1:0] table_err_valid,
    input      [       (NUM_PORTS+2)*`MSF_SEQ_W-1:0] table_err_seq
);

  localparam SLOPE_W = $clog2(NUM_SLOPES);
  localparam CENT_W = STRIP_W + 3;
  localparam OFFSET_W = CENT_W + 1;
  localparam OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W;
  localparam SLOTS = `MSF_HB_BANKS;
  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam LAST_PHASE = `MSF_LAST_PHASE;
  localparam Z_HALF = NUM_LAYERS * `MSF_Z_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam ROAD_W = `MSF_ROAD_W;
  localparam CHI2_W = `MSF_CHI2_CUT_W;
  localparam BANKED_W = Z_HALF + 4 * CFG4_W + ROAD_W + CHI2_W;
  localparam MASK_INDEX_W = $clog2(2 * NUM_LAYERS * NUM_STRIPS / `MSF_MASK_WORD_W);
  localparam OFFSET_INDEX_W = $clog2(2 * NUM_LAYERS * NUM_SLOPES);
  localparam COEF_ADDR_W = NUM_LAYERS + 1;

  // Reset in the first cycle, then let reset arrive freely
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // Timer, fast-command decoder, configuration unit and framer as in the top level
  wire [      `MSF_PHASE_W-1:0] phase;
  wire                          xing_start;
  wire [        `MSF_SEQ_W-1:0] seq;
  wire [       `MSF_BCID_W-1:0] bcid;
  wire [        `MSF_BCR_W-1:0] bcr_count;
  wire                          init_busy;
  wire                          init_busy_early;
  wire [        `MSF_SEQ_W-1:0] first_live;
  wire [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history;
  wire [ `MSF_VOTES_TIMER_W-1:0] timer_votes;
  wire [       `MSF_BCID_W-1:0] orbit_length;
  wire [       `MSF_BCID_W-1:0] bcr_value;
  wire [                   7:0] cal_delay;
  wire                          bcr_load;
  wire                          apply_receive;
  wire                          apply_load;
  wire                          fcmd_resync_load;
  wire                          fcmd_resync_early;
  wire                          cal_pulse;
  wire                          cal_valid;
  wire [        `MSF_SEQ_W-1:0] cal_seq;
  wire                          fcmd_corrected;
  wire [                   1:0] fcmd_dropped;
  wire                          orbit_valid;
  wire                          orbit_error_valid;
  wire [  `MSF_VOTES_FCMD_W-1:0] fcmd_votes;

  // Let the watchdog resync in the last phase, announced one cycle ahead as it does
  reg watchdog_resync;

  always @(posedge clk) begin
    if (rst) begin
      watchdog_resync <= 1'b0;
    end else begin
      watchdog_resync <= watchdog_resync_early && phase == LAST_PHASE - 1;
    end
  end

  wire resync_load = fcmd_resync_load || watchdog_resync;
  wire resync_load_early = fcmd_resync_early ||
      (watchdog_resync_early && phase == LAST_PHASE - 1);

  msf_timer u_timer (
      .clk                (clk),
      .rst                (rst),
      .orbit_length       (orbit_length),
      .bcr_value          (bcr_value),
      .bcr_load           (bcr_load),
      .resync_load        (resync_load),
      .phase              (phase),
      .xing_start         (xing_start),
      .seq                (seq),
      .bcid               (bcid),
      .bcr_count          (bcr_count),
      .init_busy          (init_busy),
      .init_busy_early    (init_busy_early),
      .first_live         (first_live),
      .history            (history),
      .vote_mismatch_count(timer_votes)
  );

  msf_fcmd u_fcmd (
      .clk                (clk),
      .rst                (rst),
      .s_fcmd_valid       (s_fcmd_valid),
      .s_fcmd_data        (s_fcmd_data),
      .phase              (phase),
      .xing_start         (xing_start),
      .seq                (seq),
      .bcid               (bcid),
      .init_busy_early    (init_busy_early),
      .cal_delay          (cal_delay),
      .bcr_load           (bcr_load),
      .apply_receive      (apply_receive),
      .apply_load         (apply_load),
      .fcmd_resync_load   (fcmd_resync_load),
      .fcmd_resync_early  (fcmd_resync_early),
      .cal_pulse          (cal_pulse),
      .cal_valid          (cal_valid),
      .cal_seq            (cal_seq),
      .corrected_valid    (fcmd_corrected),
      .dropped_count      (fcmd_dropped),
      .orbit_valid        (orbit_valid),
      .orbit_error_valid  (orbit_error_valid),
      .vote_mismatch_count(fcmd_votes)
  );

  wire [                                      7:0] reg_rd_data;
  wire                                             reg_rd_done;
  wire                                             apply_accepted_valid;
  wire                                             apply_refused_valid;
  wire [                                SLOTS-1:0] xing_bank;
  wire [                        SLOTS*EPOCH_W-1:0] xing_epoch;
  wire [                                SLOTS-1:0] xing_epoch_first;
  wire [                          2*NUM_PORTS-1:0] mask_rd_bit;
  wire [                            NUM_PORTS-1:0] mask_rd_err;
  wire [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets;
  wire [                2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos;
  wire [                             2*CFG4_W-1:0] threshold;
  wire [                             2*CFG4_W-1:0] cluster_width;
  wire [                             2*ROAD_W-1:0] road_width;
  wire [                             2*CFG4_W-1:0] min_layers;
  wire [                             2*CFG4_W-1:0] qual_layers;
  wire [                             2*CHI2_W-1:0] qual_chi2;
  wire [                      `MSF_COEF_SET_W-1:0] coef_rd_data;
  wire                                             coef_rd_err;
  wire [                                      7:0] watchdog_margin;
  wire                                             scrub_enable;
  wire [                       `MSF_CNT_INC_W-1:0] ecc_corrected;
  wire [                       `MSF_CNT_INC_W-1:0] ecc_uncorrectable;
  wire [                  `MSF_VOTES_CONFIG_W-1:0] config_votes;

  msf_config #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES)
  ) u_config (
      .clk                 (clk),
      .rst                 (rst),
      .init_busy           (init_busy),
      .xing_start          (xing_start),
      .seq                 (seq),
      .reg_wr_valid        (reg_wr_valid),
      .reg_rd_valid        (reg_rd_valid),
      .reg_addr            (reg_addr),
      .reg_wr_data         (reg_wr_data),
      .reg_rd_data         (reg_rd_data),
      .reg_rd_done         (reg_rd_done),
      .apply_receive       (apply_receive),
      .apply_load          (apply_load),
      .resync_load         (resync_load),
      .apply_accepted_valid(apply_accepted_valid),
      .apply_refused_valid (apply_refused_valid),
      .counters            (counters),
      .xing_bank           (xing_bank),
      .xing_epoch          (xing_epoch),
      .xing_epoch_first    (xing_epoch_first),
      .mask_rd_bank        (mask_rd_bank),
      .mask_rd_layer       (mask_rd_layer),
      .mask_rd_strip       (mask_rd_strip),
      .mask_rd_pair        (mask_rd_pair),
      .mask_rd_bit         (mask_rd_bit),
      .mask_rd_err         (mask_rd_err),
      .offsets             (offsets),
      .z_pos               (z_pos),
      .threshold           (threshold),
      .cluster_width       (cluster_width),
      .road_width          (road_width),
      .min_layers          (min_layers),
      .qual_layers         (qual_layers),
      .qual_chi2           (qual_chi2),
      .coef_rd_valid       (coef_rd_valid),
      .coef_rd_bank        (coef_rd_bank),
      .coef_rd_mask        (coef_rd_mask),
      .coef_rd_data        (coef_rd_data),
      .coef_rd_err         (coef_rd_err),
      .orbit_length        (orbit_length),
      .bcr_value           (bcr_value),
      .cal_delay           (cal_delay),
      .watchdog_margin     (watchdog_margin),
      .scrub_enable        (scrub_enable),
      .ecc_corrected       (ecc_corrected),
      .ecc_uncorrectable   (ecc_uncorrectable),
      .vote_mismatch_count (config_votes)
  );

  wire                            slot_missing_valid;
  wire [`MSF_VOTES_FRAMER_W-1:0] framer_votes;
  wire [              LINK_W-1:0] m_link_data;

  // The framer takes the small build's segment fields, which fill its frame
  msf_framer #(
      .NUM_LAYERS  (4),
      .NUM_STRIPS  (256),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_SLOPES  (32),
      .NUM_BINS    (64),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W      (LINK_W)
  ) u_framer (
      .clk                (clk),
      .rst                (rst),
      .resync_load_early  (resync_load_early),
      .phase              (phase),
      .xing_start         (xing_start),
      .seq                (seq),
      .bcid               (bcid),
      .init_busy_early    (init_busy_early),
      .xing_epoch         (xing_epoch),
      .xing_epoch_first   (xing_epoch_first),
      .s_fit_valid        (s_fit_valid),
      .s_fit_seq          (s_fit_seq),
      .s_fit_count        (s_fit_count),
      .s_fit_segments     (s_fit_segments),
      .late_valid         (late_valid),
      .late_seq           (late_seq),
      .queue_drop_valid   (queue_drop_valid),
      .queue_drop_seq     (queue_drop_seq),
      .hb_ovf_valid       (hb_ovf_valid),
      .hb_ovf_seq         (hb_ovf_seq),
      .cand_ovf_valid     (cand_ovf_valid),
      .cand_ovf_seq       (cand_ovf_seq),
      .clu_valid          (clu_valid),
      .clu_seq            (clu_seq),
      .table_err_valid    (table_err_valid),
      .table_err_seq      (table_err_seq),
      .cal_valid          (cal_valid),
      .cal_seq            (cal_seq),
      .slot_missing_valid (slot_missing_valid),
      .vote_mismatch_count(framer_votes),
      .m_link_data        (m_link_data)
  );

  // Record every crossing at its start: live, bank, epoch and epoch-start flag
  // A resync in the last phase discards every crossing recorded so far.
  wire live_bank = u_config.live_bank;
  wire [7:0] epoch = u_config.epoch;
  wire resync_now = resync_load && !init_busy;
  wire [3:0] slot_now = seq[3:0];
  wire [3:0] slot_before = slot_now - 4'd1;

  reg [SLOTS-1:0] rec_seen;
  reg [SLOTS-1:0] rec_live;
  reg [SLOTS-1:0] rec_bank;
  reg [SLOTS*EPOCH_W-1:0] rec_epoch;
  reg [SLOTS-1:0] rec_first;

  always @(posedge clk) begin
    if (rst) begin
      rec_seen <= {SLOTS{1'b0}};
      rec_live <= {SLOTS{1'b0}};
    end else begin
      if (resync_now) begin
        rec_live <= {SLOTS{1'b0}};
      end
      if (xing_start) begin
        rec_seen[slot_now] <= 1'b1;
        rec_live[slot_now] <= !init_busy;
        rec_bank[slot_now] <= live_bank;
        rec_epoch[slot_now*EPOCH_W+:EPOCH_W] <= epoch[EPOCH_W-1:0];
        rec_first[slot_now] <= u_config.u_epoch_control.epoch_first_reg;
      end
    end
  end

  // Find the banks that live crossings in flight use
  // A crossing is in flight from its phase 0 until its frame has left, 14
  // crossings later. In its phase 0 it is not yet recorded and uses the live bank.
  reg [1:0] bank_in_use;
  reg [3:0] use_age;
  integer use_slot;

  always @(*) begin
    bank_in_use = 2'b00;
    if (xing_start && !init_busy) begin
      bank_in_use[live_bank] = 1'b1;
    end
    for (use_slot = 0; use_slot < SLOTS; use_slot = use_slot + 1) begin
      use_age = slot_now - use_slot[3:0];
      if (rec_live[use_slot] && use_age != 4'd15 && !(use_age == 4'd0 && xing_start)) begin
        bank_in_use[rec_bank[use_slot]] = 1'b1;
      end
    end
  end

  // Collect the writes into each bank, leaving out scrub write-backs
  // A scrub write-back rewrites a word with its own corrected value.
  reg [1:0] bank_written;
  wire mask_write = u_config.u_tables.copy_start || u_config.u_tables.mask_wr_en;
  wire mask_bank = u_config.u_tables.copy_start ? !u_config.u_tables.copy_from :
      u_config.u_tables.access_mask_word[MASK_INDEX_W-2];
  wire offset_write = u_config.u_tables.copy_start || u_config.u_tables.offset_wr_en;
  wire offset_bank = u_config.u_tables.copy_start ? !u_config.u_tables.copy_from :
      u_config.u_tables.access_offset_item[OFFSET_INDEX_W-1];
  wire coef_write = u_config.u_coef.other_write;
  wire coef_bank = u_config.u_coef.ram_wr_addr[COEF_ADDR_W-1];

  always @(*) begin
    bank_written = 2'b00;
    if (mask_write) begin
      bank_written[mask_bank] = 1'b1;
    end
    if (offset_write) begin
      bank_written[offset_bank] = 1'b1;
    end
    if (coef_write) begin
      bank_written[coef_bank] = 1'b1;
    end
  end

  // Keep the banked registers of the cycle before
  function automatic [BANKED_W-1:0] banked_half(input bank);
    banked_half = {
      z_pos[bank*Z_HALF+:Z_HALF],
      threshold[bank*CFG4_W+:CFG4_W],
      cluster_width[bank*CFG4_W+:CFG4_W],
      road_width[bank*ROAD_W+:ROAD_W],
      min_layers[bank*CFG4_W+:CFG4_W],
      qual_layers[bank*CFG4_W+:CFG4_W],
      qual_chi2[bank*CHI2_W+:CHI2_W]
    };
  endfunction

  reg [BANKED_W-1:0] banked_before[0:1];
  reg [1:0] in_use_before;
  reg checking = 1'b0;

  always @(posedge clk) begin
    checking <= !rst;
    banked_before[0] <= banked_half(1'b0);
    banked_before[1] <= banked_half(1'b1);
    in_use_before <= bank_in_use;
  end

  // Check that no bank a live crossing uses is written
  always @(*) begin
    if (!rst) begin
      assert (!(bank_written[0] && bank_in_use[0]));
      assert (!(bank_written[1] && bank_in_use[1]));
    end
    if (checking && !rst) begin
      assert (!in_use_before[0] || banked_half(1'b0) == banked_before[0]);
      assert (!in_use_before[1] || banked_half(1'b1) == banked_before[1]);
    end
  end

  // Check that each crossing keeps the bank and epoch of its start, and that the bank follows the epoch
  integer seen_slot;

  always @(*) begin
    if (!rst) begin
      assert (live_bank == epoch[0]);
      for (seen_slot = 0; seen_slot < SLOTS; seen_slot = seen_slot + 1) begin
        if (rec_seen[seen_slot]) begin
          assert (xing_bank[seen_slot] == rec_bank[seen_slot]);
          assert (xing_epoch[seen_slot*EPOCH_W+:EPOCH_W] == rec_epoch[seen_slot*EPOCH_W+:EPOCH_W]);
          assert (xing_epoch_first[seen_slot] == rec_first[seen_slot]);
        end
      end
    end
  end

  // Check that a crossing opens a new epoch, flagged, or keeps the one before
  wire [EPOCH_W-1:0] epoch_before = rec_epoch[slot_before*EPOCH_W+:EPOCH_W];

  always @(*) begin
    if (!rst && xing_start && rec_seen[slot_before]) begin
      assert (u_config.u_epoch_control.epoch_first_reg == (epoch[EPOCH_W-1:0] != epoch_before));
      assert (epoch[EPOCH_W-1:0] == epoch_before || epoch[EPOCH_W-1:0] == epoch_before + 4'd1);
    end
  end

  // Check the header of every frame sent: a live crossing, its own epoch and flag
  // The small frame holds the header bit in word 0 and the epoch and flags in word 1.
  reg header_seen;

  always @(posedge clk) begin
    if (phase == 4'd0) begin
      header_seen <= m_link_data[LINK_W-1] && !rst;
    end
  end

  wire [3:0] frame_slot = slot_now - 4'd14;

  always @(*) begin
    if (!rst && phase == 4'd0 && m_link_data[LINK_W-1]) begin
      assert (rec_live[frame_slot]);
    end
    if (!rst && phase == 4'd1 && header_seen) begin
      assert (m_link_data[15:12] == rec_epoch[frame_slot*EPOCH_W+:EPOCH_W]);
      assert (m_link_data[4+`MSF_FLAG_EPOCH] == rec_first[frame_slot]);
    end
  end

  // Helper invariants for the induction
  // Each one is proved along with the properties above. Crossings recorded
  // in another bank than the live one are old crossings of a drain, and the
  // drain lasts until the last of them has left. Crossings not live are
  // covered by the framer's alignment count.
  wire [3:0] build_slot = (phase == LAST_PHASE) ? slot_now - 4'd13 : slot_now - 4'd14;
  wire [7:0] drain_left = {1'b0, u_config.u_epoch_control.drain_left_reg};
  reg [3:0] help_age;
  integer help_slot;
  integer slot_age;

  always @(*) begin
    if (!rst) begin
      assert (phase <= LAST_PHASE);
      assert (xing_start == (phase == 4'd0));
      assert (u_fcmd.action_reg == 4'd0 || phase == LAST_PHASE);
      assert (!u_config.u_epoch_control.epoch_first_reg || phase == 4'd0);
      assert (!(u_config.u_epoch_control.apply_armed_reg && u_config.u_epoch_control.apply_recent_reg));
      assert (!(u_config.u_epoch_control.apply_armed_reg || u_config.u_epoch_control.apply_recent_reg) ||
              !(u_config.u_epoch_control.drain_reg || u_config.u_epoch_control.copy_reg));
      assert (!(u_config.u_epoch_control.drain_reg && u_config.u_epoch_control.copy_reg));
      assert (!u_config.u_epoch_control.drain_reg || (drain_left <= 8'd125 && (drain_left + phase) % 9 == 8));
      assert (!u_config.u_epoch_control.copy_start_reg || u_config.u_epoch_control.copy_reg);
      assert (!u_config.post_valid_reg ||
              u_config.post_addr_reg[`MSF_REG_GLOBAL_BIT:`MSF_REG_LIVE_BIT] == 2'b00);
      assert (!(u_config.u_coef.copy_rd_valid || u_config.u_coef.copy_wr_valid) ||
              u_config.u_epoch_control.copy_reg);
      assert (!init_busy || rec_live == {SLOTS{1'b0}});
      assert (!init_busy || (u_framer.align_count == 4'd14 && u_framer.slot_align));
      assert ((rec_live & ~rec_seen) == {SLOTS{1'b0}});
      if (phase != 4'd0 && rec_seen[slot_now]) begin
        assert (epoch[EPOCH_W-1:0] == rec_epoch[slot_now*EPOCH_W+:EPOCH_W]);
        assert (live_bank == rec_bank[slot_now]);
      end
      for (help_slot = 0; help_slot < SLOTS; help_slot = help_slot + 1) begin
        help_age = slot_now - help_slot[3:0];
        slot_age = help_age;
        if (help_age != 4'd15 && !(help_age == 4'd0 && xing_start)) begin
          if (rec_live[help_slot] && rec_bank[help_slot] != live_bank) begin
            assert (u_config.u_epoch_control.drain_reg && 9 * slot_age + phase + drain_left >= 134);
          end
          if (!rec_live[help_slot]) begin
            assert (slot_age + u_framer.align_count >= 14 + (phase == 4'd0));
          end
        end
      end
      assert (u_framer.slot_align || rec_live[build_slot]);
      if (rec_seen[build_slot]) begin
        assert (u_framer.frame_reg[111:108] == rec_epoch[build_slot*EPOCH_W+:EPOCH_W]);
        assert (u_framer.frame_reg[100+`MSF_FLAG_EPOCH] == rec_first[build_slot]);
      end
    end
  end

endmodule
