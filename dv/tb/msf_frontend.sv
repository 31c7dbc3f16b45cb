// Chamber front-end model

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
    cluster_t items[$];
    int item_layer[$];
    int strips_left[$];
    bit item_started[$];
    int now = int'(cycle_count);
    int misses = 0;
    int remaining = 0;
    int chosen;
    int earliest;
    int carried;
    replay_late_strips = 0;

    // Copy the queues of the port's layers
    for (int local_layer = 0; local_layer < 2; local_layer++) begin
      int layer = 2 * port + local_layer;
      if (layer >= NUM_LAYERS) continue;
      foreach (layer_queue[layer][i]) begin
        items.push_back(layer_queue[layer][i]);
        item_layer.push_back(layer);
        item_started.push_back(i == 0 && started[layer]);
        strips_left.push_back((i == 0 && started[layer]) ?
                                  layer_queue[layer][i].last_strip - next_strip[layer] + 1 :
                                  layer_queue[layer][i].last_strip -
                                  layer_queue[layer][i].first_strip + 1);
        remaining++;
      end
    end

    // Retire the transfer presented in this cycle
    if (!rst && current_layer[port] >= 0) begin
      foreach (items[i]) begin
        if (item_layer[i] == current_layer[port] && item_started[i]) begin
          carried = (strips_left[i] > 1) ? 2 : 1;
          strips_left[i] -= carried;
          if (on_time(items[i]) && now > items[i].deadline) replay_late_strips += carried;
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
      if (on_time(items[chosen]) && now > items[chosen].deadline) replay_late_strips += carried;
      if (strips_left[chosen] == 0) begin
        remaining--;
        item_started[chosen] = 0;
        if (on_time(items[chosen]) && now > items[chosen].deadline) misses++;
      end
    end
    return misses;
  endfunction

  // Tell whether no order at all can meet a deadline of a port
  // Every interval from a possible start to the deadline must hold the transfers that can start
  // in it and are due by the deadline. A transfer starts no earlier than its own crossing, or with
  // keep_arrivals no earlier than its cluster's release. Failing that bound is independent of
  // the order the model picks and of the rule that keeps a cluster's strips together.
  function automatic bit beyond_bandwidth(int port, int deadline, bit keep_arrivals);
    int now = int'(cycle_count);
    int starts[$];
    int demand;
    int left;
    int start;
    starts.push_back(now);
    for (int local_layer = 0; local_layer < 2; local_layer++) begin
      int layer = 2 * port + local_layer;
      if (layer >= NUM_LAYERS) continue;
      foreach (layer_queue[layer][i]) begin
        start = keep_arrivals ? layer_queue[layer][i].release_cycle :
            layer_queue[layer][i].deadline - WindowLast;
        if (start > now) starts.push_back(start);
      end
    end
    foreach (starts[k]) begin
      demand = 0;
      for (int local_layer = 0; local_layer < 2; local_layer++) begin
        int layer = 2 * port + local_layer;
        if (layer >= NUM_LAYERS) continue;
        foreach (layer_queue[layer][i]) begin
          cluster_t item = layer_queue[layer][i];
          if (!on_time(item) || item.deadline > deadline) continue;
          start = keep_arrivals ? item.release_cycle : item.deadline - WindowLast;
          if (start < now || (i == 0 && started[layer])) start = now;
          if (start < starts[k]) continue;
          left = (i == 0 && started[layer]) ?
              transfers_for(item.last_strip - next_strip[layer] + 1) : cluster_transfers(item);
          demand += left;
        end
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
