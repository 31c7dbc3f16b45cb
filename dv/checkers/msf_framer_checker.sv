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
    .seq(seq),
    .init_busy(init_busy),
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
    .m_link_data(m_link_data)
);
