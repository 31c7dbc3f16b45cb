// Fitter checker

`include "msf_defs.vh"

module msf_fitter_checker #(
    parameter NUM_SEGMENTS = 4,
    parameter SEG_W        = 56
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          resync_load,
    input logic [      `MSF_PHASE_W-1:0] phase,
    input logic [        `MSF_SEQ_W-1:0] seq,
    input logic [        `MSF_SEQ_W-1:0] closed_through,
    input logic [        `MSF_SEQ_W-1:0] cand_rd_seq,
    input logic [        `MSF_SEQ_W-1:0] hb_rd_seq,
    input logic [      NUM_SEGMENTS-1:0] cand_valid,
    input logic                          coef_rd_valid,
    input logic [  `MSF_SEG_COUNT_W-1:0] queue_left,
    input logic                          give,
    input logic                          m_fit_valid,
    input logic [        `MSF_SEQ_W-1:0] m_fit_seq,
    input logic [  `MSF_SEG_COUNT_W-1:0] m_fit_count,
    input logic [NUM_SEGMENTS*SEG_W-1:0] m_fit_segments
);

  localparam logic [`MSF_PHASE_W-1:0] CAND_PHASE = `MSF_FIT_RD_PHASE + 1;
  localparam logic [`MSF_SEQ_W-1:0] RESULT_XINGS = `MSF_CYC_FIT / `MSF_XING_CYCLES;
  localparam logic [`MSF_PHASE_W-1:0] RESULT_PHASE = `MSF_PHASE_W'(`MSF_CYC_FIT % `MSF_XING_CYCLES);
  localparam int XING_CYCLES = `MSF_XING_CYCLES;

  // Track the cycle after reset and the previous read
  logic after_rst_reg;
  logic [`MSF_SEQ_W-1:0] last_rd_seq_reg;
  logic [`MSF_SEQ_W-1:0] last_fit_seq_reg;

  always_ff @(posedge clk) begin
    after_rst_reg   <= rst;
    last_rd_seq_reg <= cand_rd_seq;
    if (m_fit_valid) begin
      last_fit_seq_reg <= m_fit_seq;
    end
  end

  // Note whether each crossing had closed when its candidates were read
  logic closed_at_read[256];
  logic [`MSF_SEQ_W-1:0] read_close_distance;

  assign read_close_distance = closed_through - cand_rd_seq;

  always_ff @(posedge clk) begin
    if (phase == CAND_PHASE) begin
      closed_at_read[cand_rd_seq] <= !read_close_distance[`MSF_SEQ_W-1];
    end
  end

  // Read address
  a_same_read :
  assert property (@(posedge clk) disable iff (rst) cand_rd_seq == hb_rd_seq);

  a_read_held :
  assert property (@(posedge clk) disable iff (rst || after_rst_reg)
      cand_rd_seq != last_rd_seq_reg |-> phase == `MSF_FIT_RD_PHASE);

  a_cand_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      phase == CAND_PHASE |-> (cand_valid & (cand_valid + 1'b1)) == '0);

  // Issue queue and coefficient reads
  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) int'(queue_left) < NUM_SEGMENTS);

  a_coef_schedule :
  assert property (@(posedge clk) disable iff (rst)
      coef_rd_valid |-> (int'(phase) + 1) % XING_CYCLES < NUM_SEGMENTS);

  // Result timing and order
  a_result_deadline :
  assert property (@(posedge clk) disable iff (rst)
      m_fit_valid |-> `MSF_SEQ_W'(seq - m_fit_seq) == RESULT_XINGS && phase <= RESULT_PHASE);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (rst) m_fit_valid |=> !m_fit_valid);

  a_result_every_crossing :
  assert property (@(posedge clk) disable iff (rst || resync_load)
      m_fit_valid && closed_at_read[`MSF_SEQ_W'(m_fit_seq + 1'b1)] |->
      ##XING_CYCLES m_fit_valid && m_fit_seq == last_fit_seq_reg + 1'b1);

  // A crossing still open at its candidate read has no result
  a_result_closed :
  assert property (@(posedge clk) disable iff (rst) m_fit_valid |-> closed_at_read[m_fit_seq]);

  // Every segment reaches the result of its own crossing
  a_give_before_out :
  assert property (@(posedge clk) disable iff (rst) give |-> int'(phase) < int'(RESULT_PHASE));

  a_resync_phase :
  assert property (@(posedge clk) disable iff (rst) resync_load |-> phase == `MSF_LAST_PHASE);

  // Result contents
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) m_fit_valid |-> int'(m_fit_count) <= NUM_SEGMENTS);

  a_unused_zero :
  assert property (@(posedge clk) disable iff (rst)
      m_fit_valid |-> (m_fit_segments >> (m_fit_count * SEG_W)) == '0);

endmodule

bind msf_fitter msf_fitter_checker #(
    .NUM_SEGMENTS(NUM_SEGMENTS),
    .SEG_W       (SEG_W)
) u_fitter_checker (
    .clk           (clk),
    .rst           (rst),
    .resync_load   (resync_load_reg),
    .phase         (phase),
    .seq           (seq),
    .closed_through(closed_through),
    .cand_rd_seq   (cand_rd_seq),
    .hb_rd_seq     (hb_rd_seq),
    .cand_valid    (cand_valid),
    .coef_rd_valid (coef_rd_valid),
    .queue_left    (queue_left),
    .give          (give),
    .m_fit_valid   (m_fit_valid),
    .m_fit_seq     (m_fit_seq),
    .m_fit_count   (m_fit_count),
    .m_fit_segments(m_fit_segments)
);
