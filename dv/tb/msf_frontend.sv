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
    output reg [     NUM_PORTS*12-1:0] s_hit_bcid,
    output reg [      NUM_PORTS*3-1:0] s_hit_bcr
);

  import msf_tb_pkg::*;

  typedef struct {
    int first_strip;
    int last_strip;
    int bcid;
    int bcr;
    int release_cycle;
  } cluster_t;

  // One queue per layer, in release order
  cluster_t layer_queue[NUM_LAYERS][$];
  int next_strip[NUM_LAYERS];
  bit started[NUM_LAYERS];
  int current_layer[NUM_PORTS];

  // Port statistics
  int transfers[NUM_PORTS];
  int stall_cycles[NUM_PORTS];
  int longest_stall[NUM_PORTS];
  int last_transfer_cycle[NUM_PORTS];

  // Queue one cluster for its layer
  function automatic void push_cluster(int layer, int first_strip, int last_strip, int bcid,
                                       int bcr, int release_cycle);
    cluster_t item;
    int position;
    item.first_strip = first_strip;
    item.last_strip = last_strip;
    item.bcid = bcid;
    item.bcr = bcr;
    item.release_cycle = release_cycle;

    // Keep a started cluster at the head so its strips stay together
    position = layer_queue[layer].size();
    while (position > (started[layer] ? 1 : 0) &&
           layer_queue[layer][position-1].release_cycle > release_cycle) begin
      position--;
    end
    layer_queue[layer].insert(position, item);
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

  initial begin
    s_hit_valid = '0;
    s_hit_layer = '0;
    s_hit_strip = '0;
    s_hit_bcid  = '0;
    s_hit_bcr   = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      current_layer[port] = -1;
      transfers[port] = 0;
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
    int candidates[2];
    int count;
    cluster_t head;

    next_cycle = rst ? 0 : int'(cycle_count) + 1;
    for (int port = 0; port < NUM_PORTS; port++) begin

      // Retire a transferred hit
      if (!rst && s_hit_valid[port] && current_layer[port] >= 0) begin
        if (s_hit_ready[port]) begin
          layer = current_layer[port];
          head  = layer_queue[layer][0];
          $fdisplay(log_fd, "H %0d %0d %0d %0h %0h %0h", cycle_count / XingCycles, port, layer,
                    next_strip[layer], head.bcid, head.bcr);
          transfers[port]++;
          last_transfer_cycle[port] = cycle_count;
          stall_cycles[port] = 0;
          if (next_strip[layer] == head.last_strip) begin
            void'(layer_queue[layer].pop_front());
            started[layer] = 0;
          end else begin
            next_strip[layer]++;
          end
          current_layer[port] = -1;
        end else begin
          stall_cycles[port]++;
          if (stall_cycles[port] > longest_stall[port]) longest_stall[port] = stall_cycles[port];
        end
      end

      // Pick the next hit among the two layers of the port
      if (current_layer[port] < 0) begin
        count = 0;
        for (int local_layer = 0; local_layer < 2; local_layer++) begin
          layer = 2 * port + local_layer;
          if (layer < NUM_LAYERS && layer_queue[layer].size() > 0 &&
              layer_queue[layer][0].release_cycle <= next_cycle) begin
            candidates[count] = layer;
            count++;
          end
        end
        if (count > 0) begin
          layer = candidates[(count>1)?$urandom_range(1, 0) : 0];
          if (!started[layer]) begin
            started[layer] = 1;
            next_strip[layer] = layer_queue[layer][0].first_strip;
          end
          current_layer[port] = layer;
        end
      end

      // Present the chosen hit
      if (current_layer[port] >= 0) begin
        layer = current_layer[port];
        head  = layer_queue[layer][0];
        s_hit_valid[port] <= 1'b1;
        s_hit_layer[port] <= layer[0];
        s_hit_strip[port*STRIP_W+:STRIP_W] <= STRIP_W'(next_strip[layer]);
        s_hit_bcid[port*12+:12] <= 12'(head.bcid);
        s_hit_bcr[port*3+:3] <= 3'(head.bcr);
      end else begin
        s_hit_valid[port] <= 1'b0;
      end
    end
  end

endmodule
