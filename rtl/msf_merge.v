// Port merge and crossing close

`include "msf_defs.vh"

module msf_merge #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS = 4,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter PORT_W = $clog2(NUM_PORTS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter ENTRY_W = `MSF_ENTRY_W(CENT_W)
) (
    input                                   clk,
    input                                   rst,
    input                                   resync_load_early,
    input  [                 NUM_PORTS-1:0] head_valid,
    input  [         NUM_PORTS*ENTRY_W-1:0] follow_entry,
    output [                 NUM_PORTS-1:0] head_pop,
    input  [NUM_PORTS*`MSF_TRACK_SLOTS-1:0] marker_drained,
    input  [              `MSF_PHASE_W-1:0] phase,
    input  [                `MSF_SEQ_W-1:0] seq,
    input  [                `MSF_SEQ_W-1:0] first_live,
    input                                   init_busy_early,
    input                                   vote_stall,
    output                                  m_clu_valid,
    output [                `MSF_SEQ_W-1:0] m_clu_seq,
    output                                  m_clu_bank,
    output [                   LAYER_W-1:0] m_clu_layer,
    output [                    CENT_W-1:0] m_clu_centroid,
    output                                  m_close_valid,
    output [                `MSF_SEQ_W-1:0] m_close_seq,
    output [                `MSF_SEQ_W-1:0] closed_through,
    output                                  queue_drop_valid,
    output [                `MSF_SEQ_W-1:0] queue_drop_seq,
    output                                  forced_close_valid,
    output [            `MSF_CNT_INC_W-1:0] parity_drop_count,
    output [        `MSF_VOTES_MERGE_W-1:0] vote_mismatch_count
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam DEADLINE_XINGS = `MSF_CYC_DEADLINE / `MSF_XING_CYCLES;
  localparam EARLY_XINGS = DEADLINE_XINGS - 1;
  localparam BANK_SPAN = `MSF_ACC_BANKS;
  localparam [SEQ_W-1:0] INIT_CLOSED = `MSF_INIT_XINGS - 1;
  localparam INC_W = `MSF_CNT_INC_W;
  localparam NUM_VOTED = 8;
  localparam VOTES_W = `MSF_VOTES_MERGE_W;
  localparam TRACK_SLOTS = `MSF_TRACK_SLOTS;
  localparam TRACK_W = `MSF_TRACK_W;
  localparam HEADS_W = NUM_PORTS * ENTRY_W;

  // Entry fields
  localparam LAYER_BIT = `MSF_ENTRY_LAYER_BIT(CENT_W);
  localparam BANK_BIT = `MSF_ENTRY_BANK_BIT(CENT_W);
  localparam SEQ_LSB = `MSF_ENTRY_SEQ_LSB(CENT_W);
  localparam MARKER_BIT = `MSF_ENTRY_MARKER_BIT(CENT_W);
  localparam PARITY_BIT = `MSF_ENTRY_PARITY_BIT(CENT_W);

  // Close state
  wire    [          SEQ_W-1:0] closed_through_reg;
  reg     [          SEQ_W-1:0] closed_through_next;
  wire    [      NUM_PORTS-1:0] pend_valid_reg;
  reg     [      NUM_PORTS-1:0] pend_valid_next;
  wire    [NUM_PORTS*SEQ_W-1:0] pend_seq_reg;
  reg     [NUM_PORTS*SEQ_W-1:0] pend_seq_next;
  wire    [         PORT_W-1:0] round_robin_reg;
  reg     [         PORT_W-1:0] round_robin_next;
  wire    [         PORT_W-1:0] drop_robin_reg;
  reg     [         PORT_W-1:0] drop_robin_next;
  wire    [      NUM_VOTED-1:0] mismatch;
  reg     [        VOTES_W-1:0] vote_mismatch_count_reg;
  wire    [        VOTES_W-1:0] mismatch_sum;
  wire                          init_busy_reg;
  wire                          resync_load_reg;
  wire    [          SEQ_W-1:0] deadline_seq;
  wire    [          SEQ_W-1:0] deadline_seq_next;
  wire    [          SEQ_W-1:0] deadline_distance_next;
  wire                          deadline;
  wire                          deadline_next;
  wire    [          SEQ_W-1:0] normal_seq;
  wire                          normal_close;
  wire                          close_now;
  wire                          forced_now;
  wire    [          SEQ_W-1:0] close_seq;

  // Port heads
  reg     [        HEADS_W-1:0] head_entry_reg;
  reg     [        HEADS_W-1:0] head_entry_next;
  integer                       load_scan;

  // Head classes
  wire    [      NUM_PORTS-1:0] parity_bad;
  wire    [      NUM_PORTS-1:0] stale_cluster;
  wire    [      NUM_PORTS-1:0] stale_marker;
  wire    [      NUM_PORTS-1:0] live_cluster;
  wire    [      NUM_PORTS-1:0] live_marker;
  wire    [      NUM_PORTS-1:0] take_marker;
  wire    [      NUM_PORTS-1:0] eligible;
  wire    [      NUM_PORTS-1:0] urgent;
  wire    [      NUM_PORTS-1:0] candidates;
  wire    [NUM_PORTS*SEQ_W-1:0] head_seq;

  // Selections
  reg                           grant_found;
  reg     [         PORT_W-1:0] grant_port;
  reg     [         PORT_W-1:0] rotated_port;
  reg                           drop_found;
  reg     [         PORT_W-1:0] drop_port;
  reg     [         PORT_W-1:0] rotated_drop;
  wire    [          INC_W-1:0] parity_count;
  reg     [      NUM_PORTS-1:0] pop;
  reg     [        ENTRY_W-1:0] grant_entry;
  wire    [      NUM_PORTS-1:0] pend_retire;
  wire    [      NUM_PORTS-1:0] drained_reg;
  reg     [      NUM_PORTS-1:0] drained_next;
  wire    [      NUM_PORTS-1:0] reached;
  wire    [      NUM_PORTS-1:0] closing_marker;
  wire    [        TRACK_W-1:0] drained_slot;
  integer                       grant_step;
  integer                       drop_step;
  integer                       pop_scan;
  integer                       pend_scan;

  // Voted output register
  wire                          clu_valid_reg;
  wire    [          SEQ_W-1:0] clu_seq_reg;
  wire                          clu_bank_reg;
  wire    [        LAYER_W-1:0] clu_layer_reg;
  wire    [         CENT_W-1:0] clu_centroid_reg;
  wire                          close_valid_reg;
  wire    [          SEQ_W-1:0] close_seq_reg;
  wire                          queue_drop_valid_reg;
  wire    [          SEQ_W-1:0] queue_drop_seq_reg;
  wire                          forced_close_valid_reg;
  wire    [          INC_W-1:0] parity_drop_count_reg;
  reg                           clu_valid_next;
  reg     [          SEQ_W-1:0] clu_seq_next;
  reg                           clu_bank_next;
  reg     [        LAYER_W-1:0] clu_layer_next;
  reg     [         CENT_W-1:0] clu_centroid_next;
  reg                           close_valid_next;
  reg     [          SEQ_W-1:0] close_seq_next;
  reg                           queue_drop_valid_next;
  reg     [          SEQ_W-1:0] queue_drop_seq_next;
  reg                           forced_close_valid_next;
  reg     [          INC_W-1:0] parity_drop_count_next;

  // Keep copies of the initialization state and the resync
  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_init_busy (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(init_busy_early),
      .q(init_busy_reg),
      .mismatch(mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync_load (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(resync_load_early),
      .q(resync_load_reg),
      .mismatch(mismatch[5])
  );

  // Force the crossing whose deadline is next in the last phase, so that its
  // close is in the output register in phase 0 (cycle 90). The decision is
  // registered in the phase before, keeping seq and phase off the path to
  // head_pop. That is exact because the timer holds seq and steps phase from
  // 7 to 8, and closed_through_next is the closed-through number of phase 8.
  assign deadline_seq_next = seq - EARLY_XINGS[SEQ_W-1:0];
  assign deadline_distance_next = deadline_seq_next - closed_through_next;
  assign deadline_next = (phase == `MSF_LAST_PHASE - 1) && !init_busy_early &&
      !deadline_distance_next[SEQ_W-1] && (deadline_distance_next != {SEQ_W{1'b0}});

  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_deadline (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({deadline_next, deadline_seq_next}),
      .q({deadline, deadline_seq}),
      .mismatch(mismatch[7])
  );

  // Classify each port head
  genvar head;
  generate
    for (head = 0; head < NUM_PORTS; head = head + 1) begin : gen_head
      wire [ENTRY_W-1:0] entry;
      wire [  SEQ_W-1:0] entry_seq;
      wire [  SEQ_W-1:0] through_distance;
      wire [  SEQ_W-1:0] deadline_gap;
      wire               parity_ok;
      wire               closed;
      wire               marker;

      assign entry = head_entry_reg[head*ENTRY_W+:ENTRY_W];
      assign entry_seq = entry[SEQ_LSB+:SEQ_W];
      assign marker = entry[MARKER_BIT];
      assign parity_ok = !(^entry[PARITY_BIT:BANK_BIT]);

      // Compare with closed_through and the deadline crossing in parallel
      assign through_distance = entry_seq - closed_through_reg;
      assign deadline_gap = entry_seq - deadline_seq;
      assign closed = through_distance[SEQ_W-1] || (through_distance == {SEQ_W{1'b0}}) ||
          (deadline && (deadline_gap[SEQ_W-1] || (deadline_gap == {SEQ_W{1'b0}})));

      assign parity_bad[head] = head_valid[head] && !parity_ok;
      assign stale_cluster[head] = head_valid[head] && parity_ok && !marker && closed;
      assign stale_marker[head] = head_valid[head] && parity_ok && marker && closed;
      assign live_cluster[head] = head_valid[head] && parity_ok && !marker && !closed;
      assign live_marker[head] = head_valid[head] && parity_ok && marker && !closed;
      assign closing_marker[head] = live_marker[head] && normal_close && (entry_seq == normal_seq);
      assign take_marker[head] = live_marker[head] && !pend_valid_reg[head] && !closing_marker[head];

      // Hold a cluster whose bank still belongs to an open crossing
      assign eligible[head] = live_cluster[head] && !vote_stall &&
          (through_distance <= BANK_SPAN[SEQ_W-1:0]);
      assign head_seq[head*SEQ_W+:SEQ_W] = entry_seq;
    end
  endgenerate

  // Serve ports that have not reached their next marker first. Their clusters
  // hold back the oldest close, while a port with a pending marker only
  // offers clusters of later crossings.
  assign urgent = eligible & ~reached;
  assign candidates = (|urgent) ? urgent : eligible;

  // Grant one cluster round robin
  always @* begin
    grant_found  = 1'b0;
    grant_port   = {PORT_W{1'b0}};
    rotated_port = {PORT_W{1'b0}};
    for (grant_step = NUM_PORTS - 1; grant_step >= 0; grant_step = grant_step - 1) begin
      rotated_port = round_robin_reg + grant_step[PORT_W-1:0];
      if (candidates[rotated_port]) begin
        grant_found = 1'b1;
        grant_port  = rotated_port;
      end
    end
    grant_entry = head_entry_reg[grant_port*ENTRY_W+:ENTRY_W];
  end

  // Pick one stale cluster round robin
  always @* begin
    drop_found   = 1'b0;
    drop_port    = {PORT_W{1'b0}};
    rotated_drop = {PORT_W{1'b0}};
    for (drop_step = NUM_PORTS - 1; drop_step >= 0; drop_step = drop_step - 1) begin
      rotated_drop = drop_robin_reg + drop_step[PORT_W-1:0];
      if (stale_cluster[rotated_drop]) begin
        drop_found = 1'b1;
        drop_port  = rotated_drop;
      end
    end
  end

  // Count the parity errors, each popped in the cycle it is found
  msf_count_ones #(
      .IN_W (NUM_PORTS),
      .OUT_W(INC_W)
  ) u_parity_count (
      .bits (parity_bad),
      .count(parity_count)
  );

  // Pop heads
  always @* begin
    for (pop_scan = 0; pop_scan < NUM_PORTS; pop_scan = pop_scan + 1) begin
      pop[pop_scan] = stale_marker[pop_scan] || take_marker[pop_scan] ||
          closing_marker[pop_scan] || parity_bad[pop_scan] ||
          (grant_found && (grant_port == pop_scan[PORT_W-1:0])) ||
          (drop_found && (drop_port == pop_scan[PORT_W-1:0]));
    end
  end

  assign head_pop = pop;

  // Load each head with the entry behind it when it is popped or its queue is
  // empty. The head registers are kept here, not in the port queues, so that
  // head_pop starts at a flop instead of an input port, which would leave the
  // parity check and the grant only 20% of the period.
  always @* begin
    head_entry_next = head_entry_reg;
    for (load_scan = 0; load_scan < NUM_PORTS; load_scan = load_scan + 1) begin
      if (pop[load_scan] || !head_valid[load_scan]) begin
        head_entry_next[load_scan*ENTRY_W+:ENTRY_W] = follow_entry[load_scan*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    head_entry_reg <= head_entry_next;
  end

  // Close the next crossing when every port holds a marker or has drained
  // it. A pending marker is always of an open crossing, so it names the next
  // crossing or, after a marker dropped for bad parity, a later one that
  // implies it. Markers of later crossings stay pending for their own close.
  assign normal_seq = closed_through_reg + 1'b1;
  assign reached = pend_valid_reg | drained_reg;
  assign normal_close = &reached;

  // Prefer the normal close when both name the same crossing. Every close,
  // closed-through step and forced-close report follows close_now.
  assign close_now = normal_close || deadline;
  assign close_seq = deadline ? deadline_seq : normal_seq;
  assign forced_now = close_now && deadline && !(normal_close && (deadline_seq == normal_seq));

  // A resync in phase 8 of R - 1 closes everything before R
  always @* begin
    if (init_busy_reg) begin
      closed_through_next = first_live - 1'b1;
    end else if (resync_load_reg) begin
      closed_through_next = seq;
    end else if (close_now) begin
      closed_through_next = close_seq;
    end else begin
      closed_through_next = closed_through_reg;
    end
  end

  // Find the markers that each kind of close retires, in parallel with the
  // close decision: the next crossing's own, or every one up to the deadline
  generate
    for (head = 0; head < NUM_PORTS; head = head + 1) begin : gen_pend
      wire [SEQ_W-1:0] marker_seq;
      wire [SEQ_W-1:0] deadline_gap;
      wire             next_match;
      wire             deadline_match;

      assign marker_seq = pend_seq_reg[head*SEQ_W+:SEQ_W];
      assign deadline_gap = marker_seq - deadline_seq;
      assign next_match = (marker_seq == normal_seq);
      assign deadline_match = deadline_gap[SEQ_W-1] || (deadline_gap == {SEQ_W{1'b0}});
      assign pend_retire[head] = close_now && (deadline ? deadline_match : next_match);
    end
  endgenerate

  // Hold at most one marker per port
  always @* begin
    pend_valid_next = pend_valid_reg & ~pend_retire;
    pend_seq_next   = pend_seq_reg;
    for (pend_scan = 0; pend_scan < NUM_PORTS; pend_scan = pend_scan + 1) begin
      if (take_marker[pend_scan]) begin
        pend_valid_next[pend_scan] = 1'b1;
        pend_seq_next[pend_scan*SEQ_W+:SEQ_W] = head_seq[pend_scan*SEQ_W+:SEQ_W];
      end
    end
    if (resync_load_reg) begin
      pend_valid_next = {NUM_PORTS{1'b0}};
    end
  end

  // Look up, for the crossing that is next after this cycle, whether each
  // port has written its marker with every cluster of it gone. The lookup
  // reads the ports' state of the previous cycle, which is safe because a
  // drained crossing stays drained until long after its close.
  assign drained_slot = closed_through_next[TRACK_W-1:0] + 1'b1;

  generate
    for (head = 0; head < NUM_PORTS; head = head + 1) begin : gen_drained
      wire [TRACK_SLOTS-1:0] port_drained;

      assign port_drained = marker_drained[head*TRACK_SLOTS+:TRACK_SLOTS];

      always @* begin
        drained_next[head] = port_drained[drained_slot] && !resync_load_reg && !init_busy_reg;
      end
    end
  endgenerate

  msf_tmr_reg #(
      .WIDTH(NUM_PORTS)
  ) u_drained (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(drained_next),
      .q(drained_reg),
      .mismatch(mismatch[6])
  );

  // Rotate after a grant or a drop
  always @* begin
    round_robin_next = grant_found ? grant_port + 1'b1 : round_robin_reg;
    drop_robin_next  = drop_found ? drop_port + 1'b1 : drop_robin_reg;
  end

  // Voted close state
  msf_tmr_reg #(
      .WIDTH(SEQ_W),
      .RESET_VALUE(INIT_CLOSED)
  ) u_closed_through (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(closed_through_next),
      .q(closed_through_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(NUM_PORTS * (SEQ_W + 1))
  ) u_pend (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({pend_valid_next, pend_seq_next}),
      .q({pend_valid_reg, pend_seq_reg}),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(2 * PORT_W)
  ) u_robin (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({round_robin_next, drop_robin_next}),
      .q({round_robin_reg, drop_robin_reg}),
      .mismatch(mismatch[2])
  );

  // Load the output register. The crossing, bank and valid fields of its
  // cluster, close and drop would move an operation into another crossing, so
  // the whole register is voted.
  always @* begin
    clu_valid_next          = grant_found && !resync_load_reg;
    clu_seq_next            = clu_seq_reg;
    clu_bank_next           = clu_bank_reg;
    clu_layer_next          = clu_layer_reg;
    clu_centroid_next       = clu_centroid_reg;
    close_valid_next        = close_now && !resync_load_reg;
    close_seq_next          = close_seq_reg;
    queue_drop_valid_next   = drop_found && !resync_load_reg;
    queue_drop_seq_next     = queue_drop_seq_reg;
    forced_close_valid_next = forced_now && !resync_load_reg;
    parity_drop_count_next  = resync_load_reg ? {INC_W{1'b0}} : parity_count;
    if (grant_found) begin
      clu_seq_next      = grant_entry[SEQ_LSB+:SEQ_W];
      clu_bank_next     = grant_entry[BANK_BIT];
      clu_layer_next    = {grant_port, grant_entry[LAYER_BIT]};
      clu_centroid_next = grant_entry[CENT_W-1:0];
    end
    if (close_now) begin
      close_seq_next = close_seq;
    end
    if (drop_found) begin
      queue_drop_seq_next = head_seq[drop_port*SEQ_W+:SEQ_W];
    end
  end

  msf_tmr_reg #(
      .WIDTH(4 + 3 * SEQ_W + 1 + LAYER_W + CENT_W + INC_W)
  ) u_output (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        clu_valid_next,
        clu_seq_next,
        clu_bank_next,
        clu_layer_next,
        clu_centroid_next,
        close_valid_next,
        close_seq_next,
        queue_drop_valid_next,
        queue_drop_seq_next,
        forced_close_valid_next,
        parity_drop_count_next
      }),
      .q({
        clu_valid_reg,
        clu_seq_reg,
        clu_bank_reg,
        clu_layer_reg,
        clu_centroid_reg,
        close_valid_reg,
        close_seq_reg,
        queue_drop_valid_reg,
        queue_drop_seq_reg,
        forced_close_valid_reg,
        parity_drop_count_reg
      }),
      .mismatch(mismatch[3])
  );

  // Count the voted registers corrected in this cycle
  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits (mismatch),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign m_clu_valid         = clu_valid_reg;
  assign m_clu_seq           = clu_seq_reg;
  assign m_clu_bank          = clu_bank_reg;
  assign m_clu_layer         = clu_layer_reg;
  assign m_clu_centroid      = clu_centroid_reg;
  assign m_close_valid       = close_valid_reg;
  assign m_close_seq         = close_seq_reg;
  assign closed_through      = closed_through_reg;
  assign queue_drop_valid    = queue_drop_valid_reg;
  assign queue_drop_seq      = queue_drop_seq_reg;
  assign forced_close_valid  = forced_close_valid_reg;
  assign parity_drop_count   = parity_drop_count_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
