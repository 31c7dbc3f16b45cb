// Chamber front-end model

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

module msf_frontend #(
    parameter integer NUM_LAYERS = 8,
    parameter integer NUM_PORTS = 4,
    parameter integer STRIP_W = 9
) (
    input                              clk,
    input                              rst,
    input      [                 31:0] cycle_count,
    output reg [        NUM_PORTS-1:0] s_hit_valid,
    input      [        NUM_PORTS-1:0] s_hit_ready,
    output reg [        NUM_PORTS-1:0] s_hit_layer,
    output reg [NUM_PORTS*STRIP_W-1:0] s_hit_strip,
    output reg [        NUM_PORTS-1:0] s_hit_pair,
    output reg [     NUM_PORTS*12-1:0] s_hit_bcid,
    output reg [      NUM_PORTS*3-1:0] s_hit_bcr
);

  import msf_tb_pkg::*;

  localparam int NoDeadline = -1;
  localparam int WindowLast = 62;

  typedef struct {
    int first_strip;
    int last_strip;
    int bcid;
    int bcr;
    int release_cycle;
    int deadline;
    int order;
  } cluster_t;

  // One queue per layer, a started cluster at the head
  cluster_t layer_queue[NUM_LAYERS][$];
  int next_strip[NUM_LAYERS];
  bit started[NUM_LAYERS];
  int current_layer[NUM_PORTS];
  int push_count;

  // Port statistics
  int transfers[NUM_PORTS];
  int strips_sent[NUM_PORTS];
  int pairs_sent[NUM_PORTS];
  int stall_cycles[NUM_PORTS];
  int longest_stall[NUM_PORTS];
  int last_transfer_cycle[NUM_PORTS];

  // Lateness contract statistics
  int late_strips;
  int advanced_clusters;
  int advanced_cycles;
  int largest_advance;
  int unmet_clusters;
  int unmet_strips;
  int unmet_proven;
  int unmet_arrivals;
  int delayed_clusters;
  int delayed_cycles;
  int replay_late_strips;

  // Transfers that carry a run of strips, two adjacent strips a pair
  function automatic int transfers_for(int strips);
    return (strips + 1) / 2;
  endfunction

  function automatic int cluster_transfers(cluster_t item);
    return transfers_for(item.last_strip - item.first_strip + 1);
  endfunction

  // Cycles left between release and deadline, or the release for clusters sent late on purpose
  function automatic int urgency(cluster_t item);
    if (item.deadline == NoDeadline ||
        item.release_cycle + cluster_transfers(item) - 1 > item.deadline) begin
      return item.release_cycle;
    end
    return item.deadline;
  endfunction

  function automatic bit on_time(cluster_t item);
    return item.deadline != NoDeadline &&
        item.release_cycle + cluster_transfers(item) - 1 <= item.deadline;
  endfunction

  // Order two clusters by deadline, then by push order
  function automatic bit sooner(cluster_t first, cluster_t second);
    if (urgency(first) != urgency(second)) return urgency(first) < urgency(second);
    return first.order < second.order;
  endfunction

  // Count on-time clusters of a port that miss their deadline with ready held high
  // The replay follows the same choice as the driver below, so it is exact while the
  // block keeps ready high. It also leaves the strips it sends late in replay_late_strips.
  function automatic int replay_misses(int port);
    return replay_port(layer_queue[2*port], layer_queue[2*port+1], started[2*port],
                       started[2*port+1], next_strip[2*port], next_strip[2*port+1],
                       rst ? -1 : current_layer[port] - 2 * port, int'(cycle_count),
                       replay_late_strips);
  endfunction

  // Replay the two layer queues of one port from cycle now
  // It takes the port's state as arguments and is kept out of line, because push_cluster calls
  // it three times and is itself inlined into every test that sends a cluster.
  function automatic int replay_port(cluster_t queue_0[$], cluster_t queue_1[$], bit started_0,
                                     bit started_1, int next_0, int next_1, int presented,
                                     int now, output int late_strips_out);
    /*verilator no_inline_task*/
    cluster_t items[$];
    int item_layer[$];
    int strips_left[$];
    bit item_started[$];
    int misses = 0;
    int remaining = 0;
    int chosen;
    int earliest;
    int carried;
    late_strips_out = 0;

    // Copy the queues of the port's layers
    foreach (queue_0[i]) begin
      items.push_back(queue_0[i]);
      item_layer.push_back(0);
      item_started.push_back(i == 0 && started_0);
      strips_left.push_back((i == 0 && started_0) ? queue_0[i].last_strip - next_0 + 1 :
                                queue_0[i].last_strip - queue_0[i].first_strip + 1);
      remaining++;
    end
    foreach (queue_1[i]) begin
      items.push_back(queue_1[i]);
      item_layer.push_back(1);
      item_started.push_back(i == 0 && started_1);
      strips_left.push_back((i == 0 && started_1) ? queue_1[i].last_strip - next_1 + 1 :
                                queue_1[i].last_strip - queue_1[i].first_strip + 1);
      remaining++;
    end

    // Retire the transfer presented in this cycle
    if (presented >= 0) begin
      foreach (items[i]) begin
        if (item_layer[i] == presented && item_started[i]) begin
          carried = (strips_left[i] > 1) ? 2 : 1;
          strips_left[i] -= carried;
          if (on_time(items[i]) && now > items[i].deadline) late_strips_out += carried;
          if (strips_left[i] == 0) begin
            remaining--;
            item_started[i] = 0;
            if (on_time(items[i]) && now > items[i].deadline) misses++;
          end
        end
      end
    end

    // Step cycle by cycle until every cluster has left
    while (remaining > 0) begin
      now++;
      chosen = -1;
      earliest = -1;
      foreach (items[i]) begin
        bit layer_busy = 0;
        if (strips_left[i] == 0) continue;
        if (!item_started[i]) begin
          foreach (items[j]) if (item_started[j] && item_layer[j] == item_layer[i]) layer_busy = 1;
          if (layer_busy) continue;
          if (items[i].release_cycle > now) begin
            if (earliest < 0 || items[i].release_cycle < earliest)
              earliest = items[i].release_cycle;
            continue;
          end
        end
        if (chosen < 0 || sooner(items[i], items[chosen])) chosen = i;
      end
      if (chosen < 0) begin
        if (earliest > now) now = earliest - 1;
        continue;
      end
      item_started[chosen] = 1;
      carried = (strips_left[chosen] > 1) ? 2 : 1;
      strips_left[chosen] -= carried;
      if (on_time(items[chosen]) && now > items[chosen].deadline) late_strips_out += carried;
      if (strips_left[chosen] == 0) begin
        remaining--;
        item_started[chosen] = 0;
        if (on_time(items[chosen]) && now > items[chosen].deadline) misses++;
      end
    end
    return misses;
  endfunction

  // Tell whether no order at all can meet a deadline of a port
  function automatic bit beyond_bandwidth(int port, int deadline, bit keep_arrivals);
    return port_beyond_bandwidth(layer_queue[2*port], layer_queue[2*port+1], started[2*port],
                                 started[2*port+1], next_strip[2*port], next_strip[2*port+1],
                                 int'(cycle_count), deadline, keep_arrivals);
  endfunction

  // Every interval from a possible start to the deadline must hold the transfers that can start
  // in it and are due by the deadline. A transfer starts no earlier than its own crossing, or with
  // keep_arrivals no earlier than its cluster's release. Failing that bound is independent of
  // the order the model picks and of the rule that keeps a cluster's strips together.
  function automatic bit port_beyond_bandwidth(cluster_t queue_0[$], cluster_t queue_1[$],
                                               bit started_0, bit started_1, int next_0,
                                               int next_1, int now, int deadline,
                                               bit keep_arrivals);
    /*verilator no_inline_task*/
    cluster_t items[$];
    bit item_started[$];
    int item_next[$];
    int starts[$];
    int demand;
    int left;
    int start;

    // Gather both layers
    foreach (queue_0[i]) begin
      items.push_back(queue_0[i]);
      item_started.push_back(i == 0 && started_0);
      item_next.push_back(next_0);
    end
    foreach (queue_1[i]) begin
      items.push_back(queue_1[i]);
      item_started.push_back(i == 0 && started_1);
      item_next.push_back(next_1);
    end

    // Check every interval
    starts.push_back(now);
    foreach (items[i]) begin
      start = keep_arrivals ? items[i].release_cycle : items[i].deadline - WindowLast;
      if (start > now) starts.push_back(start);
    end
    foreach (starts[k]) begin
      demand = 0;
      foreach (items[i]) begin
        if (!on_time(items[i]) || items[i].deadline > deadline) continue;
        start = keep_arrivals ? items[i].release_cycle : items[i].deadline - WindowLast;
        if (start < now || item_started[i]) start = now;
        if (start < starts[k]) continue;
        left = item_started[i] ? transfers_for(items[i].last_strip - item_next[i] + 1) :
            cluster_transfers(items[i]);
        demand += left;
      end
      if (demand > deadline - starts[k] + 1) return 1;
    end
    return 0;
  endfunction

  // Queue one cluster for its layer
  // A cluster that would make its port miss a deadline is released earlier, down to the
  // start of its crossing, so the jitter is bounded by the time the port queue leaves.
  // Failing that, a later release inside the window is tried, because a cluster started early
  // holds its layer against a cluster of an older crossing that arrives during it. When no
  // release meets every deadline, the one with the fewest late strips is kept, and those strips
  // are counted as a bandwidth figure of the port.
  function automatic void push_cluster(int layer, int first_strip, int last_strip, int bcid,
                                       int bcr, int release_cycle, int deadline = NoDeadline);
    cluster_t item;
    int port = layer / 2;
    int position;
    int misses_before;
    int late_before;
    int earliest_release;
    int latest_release;
    int best_release;
    int best_late;
    int original_release = release_cycle;

    item.first_strip = first_strip;
    item.last_strip = last_strip;
    item.bcid = bcid;
    item.bcr = bcr;
    item.release_cycle = release_cycle;
    item.deadline = deadline;
    item.order = push_count;
    push_count++;

    misses_before = on_time(item) ? replay_misses(port) : 0;
    late_before = replay_late_strips;
    position = layer_queue[layer].size();
    layer_queue[layer].push_back(item);
    if (!on_time(item)) return;

    // Pull the release earlier until the port meets every deadline again
    earliest_release = deadline - WindowLast;
    if (earliest_release < int'(cycle_count) + 1) earliest_release = int'(cycle_count) + 1;
    best_release = original_release;
    best_late = -1;
    while (replay_misses(port) > misses_before || replay_late_strips > late_before) begin
      if (best_late < 0 || replay_late_strips < best_late) begin
        best_release = layer_queue[layer][position].release_cycle;
        best_late = replay_late_strips;
      end
      if (layer_queue[layer][position].release_cycle <= earliest_release) begin

        // Try later releases
        latest_release = deadline - cluster_transfers(item) + 1;
        for (int later = original_release + 1; later <= latest_release; later++) begin
          layer_queue[layer][position].release_cycle = later;
          if (replay_misses(port) <= misses_before && replay_late_strips <= late_before) begin
            delayed_clusters++;
            delayed_cycles += later - original_release;
            return;
          end
          if (replay_late_strips < best_late) begin
            best_release = later;
            best_late = replay_late_strips;
          end
        end

        // Count what no release of this cluster can avoid
        layer_queue[layer][position].release_cycle = earliest_release;
        unmet_clusters++;
        unmet_strips += best_late - late_before;
        if (beyond_bandwidth(port, deadline, 0)) unmet_proven++;
        if (beyond_bandwidth(port, deadline, 1)) unmet_arrivals++;
        layer_queue[layer][position].release_cycle = best_release;
        $display("frontend: port %0d cannot meet deadline %0d of a cluster pushed in cycle %0d",
                 port, deadline, cycle_count);
        $display("frontend: %0d strips of port %0d will leave after their window",
                 best_late - late_before, port);
        return;
      end
      layer_queue[layer][position].release_cycle--;
    end
    if (layer_queue[layer][position].release_cycle != original_release) begin
      advanced_clusters++;
      advanced_cycles += original_release - layer_queue[layer][position].release_cycle;
      if (original_release - layer_queue[layer][position].release_cycle > largest_advance)
        largest_advance = original_release - layer_queue[layer][position].release_cycle;
    end
  endfunction

  // Drop everything queued or presented
  function automatic void flush();
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      layer_queue[layer].delete();
      started[layer] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) current_layer[port] = -1;
  endfunction

  // Count hits not yet transferred
  function automatic int pending();
    int total = 0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) total += layer_queue[layer].size();
    return total;
  endfunction

  // Print the lateness contract figures
  function automatic void report();
    $display("frontend: %0d strips after their window, %0d clusters released earlier",
             late_strips, advanced_clusters);
    $display("frontend: %0d cycles of jitter removed, at most %0d from one cluster",
             advanced_cycles, largest_advance);
    $display("frontend: %0d clusters released later to meet every deadline, by %0d cycles",
             delayed_clusters, delayed_cycles);
    $display("frontend: %0d clusters whose port could not meet the deadline", unmet_clusters);
    $display("frontend: %0d of them in any order with their arrivals, %0d even without jitter",
             unmet_arrivals, unmet_proven);
    $display("frontend: %0d strips that the ports cannot carry within their window",
             unmet_strips);
  endfunction

  initial begin
    s_hit_valid = '0;
    s_hit_layer = '0;
    s_hit_strip = '0;
    s_hit_pair = '0;
    s_hit_bcid = '0;
    s_hit_bcr = '0;
    push_count = 0;
    late_strips = 0;
    advanced_clusters = 0;
    advanced_cycles = 0;
    largest_advance = 0;
    unmet_clusters = 0;
    unmet_strips = 0;
    unmet_proven = 0;
    unmet_arrivals = 0;
    delayed_clusters = 0;
    delayed_cycles = 0;
    replay_late_strips = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      current_layer[port] = -1;
      transfers[port] = 0;
      strips_sent[port] = 0;
      pairs_sent[port] = 0;
      stall_cycles[port] = 0;
      longest_stall[port] = 0;
      last_transfer_cycle[port] = 0;
    end
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      next_strip[layer] = 0;
      started[layer] = 0;
    end
  end

  // Drive every port independently
  always @(posedge clk) begin
    int next_cycle;
    int layer;
    int chosen_layer;
    int chosen_index;
    cluster_t head;
    cluster_t picked;
    int carried;

    next_cycle = rst ? 0 : int'(cycle_count) + 1;
    for (int port = 0; port < NUM_PORTS; port++) begin

      // Retire a transferred strip or pair
      if (!rst && s_hit_valid[port] && current_layer[port] >= 0) begin
        if (s_hit_ready[port]) begin
          layer = current_layer[port];
          head  = layer_queue[layer][0];
          carried = s_hit_pair[port] ? 2 : 1;
          $fdisplay(log_fd, "H %0d %0d %0d %0h %0h %0h %0d", cycle_count / XingCycles, port, layer,
                    next_strip[layer], head.bcid, head.bcr, s_hit_pair[port]);
          if (on_time(head) && int'(cycle_count) > head.deadline) late_strips += carried;
          transfers[port]++;
          strips_sent[port] += carried;
          if (s_hit_pair[port]) pairs_sent[port]++;
          last_transfer_cycle[port] = cycle_count;
          stall_cycles[port] = 0;
          if (next_strip[layer] + carried > head.last_strip) begin
            void'(layer_queue[layer].pop_front());
            started[layer] = 0;
          end else begin
            next_strip[layer] += carried;
          end
          current_layer[port] = -1;
        end else begin
          stall_cycles[port]++;
          if (stall_cycles[port] > longest_stall[port]) longest_stall[port] = stall_cycles[port];
        end
      end

      // Pick the most urgent released cluster of the two layers
      if (current_layer[port] < 0) begin
        chosen_layer = -1;
        chosen_index = -1;
        for (int local_layer = 0; local_layer < 2; local_layer++) begin
          layer = 2 * port + local_layer;
          if (layer >= NUM_LAYERS) continue;
          foreach (layer_queue[layer][i]) begin
            if (started[layer] && i > 0) break;
            if (!started[layer] && layer_queue[layer][i].release_cycle > next_cycle) continue;
            if (chosen_layer < 0 || sooner(layer_queue[layer][i], picked)) begin
              chosen_layer = layer;
              chosen_index = i;
              picked = layer_queue[layer][i];
            end
          end
        end

        // Move a new cluster to the head of its layer
        if (chosen_layer >= 0) begin
          layer = chosen_layer;
          if (!started[layer]) begin
            if (chosen_index > 0) begin
              layer_queue[layer].delete(chosen_index);
              layer_queue[layer].push_front(picked);
            end
            started[layer] = 1;
            next_strip[layer] = layer_queue[layer][0].first_strip;
          end
          current_layer[port] = layer;
        end
      end

      // Present the chosen strip, paired with the next one of its cluster
      if (current_layer[port] >= 0) begin
        layer = current_layer[port];
        head  = layer_queue[layer][0];
        s_hit_valid[port] <= 1'b1;
        s_hit_layer[port] <= layer[0];
        s_hit_strip[port*STRIP_W+:STRIP_W] <= STRIP_W'(next_strip[layer]);
        s_hit_pair[port] <= next_strip[layer] < head.last_strip;
        s_hit_bcid[port*12+:12] <= 12'(head.bcid);
        s_hit_bcr[port*3+:3] <= 3'(head.bcr);
      end else begin
        s_hit_valid[port] <= 1'b0;
      end
    end
  end

endmodule

/* verilator coverage_on */
