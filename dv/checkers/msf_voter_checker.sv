// Voter checker

module msf_voter_checker #(
    parameter NUM_SLOPES = 64,
    parameter BIN_W = 7,
    parameter NUM_GROUPS = (NUM_SLOPES + 7) / 8
) (
    input                        clk,
    input                        rst,
    input                        init_busy,
    input                        init_busy_early,
    input                        resync_load,
    input                        resync_load_early,
    input [           BIN_W-1:0] visit_addr,
    input [      NUM_GROUPS-1:0] group_op_init,
    input [      NUM_GROUPS-1:0] group_op_vote,
    input [      NUM_GROUPS-1:0] group_op_sweep,
    input [      NUM_GROUPS-1:0] group_flush,
    input [NUM_GROUPS*BIN_W-1:0] group_visit_addr,
    input [                 7:0] seq,
    input                        s_clu_valid,
    input [                 7:0] s_clu_seq,
    input                        s_close_valid,
    input [                 7:0] s_close_seq,
    input                        vote_stall,
    input [      NUM_SLOPES-1:0] m_offer_valid,
    input [                 7:0] m_offer_seq,
    input                        m_close_valid,
    input [                 7:0] m_close_seq,
    input [                 6:0] credit,
    input [                 7:0] closed_through,
    input                        op_sweep
);

  // Offers and closes leave four cycles after the merge output register
  localparam LATENCY = 4;
  localparam CREDIT_MAX = 64;

  reg     [LATENCY:1] clu_pipe_valid;
  reg     [      7:0] clu_pipe_seq                              [1:LATENCY];
  reg     [LATENCY:1] close_pipe_valid;
  reg     [      7:0] close_pipe_seq                            [1:LATENCY];
  integer             stage;

  wire    [      7:0] clu_step = s_clu_seq - closed_through;
  wire    [      7:0] close_step = s_close_seq - closed_through;

  // Follow clusters and closes through the pipeline. A resync drops all of them.
  always @(posedge clk) begin
    if (rst || resync_load) begin
      clu_pipe_valid   <= '0;
      close_pipe_valid <= '0;
    end else begin
      clu_pipe_valid   <= {clu_pipe_valid[LATENCY-1:1], s_clu_valid && !init_busy};
      close_pipe_valid <= {close_pipe_valid[LATENCY-1:1], s_close_valid && !init_busy};
    end
    clu_pipe_seq[1]   <= s_clu_seq;
    close_pipe_seq[1] <= s_close_seq;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      clu_pipe_seq[stage]   <= clu_pipe_seq[stage-1];
      close_pipe_seq[stage] <= close_pipe_seq[stage-1];
    end
  end

  // Sweep credit
  assert property (@(posedge clk) disable iff (rst) credit <= CREDIT_MAX)
  else $error("voter: sweep credit %0d above the limit", credit);

  // The sweep takes a vote cycle only at the hard limit
  assert property (@(posedge clk) disable iff (rst) vote_stall |-> credit == CREDIT_MAX)
  else $error("voter: stall at credit %0d", credit);

  assert property (@(posedge clk) disable iff (rst) op_sweep |-> !s_clu_valid)
  else $error("voter: sweep in a cluster cycle");

  assert property (@(posedge clk) disable iff (rst) vote_stall && !init_busy |=> op_sweep)
  else $error("voter: stalled cycle not swept");

  // DR-3: a cluster is held back by the sweep only while the credit is at its limit
  assert property (@(posedge clk) disable iff (rst) vote_stall && !init_busy |=> credit == CREDIT_MAX)
  else $error("voter: vote cycle taken by the sweep at credit %0d", credit);

  // A resync closes every crossing before the next one
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      resync_load && !init_busy
  ) |-> closed_through == $past(
      seq
  ) && !m_close_valid && (m_offer_valid == '0))
  else $error("voter: crossings before the resync still open");

  // The merge honours the stall
  assert property (@(posedge clk) disable iff (rst) vote_stall |=> !s_clu_valid)
  else $error("voter: cluster in a stalled cycle");

  // No traffic during initialization
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !s_clu_valid && !s_close_valid)
  else $error("voter: traffic during initialization");

  // Clusters never reach the bank of a crossing still open
  assert property (@(posedge clk) disable iff (rst || init_busy)
      s_clu_valid |-> (clu_step >= 8'd1) && (clu_step <= 8'd8))
  else $error("voter: cluster of %0d with closed-through %0d", s_clu_seq, closed_through);

  // Closes arrive in order
  assert property (@(posedge clk) disable iff (rst || init_busy)
      s_close_valid |-> close_step == 8'd1)
  else $error("voter: close of %0d after %0d", s_close_seq, closed_through);

  assert property (@(posedge clk) disable iff (rst)
      s_clu_valid && s_close_valid |-> s_clu_seq != s_close_seq)
  else $error("voter: cluster of %0d with its own close", s_clu_seq);

  // Offers and closes at the fixed latency
  assert property (@(posedge clk) disable iff (rst) m_close_valid == close_pipe_valid[LATENCY])
  else $error("voter: close out of step");

  assert property (@(posedge clk) disable iff (rst)
      m_close_valid |-> m_close_seq == close_pipe_seq[LATENCY])
  else $error("voter: close of %0d for %0d", m_close_seq, close_pipe_seq[LATENCY]);

  assert property (@(posedge clk) disable iff (rst)
      (|m_offer_valid) |-> clu_pipe_valid[LATENCY] && (m_offer_seq == clu_pipe_seq[LATENCY]))
  else $error("voter: offer of %0d without its cluster", m_offer_seq);

  // Every offer of a crossing leaves before its close
  assert property (@(posedge clk) disable iff (rst)
      (|m_offer_valid) && m_close_valid |-> m_offer_seq != m_close_seq)
  else $error("voter: offer of %0d with its close", m_offer_seq);

  // The copies follow the announcements one cycle ahead
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> init_busy == $past(init_busy_early))
  else $error("voter: initialization copy differs from the timer");

  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> resync_load == $past(
      resync_load_early
  ))
  else $error("voter: resync copy differs from its sources");

  // The sweep decided a cycle ahead and the operations of every lane group
  // are those of the central registers
  assert property (@(posedge clk) disable iff (rst)
      op_sweep == (!init_busy && !s_clu_valid && !vote_stall && (credit != 0)))
  else $error("voter: sweep decision %0b differs", op_sweep);

  assert property (@(posedge clk) disable iff (rst)
      group_op_init == {NUM_GROUPS{init_busy}} &&
      group_op_vote == {NUM_GROUPS{!init_busy && !resync_load && s_clu_valid}} &&
      group_op_sweep == {NUM_GROUPS{op_sweep}} &&
      group_flush == {NUM_GROUPS{resync_load}} &&
      group_visit_addr == {NUM_GROUPS{visit_addr}})
  else $error("voter: lane group controls differ from the central registers");

  // Coverage
  cover property (@(posedge clk) disable iff (rst) vote_stall);
  cover property (@(posedge clk) disable iff (rst) (|m_offer_valid) && m_close_valid);

endmodule

bind msf_voter msf_voter_checker #(
    .NUM_SLOPES(NUM_SLOPES),
    .BIN_W(BIN_W)
) u_voter_checker (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy_reg),
    .init_busy_early(init_busy_early),
    .resync_load(resync_load_reg),
    .resync_load_early(resync_load_early),
    .visit_addr(visit_addr_reg),
    .group_op_init(group_op_init),
    .group_op_vote(group_op_vote),
    .group_op_sweep(group_op_sweep),
    .group_flush(group_flush),
    .group_visit_addr(group_visit_addr),
    .seq(seq),
    .s_clu_valid(s_clu_valid),
    .s_clu_seq(s_clu_seq),
    .s_close_valid(s_close_valid),
    .s_close_seq(s_close_seq),
    .vote_stall(vote_stall),
    .m_offer_valid(m_offer_valid),
    .m_offer_seq(m_offer_seq),
    .m_close_valid(m_close_valid),
    .m_close_seq(m_close_seq),
    .credit(credit_reg),
    .closed_through(closed_through_reg),
    .op_sweep(op_sweep)
);
