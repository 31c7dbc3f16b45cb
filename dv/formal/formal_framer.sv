// One frame per crossing proof

`include "msf_defs.vh"

module formal_framer #(
    parameter NUM_LAYERS = 4,
    parameter NUM_STRIPS = 256,
    parameter NUM_PORTS = 2,
    parameter NUM_SLOPES = 32,
    parameter NUM_BINS = 64,
    parameter NUM_SEGMENTS = 2,
    parameter LINK_W = 16,
    parameter SEG_W = 48
) (
    input                          clk,
    input                          rst,
    input [                  11:0] orbit_length,
    input [                  11:0] bcr_value,
    input                          bcr_load,
    input                          resync_load_early,
    input [              16*4-1:0] xing_epoch,
    input [                  15:0] xing_epoch_first,
    input                          s_fit_valid,
    input [                   7:0] s_fit_seq,
    input [                   2:0] s_fit_count,
    input [NUM_SEGMENTS*SEG_W-1:0] s_fit_segments,
    input [         NUM_PORTS-1:0] late_valid,
    input [       NUM_PORTS*8-1:0] late_seq,
    input                          queue_drop_valid,
    input [                   7:0] queue_drop_seq,
    input                          hb_ovf_valid,
    input [                   7:0] hb_ovf_seq,
    input                          cand_ovf_valid,
    input [                   7:0] cand_ovf_seq,
    input                          clu_valid,
    input [                   7:0] clu_seq,
    input [         NUM_PORTS+1:0] table_err_valid,
    input [   (NUM_PORTS+2)*8-1:0] table_err_seq,
    input                          cal_valid,
    input [                   7:0] cal_seq,
    input [                   7:0] watch
);

  localparam LAST_PHASE = 8;
  localparam FRAME_DELAY = 14;
  localparam DATA_WORDS = 8;

  wire [  3:0] phase;
  wire         xing_start;
  wire [  7:0] seq;
  wire [ 11:0] bcid;
  wire [  2:0] bcr_count;
  wire         init_busy;
  wire         init_busy_early;
  reg          resync_load;
  wire [  7:0] first_live;
  wire [127:0] history;
  wire [`MSF_VOTES_TIMER_W-1:0] timer_mismatch;
  wire         slot_missing_valid;
  wire [`MSF_VOTES_FRAMER_W-1:0] framer_mismatch;
  wire [ 15:0] m_link_data;

  msf_timer u_timer (
      .clk          (clk),
      .rst          (rst),
      .orbit_length (orbit_length),
      .bcr_value    (bcr_value),
      .bcr_load     (bcr_load),
      .resync_load  (resync_load),
      .phase        (phase),
      .xing_start   (xing_start),
      .seq          (seq),
      .bcid         (bcid),
      .bcr_count    (bcr_count),
      .init_busy    (init_busy),
      .init_busy_early(init_busy_early),
      .first_live   (first_live),
      .history      (history),
      .vote_mismatch_count(timer_mismatch)
  );

  msf_framer #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_STRIPS  (NUM_STRIPS),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_SLOPES  (NUM_SLOPES),
      .NUM_BINS    (NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W      (LINK_W)
  ) u_framer (
      .clk               (clk),
      .rst               (rst),
      .resync_load_early (resync_load_early),
      .phase             (phase),
      .xing_start        (xing_start),
      .seq               (seq),
      .bcid              (bcid),
      .init_busy_early   (init_busy_early),
      .xing_epoch        (xing_epoch),
      .xing_epoch_first  (xing_epoch_first),
      .s_fit_valid       (s_fit_valid),
      .s_fit_seq         (s_fit_seq),
      .s_fit_count       (s_fit_count),
      .s_fit_segments    (s_fit_segments),
      .late_valid        (late_valid),
      .late_seq          (late_seq),
      .queue_drop_valid  (queue_drop_valid),
      .queue_drop_seq    (queue_drop_seq),
      .hb_ovf_valid      (hb_ovf_valid),
      .hb_ovf_seq        (hb_ovf_seq),
      .cand_ovf_valid    (cand_ovf_valid),
      .cand_ovf_seq      (cand_ovf_seq),
      .clu_valid         (clu_valid),
      .clu_seq           (clu_seq),
      .table_err_valid   (table_err_valid),
      .table_err_seq     (table_err_seq),
      .cal_valid         (cal_valid),
      .cal_seq           (cal_seq),
      .slot_missing_valid(slot_missing_valid),
      .vote_mismatch_count(framer_mismatch),
      .m_link_data       (m_link_data)
  );

  function automatic [15:0] align_word(input [3:0] word);
    align_word = {4'h3, word, 8'hA5};
  endfunction

  // Register the resync announced one cycle ahead, as the decoder does
  always @(posedge clk) begin
    if (rst) begin
      resync_load <= 1'b0;
    end else begin
      resync_load <= resync_load_early;
    end
  end

  // Start from a timer whose copies agree and whose phase is in range, and
  // from framer copies of the initialization state and the resync that
  // equal their sources. Every other register of both units starts free.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (u_framer.init_busy_reg == init_busy);
      assume (u_framer.resync_load_reg == resync_load);
      assume (phase == LAST_PHASE || !resync_load);
    end
  end

  always @(*) begin
    if (!started) begin
      assume (u_timer.u_phase.u_copy_a.value_reg <= LAST_PHASE);
      assume (u_timer.u_phase.u_copy_a.value_reg == u_timer.u_phase.u_copy_b.value_reg);
      assume (u_timer.u_phase.u_copy_a.value_reg == u_timer.u_phase.u_copy_c.value_reg);
      assume (u_timer.u_xing_start.u_copy_a.value_reg == (u_timer.u_phase.u_copy_a.value_reg == 0));
      assume (u_timer.u_xing_start.u_copy_b.value_reg == (u_timer.u_phase.u_copy_a.value_reg == 0));
      assume (u_timer.u_xing_start.u_copy_c.value_reg == (u_timer.u_phase.u_copy_a.value_reg == 0));
      assume (u_timer.u_seq.u_copy_a.value_reg == u_timer.u_seq.u_copy_b.value_reg);
      assume (u_timer.u_seq.u_copy_a.value_reg == u_timer.u_seq.u_copy_c.value_reg);
    end
  end

  // Take the fast commands in the last phase only, as the decoder sends them
  always @(*) begin
    assume (phase == LAST_PHASE - 1 || !resync_load_early);
    assume (phase == LAST_PHASE || !bcr_load);
  end

  // Deliver fit results inside the fitter budget
  wire [7:0] fit_age = seq - s_fit_seq;

  always @(*) begin
    if (s_fit_valid) begin
      assume (fit_age >= 8'd11);
      assume (fit_age < 8'd13 || fit_age == 8'd13 && phase <= 4'd5);
      assume (s_fit_count <= NUM_SEGMENTS);
    end
  end

  // Check the crossing timing
  reg [3:0] last_phase_seen;
  reg [7:0] last_seq_seen;
  reg       timer_known = 1'b0;

  always @(posedge clk) begin
    timer_known     <= !rst;
    last_phase_seen <= phase;
    last_seq_seen   <= seq;
  end

  always @(*) begin
    if (started) begin
      assert (phase <= LAST_PHASE);
      assert (xing_start == (phase == 0));
    end
    if (timer_known) begin
      assert (phase == (last_phase_seen == LAST_PHASE ? 4'd0 : last_phase_seen + 4'd1));
      assert (seq == (last_phase_seen == LAST_PHASE ? last_seq_seen + 8'd1 : last_seq_seen));
    end
  end

  // Predict the alignment slots: crossings 0 to 77 after reset and R to R + 13 after a resync
  reg [3:0] align_left;
  reg       align_known = 1'b0;
  reg       slot_align;
  reg       slot_known = 1'b0;
  reg       build_seen = 1'b0;
  reg       slot_built = 1'b0;

  // Note the first build and the first slot built inside the trace

  always @(posedge clk) begin
    if (rst || phase == LAST_PHASE - 1) begin
      build_seen <= 1'b1;
    end
    if (rst) begin
      slot_built <= 1'b1;
    end else if (phase == LAST_PHASE) begin
      slot_built <= build_seen;
    end
  end

  // Count the alignment slots after a reset or a resync
  // The framer's own count is known only after one of them, because a free
  // start state can hold any count during initialization.
  always @(posedge clk) begin
    if (rst) begin
      align_known <= 1'b1;
      align_left  <= 4'd13;
      slot_known  <= 1'b1;
      slot_align  <= 1'b1;
    end else if (phase == LAST_PHASE) begin
      if (resync_load) begin
        align_known <= 1'b1;
        align_left  <= 4'd13;
      end else if (init_busy) begin
        align_left <= 4'd13;
      end else if (align_left != 4'd0) begin
        align_left <= align_left - 4'd1;
      end
      slot_known <= build_seen && (align_known || resync_load);
      slot_align <= resync_load || init_busy || align_left != 4'd0;
    end
  end

  // Keep the frame built for the slot and its CRC
  // The CRC is taken from a second copy of the design's CRC unit on the
  // frame register, because a solver cannot show two differently built CRC
  // networks equal in reasonable time. The receiver model checks the CRC
  // value itself in every top-level test, and so does a_frame_crc.
  wire [15:0] frame_crc;
  reg [DATA_WORDS*LINK_W-1:0] built_frame;
  reg [DATA_WORDS*LINK_W-1:0] slot_frame;
  reg [15:0] slot_crc;

  msf_crc16 #(
      .DATA_W(DATA_WORDS * LINK_W)
  ) u_frame_crc (
      .data(u_framer.frame_reg),
      .crc (frame_crc)
  );

  always @(posedge clk) begin
    if (phase == LAST_PHASE - 1) begin
      built_frame <= u_framer.frame_fields;
    end
    if (phase == LAST_PHASE) begin
      slot_frame <= u_framer.frame_reg;
      slot_crc   <= frame_crc;
    end
  end

  // Check that the frame is built once, in the phase before the last
  always @(*) begin
    if (build_seen && phase == LAST_PHASE && !rst) begin
      assert (u_framer.frame_reg == built_frame);
    end
  end

  // Check each slot: nine alignment words, or the nine words of one frame
  reg slot_header;

  always @(posedge clk) begin
    if (phase == 0) begin
      slot_header <= m_link_data[LINK_W-1];
    end
  end

  wire header_now = (phase == 0) ? m_link_data[LINK_W-1] : slot_header;

  always @(*) begin
    if (slot_built && !rst) begin
      if (!header_now) begin
        assert (m_link_data == align_word(phase));
      end else if (phase == LAST_PHASE) begin
        assert (m_link_data == slot_crc);
      end else begin
        assert (m_link_data == slot_frame[(DATA_WORDS-1-phase)*LINK_W+:LINK_W]);
      end
    end
  end

  // Check the predicted alignment slots
  always @(*) begin
    if (slot_known && slot_align && !rst) begin
      assert (!header_now);
    end
  end

  // Follow the fit results of one crossing chosen by the solver
  // The crossing is an input held steady. The proof starts with an empty fit
  // buffer, as after a reset or a resync, and with the crossing at most ten
  // crossings old, so every fit result it receives lies inside the trace.
  reg [7:0] watch_last;
  reg       watch_armed = 1'b0;
  reg [2:0] watch_count;

  always @(*) begin
    if (!started) begin
      assume (u_framer.u_fit_valid.u_copy_a.value_reg == 4'b0000);
      assume (u_framer.u_fit_valid.u_copy_b.value_reg == 4'b0000);
      assume (u_framer.u_fit_valid.u_copy_c.value_reg == 4'b0000);
    end
    if (started) begin
      assume (watch == watch_last);
    end
  end

  always @(posedge clk) begin
    watch_last <= watch;
  end

  always @(posedge clk) begin
    if (rst || resync_load) begin
      watch_armed <= 1'b0;
    end else begin
      if (!started) begin
        watch_armed <= (seq - watch) <= 8'd10;
        watch_count <= 3'd0;
      end
      if (xing_start && seq == watch) begin
        watch_armed <= 1'b1;
        watch_count <= 3'd0;
      end
      if (s_fit_valid && s_fit_seq == watch) begin
        watch_count <= s_fit_count;
      end
    end
  end

  // Check that the frame built for crossing watch carries the segment count of its fit result
  // The frame register is checked in the last phase of crossing watch + 13,
  // and the slot checks above carry it word for word onto the link.
  wire watch_built = watch_armed && build_seen && phase == LAST_PHASE &&
      seq == watch + FRAME_DELAY - 8'd1;

  always @(*) begin
    if (watch_built && !rst) begin
      assert (u_framer.frame_reg[113:112] == watch_count[1:0]);
    end
  end

  // Helper invariants for the induction
  // Each one is proved along with the checks above. They tie the frame and
  // alignment state of the framer to the slots predicted here, and every
  // stored fit result to a crossing still waiting for its frame.
  wire [7:0] watch_age = seq - watch;
  wire [1:0] watch_entry = watch[1:0];
  wire [7:0] entry_age[0:3];
  wire watch_found = u_framer.fit_valid[watch_entry] &&
      u_framer.fit_seq[watch_entry*8+:8] == watch;
  integer entry;

  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_entry_age
      assign entry_age[index] = seq - u_framer.fit_seq[index*8+:8];
    end
  endgenerate

  always @(*) begin
    if (started && !rst) begin
      assert (!slot_built || build_seen);
      assert (!slot_known || build_seen);
      if (build_seen) begin
        assert (u_framer.frame_reg == built_frame);
      end
      if (slot_built && slot_header && phase != 4'd0 && phase != LAST_PHASE) begin
        assert (slot_frame == u_framer.frame_reg);
        assert (slot_crc == u_framer.crc_reg);
      end
      if (slot_built && phase != 4'd0 && phase != LAST_PHASE) begin
        assert (slot_header == !u_framer.slot_align);
      end
      if (slot_known && phase != LAST_PHASE) begin
        assert (slot_align == u_framer.slot_align);
      end
      if (align_known && init_busy) begin
        assert (align_left == 4'd13);
        assert (u_framer.align_count == 4'd14);
        assert (u_framer.slot_align);
      end
      if (align_known && !init_busy) begin
        if (phase == 4'd0) begin
          assert (u_framer.align_count == align_left + 4'd1 ||
                  (u_framer.align_count == 4'd0 && align_left == 4'd0));
        end else begin
          assert (u_framer.align_count == align_left);
        end
        if (phase == LAST_PHASE) begin
          assert (u_framer.slot_align == (align_left != 4'd0));
        end
      end
      for (entry = 0; entry < 4; entry = entry + 1) begin
        if (u_framer.fit_valid[entry]) begin
          assert (u_framer.fit_seq[entry*8+:2] == entry[1:0]);
          assert (entry_age[entry] >= 8'd11 && entry_age[entry] <= 8'd13);
          assert (!(entry_age[entry] == 8'd13 && phase == LAST_PHASE));
        end
      end
      if (watch_armed && watch_age <= 8'd13 && !(watch_age == 8'd0 && phase == 4'd0) &&
          !(watch_age == 8'd13 && phase == LAST_PHASE)) begin
        assert (watch_found ? u_framer.fit_count_mem[watch_entry] == watch_count :
                              watch_count == 3'd0);
      end
    end
  end

endmodule
