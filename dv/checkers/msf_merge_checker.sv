// Merge checker

`include "msf_defs.vh"

module msf_merge_checker #(
    parameter NUM_PORTS = 4
) (
    input                    clk,
    input                    rst,
    input                    resync_load,
    input [   NUM_PORTS-1:0] head_valid,
    input [   NUM_PORTS-1:0] head_pop,
    input [`MSF_PHASE_W-1:0] phase,
    input [             7:0] seq,
    input [             7:0] first_live,
    input                    init_busy,
    input                    vote_stall,
    input                    m_clu_valid,
    input [             7:0] m_clu_seq,
    input                    m_close_valid,
    input [             7:0] m_close_seq,
    input [             7:0] closed_through,
    input                    queue_drop_valid,
    input [             7:0] queue_drop_seq,
    input                    forced_close_valid,
    input [   NUM_PORTS-1:0] pend_valid,
    input [   NUM_PORTS-1:0] drained,
    input [ NUM_PORTS*8-1:0] pend_seq,
    input [   NUM_PORTS-1:0] eligible,
    input [   NUM_PORTS-1:0] stale_marker,
    input [   NUM_PORTS-1:0] parity_bad,
    input                    grant_found,
    input                    deadline,
    input [             7:0] deadline_seq
);

  localparam DEADLINE_XINGS = 10;

  reg           close_seen_reg;
  reg     [7:0] close_last_reg;
  wire    [7:0] close_step;
  wire    [7:0] cluster_distance;
  wire    [7:0] drop_distance;
  wire    [7:0] deadline_distance;
  wire    [7:0] deadline_early;
  wire    [7:0] early_distance;
  wire          deadline_expected;
  reg           pend_error;
  reg     [7:0] pend_distance;
  integer       port;
  bit           held_given;
  int           held_crossing;
  bit           held_open;
  bit           held_open_reg;
  bit           held_done;

  // Take the crossing whose close a test holds back
  initial begin
    held_given = $value$plusargs("merge_deadline_held=%d", held_crossing);
    held_done = 1'b0;
    held_open_reg = 1'b0;
    if (held_given) $display("merge checker: deadline of crossing %0d waived", held_crossing);
  end

  // Waive the deadline while the held crossing is the oldest open one
  // Crossings behind it cannot close before it, so they are covered too. The
  // waiver ends for good once the crossing closes or is discarded, so a later
  // crossing with the same 8-bit number is checked.
  assign held_open = held_given && !held_done && (closed_through == 8'(held_crossing - 1));

  always @(posedge clk) begin
    held_open_reg <= held_open;
    if (held_open_reg && !held_open) begin
      held_done <= 1'b1;
    end
  end

  assign close_step = m_close_seq - close_last_reg;
  assign cluster_distance = m_clu_seq - closed_through;
  assign drop_distance = queue_drop_seq - closed_through;
  assign deadline_distance = (seq - DEADLINE_XINGS[7:0]) - closed_through;
  assign deadline_early = seq - (DEADLINE_XINGS[7:0] - 8'd1);
  assign early_distance = deadline_early - closed_through;
  assign deadline_expected = (phase == `MSF_LAST_PHASE) && !init_busy && !early_distance[7] &&
      (early_distance != 8'd0);

  // After a resync the next close is again the first live crossing
  always @(posedge clk) begin
    if (rst || resync_load) begin
      close_seen_reg <= 1'b0;
      close_last_reg <= 8'd0;
    end else if (m_close_valid) begin
      close_seen_reg <= 1'b1;
      close_last_reg <= m_close_seq;
    end
  end

  always @* begin
    pend_error = 1'b0;
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      pend_distance = pend_seq[port*8+:8] - closed_through;
      if (pend_valid[port] && (pend_distance[7] || (pend_distance == 8'd0))) begin
        pend_error = 1'b1;
      end
    end
  end

  // Pop only a valid head
  assert property (@(posedge clk) disable iff (rst) (head_pop & ~head_valid) == '0)
  else $error("merge: pop of an empty port %b %b", head_pop, head_valid);

  // The first close after reset is the first live crossing
  assert property (@(posedge clk) disable iff (rst)
      m_close_valid && !close_seen_reg |-> m_close_seq == first_live)
  else $error("merge: first close %0d, first live %0d", m_close_seq, first_live);

  // Closes come in order, one per crossing
  assert property (@(posedge clk) disable iff (rst)
      m_close_valid && close_seen_reg |-> close_step == 8'd1)
  else $error("merge: close %0d after %0d", m_close_seq, close_last_reg);

  assert property (@(posedge clk) disable iff (rst) m_close_valid |-> closed_through == m_close_seq)
  else $error("merge: closed-through %0d with close %0d", closed_through, m_close_seq);

  // No cluster of a closed crossing
  assert property (@(posedge clk) disable iff (rst)
      m_clu_valid |-> !cluster_distance[7] && (cluster_distance != 8'd0))
  else $error("merge: cluster of %0d after its close", m_clu_seq);

  // Drops belong to closed crossings
  assert property (@(posedge clk) disable iff (rst)
      queue_drop_valid |->
      (drop_distance[7] || (drop_distance == 8'd0)))
  else $error("merge: drop of open crossing %0d", queue_drop_seq);

  // A stall leaves the next output without a cluster
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      vote_stall
  ) |-> !m_clu_valid)
  else $error("merge: cluster issued after a stall");

  // Match the deadline registered a phase early with the current seq and phase
  assert property (@(posedge clk) disable iff (rst)
      (deadline == deadline_expected) && (!deadline || (deadline_seq == deadline_early)))
  else $error("merge: deadline %b of %0d, expected %b of %0d", deadline, deadline_seq,
              deadline_expected, deadline_early);

  // Close every crossing by its deadline
  a_close_deadline :
  assert property (@(posedge clk) disable iff (rst || held_open)
      (phase == 0) && !init_busy |-> deadline_distance[7] || (deadline_distance == 8'd0))
  else $error("merge: deadline missed");

  // A normal close follows a cycle in which every port held or drained a marker
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && m_close_valid && !forced_close_valid |-> $past(
      &(pend_valid | drained)
  ))
  else $error("merge: normal close of %0d without a marker of every port", m_close_seq);

  assert property (@(posedge clk) disable iff (rst) forced_close_valid |-> m_close_valid)
  else $error("merge: forced close without a close");

  // Pending markers belong to open crossings
  assert property (@(posedge clk) disable iff (rst) !pend_error)
  else $error("merge: pending marker of a closed crossing");

  // A resync closes everything before the next crossing and sends nothing of it
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      resync_load && !init_busy
  ) |-> (closed_through == $past(
      seq
  )) && (pend_valid == '0) && !m_clu_valid && !m_close_valid && !queue_drop_valid)
  else $error("merge: state of discarded crossings left after a resync");

  // Stale markers leave at once and the grant is work conserving
  assert property (@(posedge clk) disable iff (rst) (stale_marker & ~head_pop) == '0)
  else $error("merge: stale marker kept");

  assert property (@(posedge clk) disable iff (rst) (|eligible) |-> grant_found)
  else $error("merge: eligible cluster not granted");

  // DR-21: every head that fails its parity check leaves in the cycle it is found
  assert property (@(posedge clk) disable iff (rst) (parity_bad & ~head_pop) == '0)
  else $error("merge: head with bad parity kept %b", parity_bad);

endmodule

bind msf_merge msf_merge_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_merge_checker (
    .clk               (clk),
    .rst               (rst),
    .resync_load       (resync_load_reg),
    .head_valid        (head_valid),
    .head_pop          (head_pop),
    .phase             (phase),
    .seq               (seq),
    .first_live        (first_live),
    .init_busy         (init_busy_reg),
    .vote_stall        (vote_stall),
    .m_clu_valid       (m_clu_valid),
    .m_clu_seq         (m_clu_seq),
    .m_close_valid     (m_close_valid),
    .m_close_seq       (m_close_seq),
    .closed_through    (closed_through),
    .queue_drop_valid  (queue_drop_valid),
    .queue_drop_seq    (queue_drop_seq),
    .forced_close_valid(forced_close_valid),
    .pend_valid        (pend_valid_reg),
    .drained           (drained_reg),
    .pend_seq          (pend_seq_reg),
    .eligible          (eligible),
    .stale_marker      (stale_marker),
    .parity_bad        (parity_bad),
    .grant_found       (grant_found),
    .deadline          (deadline),
    .deadline_seq      (deadline_seq)
);
