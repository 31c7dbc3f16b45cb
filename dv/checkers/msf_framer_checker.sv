// Uplink framer checker

`include "msf_defs.vh"

module msf_framer_checker #(
    parameter NUM_PORTS = 4,
    parameter NUM_SEGMENTS = 4,
    parameter LINK_W = 32,
    parameter FIT_SLOTS = 4
) (
    input                                clk,
    input                                rst,
    input [            `MSF_PHASE_W-1:0] phase,
    input                                xing_start,
    input [              `MSF_SEQ_W-1:0] seq,
    input                                init_busy,
    input                                s_fit_valid,
    input [              `MSF_SEQ_W-1:0] s_fit_seq,
    input [        `MSF_SEG_COUNT_W-1:0] s_fit_count,
    input [               FIT_SLOTS-1:0] fit_valid,
    input [               NUM_PORTS-1:0] late_valid,
    input [    NUM_PORTS*`MSF_SEQ_W-1:0] late_seq,
    input                                queue_drop_valid,
    input [              `MSF_SEQ_W-1:0] queue_drop_seq,
    input                                hb_ovf_valid,
    input [              `MSF_SEQ_W-1:0] hb_ovf_seq,
    input                                cand_ovf_valid,
    input [              `MSF_SEQ_W-1:0] cand_ovf_seq,
    input                                clu_valid,
    input [              `MSF_SEQ_W-1:0] clu_seq,
    input [               NUM_PORTS+1:0] table_err_valid,
    input [(NUM_PORTS+2)*`MSF_SEQ_W-1:0] table_err_seq,
    input                                cal_valid,
    input [              `MSF_SEQ_W-1:0] cal_seq,
    input                                slot_missing_valid,
    input [                  LINK_W-1:0] m_link_data
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam EVENT_AGE_MAX = `MSF_FRAME_DELAY - 1;

  function automatic logic [SEQ_W-1:0] age(input logic [SEQ_W-1:0] event_seq);
    return seq - event_seq;
  endfunction

  function automatic logic [LINK_W-1:0] align_word(input logic [3:0] word);
    if (LINK_W == 32) begin
      return LINK_W'({`MSF_ALIGN_L_HI, word, `MSF_ALIGN_L_LO});
    end
    return LINK_W'({`MSF_ALIGN_S_HI, word, `MSF_ALIGN_S_LO});
  endfunction

  // Word 0 of every slot is a header or an alignment word
  a_slot_start :
  assert property (@(posedge clk) disable iff (rst)
    phase == 0 |-> m_link_data[LINK_W-1] || m_link_data == align_word(
      4'd0
  ));

  // Keep the words of the slot in progress
  logic [LINK_W-1:0] slot_word[0:`MSF_FRAME_WORDS-1];
  logic slot_started;
  logic slot_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_started <= 1'b0;
    end else begin
      slot_word[phase] <= m_link_data;
      if (phase == 0) begin
        slot_started <= 1'b1;
        slot_data <= m_link_data[LINK_W-1];
      end
    end
  end

  wire data_now = (phase == 0) ? m_link_data[LINK_W-1] : slot_data;

  // A slot that starts with an alignment word is a whole alignment frame
  a_align_slot :
  assert property (@(posedge clk) disable iff (rst)
    (phase == 0 || slot_started) && !data_now |-> m_link_data == align_word(
      phase
  ))
  else $error("framer: word %h in phase %0d of an alignment slot", m_link_data, phase);

  // Compute the CRC of the slot's frame, status included in the large build
  function automatic logic [15:0] crc_step(input logic [15:0] state, input logic data_bit);
    return {state[14:0], 1'b0} ^ ((state[15] ^ data_bit) ? 16'h1021 : 16'h0000);
  endfunction

  logic [15:0] slot_crc;

  always_comb begin
    slot_crc = 16'hFFFF;
    for (int word = 0; word < `MSF_FRAME_WORDS - 1; word++) begin
      for (int bit_index = LINK_W - 1; bit_index >= 0; bit_index--) begin
        slot_crc = crc_step(slot_crc, slot_word[word][bit_index]);
      end
    end
    for (int bit_index = LINK_W - 1; bit_index >= 16; bit_index--) begin
      slot_crc = crc_step(slot_crc, m_link_data[bit_index]);
    end
  end

  // A data slot is one frame: a header in phase 0 and the CRC of its words in phase 8
  a_frame_crc :
  assert property (@(posedge clk) disable iff (rst)
    slot_started && data_now && phase == `MSF_LAST_PHASE |-> m_link_data[15:0] == slot_crc)
  else $error("framer: CRC %h, expected %h", m_link_data[15:0], slot_crc);

  // Record the fit result of every crossing
  logic                        fit_seen      [256];
  logic [`MSF_SEG_COUNT_W-1:0] fit_seen_count[256];

  always_ff @(posedge clk) begin
    if (xing_start) begin
      fit_seen[seq] <= 1'b0;
    end
    if (s_fit_valid) begin
      fit_seen[s_fit_seq] <= 1'b1;
      fit_seen_count[s_fit_seq] <= s_fit_count;
    end
  end

  wire [SEQ_W-1:0] slot_seq = seq - SEQ_W'(`MSF_FRAME_DELAY);
  wire [`MSF_SEG_COUNT_W-1:0] header_count = (LINK_W == 32) ? m_link_data[13:11] :
      {1'b0, m_link_data[1:0]};
  wire [`MSF_SEG_COUNT_W-1:0] expected_count = fit_seen[slot_seq] ? fit_seen_count[slot_seq] : '0;

  // The frame of crossing n carries the fit result of n and no other
  a_frame_fit :
  assert property (@(posedge clk) disable iff (rst)
    phase == 0 && m_link_data[LINK_W-1] && !slot_missing_valid |-> header_count == expected_count)
  else
    $error(
        "framer: frame of %0d with %0d segments, fit result had %0d",
        slot_seq,
        header_count,
        expected_count
    );

  a_missing_empty :
  assert property (@(posedge clk) disable iff (rst)
    phase == 0 && slot_missing_valid |-> m_link_data[LINK_W-1] && header_count == '0)
  else $error("framer: frame of %0d sent as missing with %0d segments", slot_seq, header_count);

  a_init_align :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> m_link_data == align_word(phase));

  // Fit results arrive inside their budget and never overwrite a waiting one
  a_fit_budget :
  assert property (@(posedge clk) disable iff (rst) s_fit_valid |-> age(
      s_fit_seq
  ) >= `MSF_FIT_XING_DELAY && (age(
      s_fit_seq
  ) < EVENT_AGE_MAX || age(
      s_fit_seq
  ) == EVENT_AGE_MAX && phase <= `MSF_CYC_FIT - EVENT_AGE_MAX * `MSF_XING_CYCLES));

  a_fit_count :
  assert property (@(posedge clk) disable iff (rst) s_fit_valid |-> s_fit_count <= NUM_SEGMENTS);

  a_fit_free :
  assert property (@(posedge clk) disable iff (rst) s_fit_valid |-> !fit_valid[s_fit_seq[$clog2(
      FIT_SLOTS
  )-1:0]]);

  // Every event belongs to a frame still to be built
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port++) begin : g_late
      a_late_window :
      assert property (@(posedge clk) disable iff (rst) late_valid[port] |-> age(
          late_seq[port*SEQ_W+:SEQ_W]
      ) <= EVENT_AGE_MAX);
    end
  endgenerate

  a_hitbuf_window :
  assert property (@(posedge clk) disable iff (rst) hb_ovf_valid |-> age(
      hb_ovf_seq
  ) <= EVENT_AGE_MAX);

  a_cand_window :
  assert property (@(posedge clk) disable iff (rst) cand_ovf_valid |-> age(
      cand_ovf_seq
  ) <= EVENT_AGE_MAX);

  a_cluster_window :
  assert property (@(posedge clk) disable iff (rst) clu_valid |-> age(clu_seq) <= EVENT_AGE_MAX);

  genvar source;
  generate
    for (source = 0; source < NUM_PORTS + 2; source++) begin : g_table
      a_table_window :
      assert property (@(posedge clk) disable iff (rst) table_err_valid[source] |-> age(
          table_err_seq[source*SEQ_W+:SEQ_W]
      ) <= EVENT_AGE_MAX);
    end
  endgenerate

  a_cal_window :
  assert property (@(posedge clk) disable iff (rst) cal_valid |-> age(cal_seq) <= EVENT_AGE_MAX);

endmodule

bind msf_framer msf_framer_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_SEGMENTS(NUM_SEGMENTS),
    .LINK_W(LINK_W)
) u_framer_checker (
    .clk(clk),
    .rst(rst),
    .phase(phase),
    .xing_start(xing_start),
    .seq(seq),
    .init_busy(init_busy_reg),
    .s_fit_valid(s_fit_valid),
    .s_fit_seq(s_fit_seq),
    .s_fit_count(s_fit_count),
    .fit_valid(fit_valid),
    .late_valid(late_valid),
    .late_seq(late_seq),
    .queue_drop_valid(queue_drop_valid),
    .queue_drop_seq(queue_drop_seq),
    .hb_ovf_valid(hb_ovf_valid),
    .hb_ovf_seq(hb_ovf_seq),
    .cand_ovf_valid(cand_ovf_valid),
    .cand_ovf_seq(cand_ovf_seq),
    .clu_valid(clu_valid),
    .clu_seq(clu_seq),
    .table_err_valid(table_err_valid),
    .table_err_seq(table_err_seq),
    .cal_valid(cal_valid),
    .cal_seq(cal_seq),
    .slot_missing_valid(slot_missing_valid),
    .m_link_data(m_link_data)
);
