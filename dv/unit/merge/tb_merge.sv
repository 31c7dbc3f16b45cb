// Merge unit testbench

`include "msf_defs.vh"

module tb_merge #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS  = 4
);

  localparam LAYER_W = $clog2(NUM_LAYERS);
  localparam STRIP_W = $clog2(NUM_STRIPS);
  localparam CENT_W = STRIP_W + 3;
  localparam ENTRY_W = `MSF_ENTRY_W(CENT_W);
  localparam P = NUM_PORTS;

  // Schedule
  localparam XING_CYCLES = `MSF_XING_CYCLES;
  localparam FIRST_LIVE = `MSF_INIT_XINGS;
  localparam WINDOW_CLOSE = `MSF_CYC_CLOSE;
  localparam DEADLINE = `MSF_CYC_DEADLINE;
  localparam DEADLINE_XINGS = DEADLINE / XING_CYCLES;
  localparam MAX_LATENESS = `MSF_MAX_LATENESS;
  localparam CLUSTER_SPAN = 8;
  localparam QUEUE_DEPTH = `MSF_FIFO_DEPTH;
  localparam QUEUE_FILL_LIMIT = QUEUE_DEPTH - 4;
  localparam MAX_MESSAGES = 30;
  localparam CYCLE_LIMIT = 100000;

  // Entry fields
  localparam LAYER_BIT = `MSF_ENTRY_LAYER_BIT(CENT_W);
  localparam BANK_BIT = `MSF_ENTRY_BANK_BIT(CENT_W);
  localparam SEQ_LSB = `MSF_ENTRY_SEQ_LSB(CENT_W);
  localparam MARKER_BIT = `MSF_ENTRY_MARKER_BIT(CENT_W);
  localparam PARITY_BIT = `MSF_ENTRY_PARITY_BIT(CENT_W);

  // Voted output register of the merge
  localparam OUTPUT_W = 4 + 3 * 8 + 1 + LAYER_W + CENT_W + `MSF_CNT_INC_W;

  // Entry outcomes
  localparam int QUEUED = 0;
  localparam int ISSUED = 1;
  localparam int QUEUE_DROPPED = 2;
  localparam int PARITY_DROPPED = 3;
  localparam int MARKER_TAKEN = 4;
  localparam int REMOVED = 5;

  class entry_c;
    int id;
    int port;
    bit marker;
    int xing;
    bit bank;
    bit layer;
    int centroid;
    bit corrupt;
    logic [ENTRY_W-1:0] bits;
    int status;
  endclass

  // Clock and design under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [P-1:0] head_valid;
  logic [P*ENTRY_W-1:0] follow_entry;
  wire [P-1:0] head_pop;
  logic [`MSF_PHASE_W-1:0] phase;
  logic [7:0] seq;
  logic [7:0] first_live;
  logic init_busy;
  logic init_busy_early;
  logic resync_load;
  logic resync_load_early;
  logic vote_stall;
  wire m_clu_valid;
  wire [7:0] m_clu_seq;
  wire m_clu_bank;
  wire [LAYER_W-1:0] m_clu_layer;
  wire [CENT_W-1:0] m_clu_centroid;
  wire m_close_valid;
  wire [7:0] m_close_seq;
  wire [7:0] closed_through;
  wire queue_drop_valid;
  wire [7:0] queue_drop_seq;
  wire forced_close_valid;
  wire [`MSF_CNT_INC_W-1:0] parity_drop_count;
  wire [`MSF_VOTES_MERGE_W-1:0] vote_mismatch_count;

  always #5 clk = ~clk;

  msf_merge #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS (NUM_PORTS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .resync_load_early (resync_load_early),
      .head_valid        (head_valid),
      .follow_entry      (follow_entry),
      .head_pop          (head_pop),
      .marker_drained    ('0),
      .phase             (phase),
      .seq               (seq),
      .first_live        (first_live),
      .init_busy_early   (init_busy_early),
      .vote_stall        (vote_stall),
      .m_clu_valid       (m_clu_valid),
      .m_clu_seq         (m_clu_seq),
      .m_clu_bank        (m_clu_bank),
      .m_clu_layer       (m_clu_layer),
      .m_clu_centroid    (m_clu_centroid),
      .m_close_valid     (m_close_valid),
      .m_close_seq       (m_close_seq),
      .closed_through    (closed_through),
      .queue_drop_valid  (queue_drop_valid),
      .queue_drop_seq    (queue_drop_seq),
      .forced_close_valid(forced_close_valid),
      .parity_drop_count  (parity_drop_count),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Port queues and planned writes
  entry_c queues[P][$];
  entry_c planned[int][$];
  entry_c clusters[$];
  entry_c popped_prev[$];
  bit stall_plan[int];
  bit stall_prev;
  logic [P-1:0] pop_prev;

  // Reference state of the current reset
  int cycle = -1;
  bit in_reset = 1'b1;
  int last_close;
  int last_marker;
  bit xing_bank[int];
  int port_reached[P];
  int close_due;
  bit drop_marker[int][int];
  int close_cycle[int];
  bit forced[int];
  bit issued_at[int];
  int queue_drops[int];
  bit must_force[int];
  bit may_force[int];
  bit must_normal[int];
  int parity_drops;
  int parity_most;
  int issued_total;
  int first_live_now;
  int resync_at;
  bit discarded[int];
  int removed_total;
  int mismatch_total;
  int next_id = 0;
  int errors = 0;
  bit trace = 1'b0;

  // Report a failure
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_MESSAGES) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Entry builders
  function automatic logic [ENTRY_W-1:0] pack(bit marker, int xing, bit bank, bit layer,
                                              int centroid);
    logic [ENTRY_W-1:0] bits = '0;
    logic [7:0] seq_bits = 8'(xing);
    bits[CENT_W-1:0] = CENT_W'(centroid);
    bits[LAYER_BIT]  = layer;
    bits[BANK_BIT]   = bank;
    bits[SEQ_LSB+:8] = seq_bits;
    bits[MARKER_BIT] = marker;
    bits[PARITY_BIT] = marker ^ (^seq_bits) ^ bank;
    return bits;
  endfunction

  function automatic bit bank_of(int xing);
    if (!xing_bank.exists(xing)) xing_bank[xing] = 1'($urandom);
    return xing_bank[xing];
  endfunction

  function automatic entry_c make_cluster(int port, int xing);
    entry_c e = new();
    int first = $urandom_range(0, NUM_STRIPS - 1);
    int last = first + $urandom_range(0, 3);
    if (last > NUM_STRIPS - 1) last = NUM_STRIPS - 1;
    e.id = next_id++;
    e.port = port;
    e.marker = 1'b0;
    e.xing = xing;
    e.bank = bank_of(xing);
    e.layer = 1'($urandom);
    e.centroid = (first + last) * 4;
    e.bits = pack(1'b0, xing, e.bank, e.layer, e.centroid);
    e.status = QUEUED;
    return e;
  endfunction

  function automatic entry_c make_marker(int port, int xing);
    entry_c e = new();
    e.id = -1;
    e.port = port;
    e.marker = 1'b1;
    e.xing = xing;
    e.bank = bank_of(xing);
    e.bits = pack(1'b1, xing, e.bank, 1'b0, 0);
    e.status = QUEUED;
    return e;
  endfunction

  // Plan writes into the port queues
  function automatic void plan_cluster(int when, entry_c e);
    planned[when].push_back(e);
    clusters.push_back(e);
  endfunction

  function automatic void plan_markers(int xing);
    for (int port = 0; port < P; port++) begin
      entry_c e = make_marker(port, xing);
      if (drop_marker.exists(port) && drop_marker[port].exists(xing)) begin
        e.bits[SEQ_LSB+1] = ~e.bits[SEQ_LSB+1];
        e.corrupt = 1'b1;
      end
      planned[XING_CYCLES*xing+WINDOW_CLOSE].push_back(e);
    end
    if (xing > last_marker) last_marker = xing;
  endfunction

  // Hold back every write of one port from cycle first to cycle last, keeping
  // their order ahead of the writes planned for last
  function automatic void idle_port(int port, int first, int last);
    entry_c held[$];
    for (int when = first; when <= last; when++) begin
      if (!planned.exists(when)) continue;
      for (int i = 0; i < planned[when].size(); i++) begin
        if (planned[when][i].port == port) begin
          held.push_back(planned[when][i]);
          planned[when].delete(i);
          i--;
        end
      end
    end
    if (planned.exists(last)) held = {held, planned[last]};
    planned[last] = held;
  endfunction

  // Light traffic of one crossing, written between two cycles of its window
  function automatic void plan_light(int xing, int first_offset, int last_offset, int most,
                                     int port0_most);
    for (int port = 0; port < P; port++) begin
      int count = $urandom_range(0, (port == 0) ? port0_most : most);
      for (int i = 0; i < count; i++) begin
        plan_cluster(XING_CYCLES * xing + $urandom_range(first_offset, last_offset), make_cluster(
                     port, xing));
      end
    end
    plan_markers(xing);
  endfunction

  // Drive the timer and the queue heads
  function automatic void drive_inputs();
    int xing = (cycle < 0) ? 0 : cycle / XING_CYCLES;
    phase = (cycle < 0) ? '0 : `MSF_PHASE_W'(cycle % XING_CYCLES);
    seq = 8'(xing);
    first_live = 8'(first_live_now);
    init_busy = in_reset || (xing < FIRST_LIVE);
    init_busy_early = in_reset || ((cycle + 1) / XING_CYCLES < FIRST_LIVE);
    resync_load = !in_reset && (cycle == resync_at);
    resync_load_early = !in_reset && (cycle + 1 == resync_at);
    vote_stall = !in_reset && stall_plan.exists(cycle);
    for (int port = 0; port < P; port++) begin
      head_valid[port] = !in_reset && (queues[port].size() > 0);
    end
  endfunction

  // Offer each port's entry for the next cycle, which the merge loads into its
  // head register when it pops the head or the queue is empty. It is the second
  // queued entry or the first one written in the next cycle.
  function automatic void drive_follow();
    for (int port = 0; port < P; port++) begin
      logic [ENTRY_W-1:0] bits = ENTRY_W'({$urandom, $urandom});
      if (queues[port].size() > 1) begin
        bits = queues[port][1].bits;
      end else if (planned.exists(cycle + 1)) begin
        foreach (planned[cycle+1][i]) begin
          if (planned[cycle+1][i].port == port) begin
            bits = planned[cycle+1][i].bits;
            break;
          end
        end
      end
      follow_entry[port*ENTRY_W+:ENTRY_W] = bits;
    end
  endfunction

  // Check the output target against the entries popped one cycle earlier
  function automatic void check_outputs();
    int closed_before = last_close;
    entry_c popped_clusters[$];
    entry_c popped_corrupt[$];

    foreach (popped_prev[i]) begin
      entry_c e = popped_prev[i];
      if (e.corrupt) popped_corrupt.push_back(e);
      else if (!e.marker) popped_clusters.push_back(e);
      else begin
        e.status = MARKER_TAKEN;
        if (e.xing > port_reached[e.port]) port_reached[e.port] = e.xing;
      end
    end

    // Close
    if (m_close_valid) begin
      int xing = last_close + 1;
      if (int'(m_close_seq) != (xing & 255)) begin
        fail($sformatf("close of seq %0d, expected crossing %0d", m_close_seq, xing));
      end
      close_cycle[xing] = cycle;
      if (trace) begin
        $display("trace cycle %0d: close %0d%s, due %0d", cycle, xing,
                 forced_close_valid ? " forced" : "", close_due);
      end
      forced[xing] = forced_close_valid;
      if (forced_close_valid && cycle != XING_CYCLES * xing + DEADLINE) begin
        fail($sformatf("forced close of %0d in cycle %0d of it", xing, cycle - XING_CYCLES * xing));
      end
      if (!forced_close_valid && close_due != xing) begin
        fail($sformatf("normal close of %0d before every port held a marker of it or later",
                       xing));
      end
      if (forced_close_valid && close_due == xing) begin
        fail($sformatf("crossing %0d force-closed after every port held a marker", xing));
      end
      if (!forced_close_valid) begin
        foreach (clusters[i]) begin
          if (clusters[i].xing == xing && !clusters[i].corrupt && clusters[i].status != ISSUED) begin
            fail($sformatf(
                 "normal close of %0d before its cluster %0d on port %0d",
                 xing,
                 clusters[i].id,
                 clusters[i].port
                 ));
          end
        end
      end
      last_close = xing;
    end else if (forced_close_valid) begin
      fail("forced close without a close");
    end else if (close_due >= 0) begin
      fail($sformatf("crossing %0d not closed the cycle after every port held a marker",
                     close_due));
    end

    // Closed-through and deadline
    if (cycle >= XING_CYCLES * FIRST_LIVE && int'(closed_through) != (last_close & 255)) begin
      fail($sformatf("closed-through %0d, expected %0d", closed_through, last_close & 255));
    end
    if (cycle % XING_CYCLES == 0 && cycle / XING_CYCLES - DEADLINE_XINGS >= FIRST_LIVE &&
        last_close < cycle / XING_CYCLES - DEADLINE_XINGS) begin
      fail($sformatf("crossing %0d not closed by its deadline", cycle / XING_CYCLES - DEADLINE_XINGS
           ));
      last_close = cycle / XING_CYCLES - DEADLINE_XINGS;
    end

    // Issued cluster
    if (m_clu_valid) begin
      int found = -1;
      if (stall_prev) fail("cluster issued after a vote stall");
      foreach (popped_clusters[i]) begin
        entry_c e = popped_clusters[i];
        if (found < 0 && int'(m_clu_seq) == (e.xing & 255) && m_clu_bank == e.bank &&
            int'(m_clu_layer) == 2 * e.port + e.layer && int'(m_clu_centroid) == e.centroid) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "cluster seq %0d layer %0d centroid %0d was not popped",
             m_clu_seq,
             m_clu_layer,
             m_clu_centroid
             ));
      end else begin
        entry_c e = popped_clusters[found];
        popped_clusters.delete(found);
        e.status = ISSUED;
        issued_total++;
        issued_at[cycle] = 1'b1;
        if (e.xing <= last_close) fail($sformatf("cluster of closed crossing %0d", e.xing));
        if (e.xing - closed_before > CLUSTER_SPAN) begin
          fail($sformatf("cluster of %0d with closed-through %0d", e.xing, closed_before));
        end
      end
    end

    // Queue drop
    if (queue_drop_valid) begin
      int found = -1;
      foreach (popped_clusters[i]) begin
        if (found < 0 && int'(queue_drop_seq) == (popped_clusters[i].xing & 255)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("queue drop of seq %0d without a popped cluster", queue_drop_seq));
      end else begin
        entry_c e = popped_clusters[found];
        popped_clusters.delete(found);
        e.status = QUEUE_DROPPED;
        queue_drops[e.xing]++;
        if (e.xing > last_close || !forced.exists(e.xing) || !forced[e.xing]) begin
          fail($sformatf("queue drop of crossing %0d, which was not force-closed", e.xing));
        end
      end
    end

    // Parity drops, every corrupt entry popped last cycle counted
    if ($isunknown(parity_drop_count)) fail("parity drop count unknown");
    else if (int'(parity_drop_count) != popped_corrupt.size()) begin
      fail($sformatf("%0d parity drops counted, %0d corrupt entries popped", parity_drop_count,
                     popped_corrupt.size()));
    end
    if (int'(parity_drop_count) > parity_most) parity_most = int'(parity_drop_count);
    while (popped_corrupt.size() > 0 && parity_drop_count != 0) begin
      popped_corrupt[0].status = PARITY_DROPPED;
      void'(popped_corrupt.pop_front());
      parity_drops++;
    end

    foreach (popped_clusters[i]) begin
      fail($sformatf(
           "cluster %0d of %0d on port %0d popped but neither issued nor dropped",
           popped_clusters[i].id,
           popped_clusters[i].xing,
           popped_clusters[i].port
           ));
    end
    foreach (popped_corrupt[i]) begin
      fail($sformatf(
           "corrupt entry on port %0d popped without a parity drop", popped_corrupt[i].port));
    end

    // Every port holds a marker of the next crossing or a later one, so the
    // merge decides the close in this cycle and shows it in the next
    close_due = -1;
    begin
      bit ready = 1'b1;
      for (int port = 0; port < P; port++) begin
        if (port_reached[port] <= last_close) ready = 1'b0;
      end
      if (ready) close_due = last_close + 1;
    end
  endfunction

  // One clock cycle
  task automatic tick();
    drive_follow();
    @(posedge clk);
    #1;
    cycle++;
    rst = in_reset;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL time-out after %0d cycles", cycle);
      $fatal(1, "time-out");
    end
    if (!in_reset && (cycle - 1 == resync_at)) apply_resync();
    if (!in_reset) check_outputs();
    if (!in_reset) begin
      if ($isunknown(vote_mismatch_count)) fail("vote mismatch count unknown");
      else mismatch_total += int'(vote_mismatch_count);
    end
    popped_prev.delete();

    // Remove the entries popped last cycle, and every entry after a resync
    for (int port = 0; port < P; port++) begin
      if (pop_prev[port]) void'(queues[port].pop_front());
      if (!in_reset && (cycle - 1 == resync_at)) begin
        foreach (queues[port][i]) begin
          queues[port][i].status = REMOVED;
          if (!queues[port][i].marker) removed_total++;
        end
        queues[port].delete();
      end
    end

    // Write this cycle's entries
    if (!in_reset && planned.exists(cycle)) begin
      foreach (planned[cycle][i]) begin
        entry_c e = planned[cycle][i];
        queues[e.port].push_back(e);
        if (queues[e.port].size() > QUEUE_DEPTH) begin
          fail($sformatf("testbench overfilled port %0d", e.port));
        end
      end
      planned.delete(cycle);
    end
    drive_inputs();

    // Sample the pops of this cycle
    @(negedge clk);
    stall_prev = vote_stall;
    pop_prev   = head_pop & head_valid;
    for (int port = 0; port < P; port++) begin
      if (pop_prev[port]) popped_prev.push_back(queues[port][0]);
    end
  endtask

  // Reset and forget the previous case
  task automatic reset_dut();
    in_reset = 1'b1;
    rst = 1'b1;
    for (int port = 0; port < P; port++) queues[port].delete();
    planned.delete();
    clusters.delete();
    stall_plan.delete();
    xing_bank.delete();
    foreach (port_reached[port]) port_reached[port] = FIRST_LIVE - 1;
    close_due = -1;
    drop_marker.delete();
    must_normal.delete();
    close_cycle.delete();
    forced.delete();
    issued_at.delete();
    queue_drops.delete();
    must_force.delete();
    may_force.delete();
    parity_drops = 0;
    parity_most = 0;
    issued_total = 0;
    first_live_now = FIRST_LIVE;
    resync_at = -100;
    discarded.delete();
    removed_total = 0;
    mismatch_total = 0;
    last_close = FIRST_LIVE - 1;
    last_marker = FIRST_LIVE - 1;
    pop_prev = '0;
    popped_prev.delete();
    cycle = -4;
    repeat (3) tick();
    in_reset = 1'b0;
  endtask

  task automatic run_to(int xing);
    while (cycle < XING_CYCLES * xing) tick();
  endtask

  // Markers for idle crossings, then run until they close
  task automatic drain(int xings);
    int start = last_marker + 1;
    for (int xing = start; xing < start + xings; xing++) plan_markers(xing);
    run_to(start + xings + DEADLINE_XINGS);
  endtask

  // Every cluster accounted, every crossing closed once
  task automatic check_case(string name, bit any_forced, int expect_parity);
    int forced_count = 0;
    int drop_count = 0;
    int queued = 0;
    foreach (clusters[i]) begin
      if (clusters[i].status == QUEUED) queued++;
      if (clusters[i].corrupt && clusters[i].status != PARITY_DROPPED) begin
        fail($sformatf("%s: corrupt cluster %0d not dropped for parity", name, clusters[i].id));
      end
    end
    if (queued != 0) fail($sformatf("%s: %0d clusters never left their queue", name, queued));
    for (int xing = FIRST_LIVE; xing <= last_marker; xing++) begin
      if (discarded.exists(xing)) continue;
      if (!close_cycle.exists(xing)) fail($sformatf("%s: crossing %0d never closed", name, xing));
      else if (forced[xing]) begin
        forced_count++;
        if (!any_forced && !must_force.exists(xing) && !may_force.exists(xing)) begin
          fail($sformatf("%s: crossing %0d force-closed", name, xing));
        end
      end
      if (queue_drops.exists(xing)) drop_count += queue_drops[xing];
    end
    foreach (must_force[xing]) begin
      if (!(close_cycle.exists(xing) && forced[xing])) begin
        fail($sformatf("%s: crossing %0d not force-closed", name, xing));
      end
    end
    foreach (must_normal[xing]) begin
      if (!(close_cycle.exists(xing) && !forced[xing])) begin
        fail($sformatf("%s: crossing %0d not closed by its markers", name, xing));
      end
    end
    if (expect_parity >= 0 && parity_drops != expect_parity) begin
      fail($sformatf("%s: %0d parity drops, expected %0d", name, parity_drops, expect_parity));
    end
    $display(
        "%s: %0d clusters, %0d issued, %0d forced closes, %0d queue drops, %0d parity drops, %0d errors",
        name, clusters.size(), issued_total, forced_count, drop_count, parity_drops, errors);
  endtask

  // Find the crossings that the backlog at the forced close of k can make late
  function automatic void mark_backlog(int k);
    for (int later = k + 1; later < k + DEADLINE_XINGS; later++) begin
      int slowest = 0;
      int live_clusters = 0;
      bit written = 1'b1;
      for (int port = 0; port < P; port++) begin
        int position = -1;
        foreach (queues[port][i]) begin
          if (position < 0 && queues[port][i].marker && queues[port][i].xing == later) position = i;
          if (position < 0 && !queues[port][i].marker && queues[port][i].xing > k) live_clusters++;
        end
        if (position < 0) written = 1'b0;
        else if (position + 1 > slowest) slowest = position + 1;
      end
      if (live_clusters + 1 > slowest) slowest = live_clusters + 1;

      // Allow one cycle per earlier close and two for the pending target and output
      if (written && slowest + (later - k) + 2 > XING_CYCLES * (later - k)) begin
        may_force[later] = 1'b1;
        $display(
            "flood: crossing %0d needs at least %0d cycles after the forced close, may be force-closed",
            later, slowest);
      end
    end
  endfunction

  // DR-4: one port flooded past the deadline, then recovery
  task automatic run_flood();
    int k = FIRST_LIVE + 8;
    int k_total = 0;
    int k_issued = 0;
    int k_dropped = 0;
    $display("flood: port 0 holds 25 clusters of crossing %0d at its window close", k);
    reset_dut();

    // Light traffic that is out before the flood
    for (int xing = FIRST_LIVE; xing < k; xing++) begin
      int last_offset = XING_CYCLES * (k - xing) + 40;
      plan_light(xing, 0, (last_offset < 62) ? last_offset : 62, 2, 2);
    end

    // Hold the merge while the flood is written
    for (int t = 48; t <= 62; t++) stall_plan[XING_CYCLES*k+t] = 1'b1;
    for (int i = 0; i < 25; i++) plan_cluster(XING_CYCLES * k + 50 + i / 2, make_cluster(0, k));
    for (int port = 1; port < P; port++) begin
      for (int i = 0; i < 3; i++) plan_cluster(XING_CYCLES * k + 55 + i, make_cluster(port, k));
    end
    plan_markers(k);
    must_force[k] = 1'b1;

    // Normal traffic, on port 0 only once its flood is written
    for (int xing = k + 1; xing < k + 24; xing++) begin
      int first_offset = XING_CYCLES * (k - xing) + WINDOW_CLOSE;
      if (first_offset < 0) first_offset = 0;
      for (int port = 0; port < P; port++) begin
        int count = $urandom_range(0, 3);
        for (int i = 0; i < count; i++) begin
          plan_cluster(XING_CYCLES * xing + $urandom_range((port == 0) ? first_offset : 0, 62),
                       make_cluster(port, xing));
        end
      end
      plan_markers(xing);
    end
    run_to(k + DEADLINE_XINGS);
    mark_backlog(k);
    run_to(k + 24);
    drain(4);

    foreach (clusters[i]) begin
      if (clusters[i].xing == k) begin
        k_total++;
        if (clusters[i].status == ISSUED) k_issued++;
        if (clusters[i].status == QUEUE_DROPPED) begin
          k_dropped++;
          if (clusters[i].port != 0) begin
            $display("flood: cluster of %0d on port %0d still queued at the forced close, dropped",
                     k, clusters[i].port);
          end
        end
      end
    end

    // Port 0 holds a cluster of k at its head from the window close to the
    // deadline, so a cluster must leave in every cycle between. Any port may
    // then lose clusters of k that wait behind later crossings.
    for (int t = XING_CYCLES * k + WINDOW_CLOSE + 1; t < XING_CYCLES * k + DEADLINE; t++) begin
      if (!issued_at.exists(t)) begin
        fail($sformatf("flood: no cluster issued in cycle %0d of crossing %0d", t - XING_CYCLES * k,
                       k));
      end
    end
    if (close_cycle.exists(k) && close_cycle[k] != XING_CYCLES * k + DEADLINE) begin
      fail($sformatf("flood: close of %0d in cycle %0d of it", k, close_cycle[k] - XING_CYCLES * k
           ));
    end
    if (k_dropped == 0 || k_issued + k_dropped != k_total) begin
      fail($sformatf(
           "flood: %0d clusters of %0d, %0d issued, %0d dropped", k_total, k, k_issued, k_dropped));
    end
    $display("flood: crossing %0d closed in cycle %0d, %0d of %0d clusters issued, %0d dropped", k,
             close_cycle.exists(k) ? close_cycle[k] - XING_CYCLES * k : -1, k_issued, k_total,
             k_dropped);
    check_case("flood", 1'b0, 0);
  endtask

  // DR-5: entries that fail parity
  task automatic run_parity();
    int k = FIRST_LIVE + 6;
    entry_c e;
    $display("parity: corrupt entries around crossing %0d", k);
    reset_dut();
    for (int xing = FIRST_LIVE; xing < k + 16; xing++) begin
      if (xing == k) begin
        for (int port = 0; port < P; port++) begin
          plan_cluster(XING_CYCLES * k + $urandom_range(0, 60), make_cluster(port, k));
        end

        // Marker of port 0 with one sequence bit flipped
        for (int port = 0; port < P; port++) begin
          e = make_marker(port, k);
          if (port == 0) begin
            e.bits[SEQ_LSB+2] = ~e.bits[SEQ_LSB+2];
            e.corrupt = 1'b1;
          end
          planned[XING_CYCLES*k+WINDOW_CLOSE].push_back(e);
        end
      end else if (xing == k + 12) begin
        plan_markers(xing);
      end else if (xing > k + 5 && xing < k + 12) begin
        // Keep the queues empty when the corrupt entries of k + 12 are written
        if (XING_CYCLES * (k + 12 - xing) - 10 >= 0) begin
          plan_light(xing, 0, (XING_CYCLES * (k + 12 - xing) - 10 < 62) ?
                     XING_CYCLES * (k + 12 - xing) - 10 : 62, 2, 2);
        end else begin
          plan_markers(xing);
        end
      end else begin
        plan_light(xing, 0, 62, 2, 2);
      end

      // Clusters of k + 12 on every port, each with another field flipped, so
      // that they reach the port heads together
      if (xing == k + 12) begin
        for (int port = 0; port < P; port++) begin
          e = make_cluster(port, xing);
          case (port % 4)
            0: e.bits[SEQ_LSB] = ~e.bits[SEQ_LSB];
            1: e.bits[BANK_BIT] = ~e.bits[BANK_BIT];
            2: e.bits[MARKER_BIT] = ~e.bits[MARKER_BIT];
            default: e.bits[PARITY_BIT] = ~e.bits[PARITY_BIT];
          endcase
          e.corrupt = 1'b1;
          plan_cluster(XING_CYCLES * xing + 5, e);
        end
      end

      // Cluster of k + 3 turned into a marker
      if (xing == k + 3) begin
        e = make_cluster(P - 1, xing);
        e.bits[MARKER_BIT] = 1'b1;
        e.corrupt = 1'b1;
        plan_cluster(XING_CYCLES * xing + 20, e);
      end

      // Cluster of k + 5 with its parity bit flipped
      if (xing == k + 5) begin
        e = make_cluster(0, xing);
        e.bits[PARITY_BIT] = ~e.bits[PARITY_BIT];
        e.corrupt = 1'b1;
        plan_cluster(XING_CYCLES * xing + 30, e);
      end
    end
    must_normal[k] = 1'b1;
    run_to(k + 16);
    drain(4);
    if (parity_most < 2) begin
      fail($sformatf("parity: at most %0d corrupt entries popped in one cycle", parity_most));
    end
    $display("parity: up to %0d corrupt entries popped in one cycle", parity_most);
    check_case("parity", 1'b0, 3 + P);
  endtask

  // Report the close of a crossing relative to its own start
  function automatic void report_close(string name, int xing);
    if (close_cycle.exists(xing)) begin
      string how = forced[xing] ? "by force" : "by its markers";
      $display("%s: crossing %0d closed in cycle %0d %s", name, xing,
               close_cycle[xing] - XING_CYCLES * xing, how);
    end else begin
      $display("%s: crossing %0d never closed", name, xing);
    end
  endfunction

  // A close marker dropped for bad parity, implied by the port's next marker
  task automatic run_marker_drop();
    int k = FIRST_LIVE + 6;
    int port = $urandom_range(0, P - 1);
    $display("marker_drop: marker of crossing %0d dropped on port %0d", k, port);
    reset_dut();
    drop_marker[port][k] = 1'b1;
    for (int xing = FIRST_LIVE; xing < k + 12; xing++) plan_light(xing, 0, 62, 2, 2);
    must_normal[k] = 1'b1;
    run_to(k + 12);
    drain(4);
    report_close("marker_drop", k);
    check_case("marker_drop", 1'b0, 1);
  endtask

  // Markers of one port dropped for two crossings four apart under traffic.
  // Neither crossing may wait for its deadline, and no later crossing may
  // lose a cluster to a forced close.
  task automatic run_marker_drop_twice(int load_pct);
    int k = FIRST_LIVE + 20;
    $display("marker_drop_twice: markers of crossings %0d and %0d dropped on port 0, load %0d%%", k,
             k + 4, load_pct);
    reset_dut();
    drop_marker[0][k] = 1'b1;
    drop_marker[0][k+4] = 1'b1;
    run_to(FIRST_LIVE);
    while (cycle < XING_CYCLES * (k + 20)) traffic_cycle(load_pct);
    drain(4);
    must_normal[k] = 1'b1;
    must_normal[k+4] = 1'b1;
    for (int xing = k; xing <= k + 8; xing++) report_close("marker_drop_twice", xing);
    check_case("marker_drop_twice", 1'b0, 2);
  endtask

  // A dropped marker whose port writes nothing until past the deadline: the
  // crossing is force-closed at cycle 90 and the next one closes with the
  // port's next marker
  task automatic run_marker_drop_idle();
    int k = FIRST_LIVE + 6;
    $display("marker_drop_idle: marker of crossing %0d dropped on port 0, port idle to cycle %0d",
             k, DEADLINE + 1);
    reset_dut();
    drop_marker[0][k] = 1'b1;
    for (int xing = FIRST_LIVE; xing < k + 12; xing++) plan_light(xing, 0, 62, 2, 1);
    idle_port(0, XING_CYCLES * k + WINDOW_CLOSE + 1, XING_CYCLES * k + DEADLINE + 1);
    must_force[k] = 1'b1;
    must_normal[k+1] = 1'b1;
    run_to(k + 12);
    drain(4);
    report_close("marker_drop_idle", k);
    report_close("marker_drop_idle", k + 1);
    check_case("marker_drop_idle", 1'b0, 1);
  endtask

  // Plan one cycle of random traffic and stall pulses, then run it
  task automatic traffic_cycle(int load_pct);
    int when = cycle + 1;

    // Markers of the crossing whose window closes next cycle
    if (when % XING_CYCLES == WINDOW_CLOSE % XING_CYCLES && (when - WINDOW_CLOSE) / XING_CYCLES >= first_live_now
        && when >= WINDOW_CLOSE) begin
      plan_markers((when - WINDOW_CLOSE) / XING_CYCLES);
    end

    // Clusters of recent live crossings. Nothing is written in the cycle after
    // a resync, because a port flushes its queue together with the writes of
    // the resync cycle.
    for (int n = 0; n < 2; n++) begin
      int roll = $urandom_range(0, 99);
      if (roll < load_pct - 100 * n) begin
        int port = $urandom_range(0, P - 1);
        int late = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MAX_LATENESS) : 0;
        int target = when / XING_CYCLES - late;
        if (target >= first_live_now && when - XING_CYCLES * target < WINDOW_CLOSE &&
            queues[port].size() < QUEUE_FILL_LIMIT && when != resync_at + 1) begin
          plan_cluster(when, make_cluster(port, target));
        end
      end
    end

    // Stall pulses
    if ($urandom_range(0, 99) < 3) begin
      int length = $urandom_range(1, 3);
      for (int t = 0; t < length; t++) stall_plan[when+t] = 1'b1;
    end

    tick();
  endtask

  // Random traffic up to one cluster per cycle, with stall pulses
  task automatic run_random(int xings);
    int stop;
    int report = 0;
    int load_pct = 90;
    $display("random: %0d crossings", xings);
    reset_dut();
    run_to(FIRST_LIVE);
    stop = FIRST_LIVE + xings;
    while (cycle < XING_CYCLES * stop) begin
      int xing = cycle / XING_CYCLES;

      // Change the load every 40 crossings
      if (cycle % (40 * XING_CYCLES) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: load_pct = 50;
          1: load_pct = 90;
          2: load_pct = 100;
          default: load_pct = 120;
        endcase
      end

      traffic_cycle(load_pct);
      if ((xing - FIRST_LIVE) / 50 > report) begin
        report = (xing - FIRST_LIVE) / 50;
        $display("random: %0d crossings, %0d clusters issued, %0d errors", xing - FIRST_LIVE,
                 issued_total, errors);
      end
    end
    drain(4);
    check_case("random", 1'b1, 0);
  endtask

  // Remove what a resync in phase 8 of the previous cycle discards
  function automatic void apply_resync();
    int first = resync_at / XING_CYCLES + 1;
    foreach (popped_prev[i]) begin
      popped_prev[i].status = REMOVED;
      if (!popped_prev[i].marker) removed_total++;
    end
    popped_prev.delete();
    foreach (planned[when]) begin
      for (int i = planned[when].size() - 1; i >= 0; i--) begin
        if (planned[when][i].xing < first) begin
          planned[when][i].status = REMOVED;
          if (!planned[when][i].marker) removed_total++;
          planned[when].delete(i);
        end
      end
    end
    for (int xing = last_close + 1; xing < first; xing++) begin
      discarded[xing] = 1'b1;
      must_force.delete(xing);
      may_force.delete(xing);
    end
    last_close = first - 1;
    if (last_marker < last_close) last_marker = last_close;
    foreach (port_reached[port]) port_reached[port] = last_close;
    close_due = -1;
    first_live_now = first;
    $display("resync: acts at crossing %0d, %0d clusters removed so far", first, removed_total);
  endfunction

  // Resync with a backlog: nothing older leaves, later crossings run normally
  task automatic run_resync(int xings);
    int first;
    int cluster_count;
    $display("resync: %0d crossings of traffic around a resync", xings);
    reset_dut();
    run_to(FIRST_LIVE);
    for (int t = 0; t < XING_CYCLES * 40; t++) traffic_cycle(130);

    // Act in the next phase 8 once a marker is pending and clusters are queued
    while (!(dut.pend_valid_reg != '0 && queues[0].size() + queues[P-1].size() > 2)) begin
      traffic_cycle(95);
      if (cycle > XING_CYCLES * (FIRST_LIVE + 200)) begin
        fail("resync: no backlog with a pending marker");
        break;
      end
    end
    while (cycle % XING_CYCLES != XING_CYCLES - 2) traffic_cycle(95);
    resync_at = cycle + 1;
    first = resync_at / XING_CYCLES + 1;

    // Announce the resync in this cycle, one cycle ahead as the decoder does
    resync_load_early = 1'b1;
    traffic_cycle(130);
    for (int t = 0; t < XING_CYCLES * xings; t++) begin
      traffic_cycle(80);
      if (m_clu_valid && int'(8'(m_clu_seq - 8'(first))) >= 128) begin
        fail($sformatf("resync: cluster of %0d after the resync at %0d", m_clu_seq, first));
      end
      if (m_close_valid && int'(8'(m_close_seq - 8'(first))) >= 128) begin
        fail($sformatf("resync: close of %0d after the resync at %0d", m_close_seq, first));
      end
    end
    drain(4);
    cluster_count = 0;
    foreach (clusters[i]) begin
      if (clusters[i].xing >= first && clusters[i].status != ISSUED) begin
        fail($sformatf(
             "resync: cluster %0d of crossing %0d not issued", clusters[i].id, clusters[i].xing));
      end
      if (clusters[i].xing >= first) cluster_count++;
    end
    if (removed_total == 0) fail("resync: nothing was in flight");
    $display("resync: %0d clusters removed, %0d clusters of crossings from %0d on", removed_total,
             cluster_count, first);
    check_case("resync", 1'b1, 0);
  endtask

  // Flip one bit of one copy of a voted register
  task automatic flip_voted(int voted, int copy, int bit_index);
    case (voted * 3 + copy)
      0:
      dut.u_closed_through.u_copy_a.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_a.value_reg[bit_index%8];
      1:
      dut.u_closed_through.u_copy_b.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_b.value_reg[bit_index%8];
      2:
      dut.u_closed_through.u_copy_c.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_c.value_reg[bit_index%8];
      3:
      dut.u_pend.u_copy_a.value_reg[bit_index%(9*P)] =
          !dut.u_pend.u_copy_a.value_reg[bit_index%(9*P)];
      4:
      dut.u_pend.u_copy_b.value_reg[bit_index%(9*P)] =
          !dut.u_pend.u_copy_b.value_reg[bit_index%(9*P)];
      5:
      dut.u_pend.u_copy_c.value_reg[bit_index%(9*P)] =
          !dut.u_pend.u_copy_c.value_reg[bit_index%(9*P)];
      6: dut.u_robin.u_copy_a.value_reg[bit_index%2] = !dut.u_robin.u_copy_a.value_reg[bit_index%2];
      7: dut.u_robin.u_copy_b.value_reg[bit_index%2] = !dut.u_robin.u_copy_b.value_reg[bit_index%2];
      8: dut.u_robin.u_copy_c.value_reg[bit_index%2] = !dut.u_robin.u_copy_c.value_reg[bit_index%2];
      9:
      dut.u_output.u_copy_a.value_reg[bit_index%OUTPUT_W] =
          !dut.u_output.u_copy_a.value_reg[bit_index%OUTPUT_W];
      10:
      dut.u_output.u_copy_b.value_reg[bit_index%OUTPUT_W] =
          !dut.u_output.u_copy_b.value_reg[bit_index%OUTPUT_W];
      default:
      dut.u_output.u_copy_c.value_reg[bit_index%OUTPUT_W] =
          !dut.u_output.u_copy_c.value_reg[bit_index%OUTPUT_W];
    endcase
  endtask

  // Upsets in voted registers under traffic: behaviour unchanged, each seen once
  task automatic run_voted();
    int flips = 0;
    $display("voted: upsets in the voted registers under traffic");
    reset_dut();
    run_to(FIRST_LIVE);
    for (int round = 0; round < 3; round++) begin
      for (int voted = 0; voted < 4; voted++) begin
        for (int copy = 0; copy < 3; copy++) begin
          int gap = $urandom_range(5, 30);
          for (int t = 0; t < gap; t++) traffic_cycle(100);
          flip_voted(voted, copy, $urandom_range(0, 63));
          flips++;
        end
      end
    end

    // Two registers corrected in one cycle count two
    for (int t = 0; t < 20; t++) traffic_cycle(100);
    flip_voted(1, 0, $urandom_range(0, 63));
    flip_voted(3, 1, $urandom_range(0, 63));
    flips += 2;
    for (int t = 0; t < XING_CYCLES * 20; t++) traffic_cycle(80);
    drain(4);
    if (mismatch_total != flips) begin
      fail($sformatf("voted: %0d corrections counted for %0d upsets", mismatch_total, flips));
    end
    $display("voted: %0d upsets, %0d corrections counted", flips, mismatch_total);
    check_case("voted", 1'b1, 0);
  endtask

  initial begin
    static int seed = 1;
    static int xings = 400;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    void'($value$plusargs("xings=%d", xings));
    trace = $test$plusargs("trace");
    $display("tb_merge: L=%0d strips=%0d P=%0d seed %0d", NUM_LAYERS, NUM_STRIPS, NUM_PORTS, seed);

    run_flood();
    run_parity();
    run_marker_drop();
    run_marker_drop_twice(85);
    run_marker_drop_idle();
    run_random(xings);
    run_resync(60);
    run_voted();

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "merge test failed");
    end
  end

endmodule
