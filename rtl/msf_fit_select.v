// Nearest hit in a road

`include "msf_defs.vh"

module msf_fit_select #(
    parameter HB_SLOTS = 8,
    parameter CENT_W   = 12,
    parameter CENTRE_W = CENT_W + 2
) (
    input                               clk,
    input  signed [       CENTRE_W-1:0] road_centre,
    input         [    `MSF_ROAD_W-1:0] road_width,
    input         [       HB_SLOTS-1:0] slot_valid,
    input         [HB_SLOTS*CENT_W-1:0] slot_centroid,
    output                              hit,
    output        [         CENT_W-1:0] centroid
);

  // A key orders hits by distance from the road centre, then hits below the
  // centre ahead of hits above it, so the lower centroid wins a tie.
  localparam KEY_W = `MSF_ROAD_W + 1;

  // Measure the distance of every slot
  reg signed [CENTRE_W-1:0] diff;
  reg [CENTRE_W-1:0] distance;
  reg [HB_SLOTS-1:0] in_road_next;
  reg [HB_SLOTS*KEY_W-1:0] key_next;
  reg [HB_SLOTS-1:0] in_road_reg;
  reg [HB_SLOTS*KEY_W-1:0] key_reg;

  always @(*) begin : distances
    integer slot;
    in_road_next = {HB_SLOTS{1'b0}};
    key_next = {HB_SLOTS * KEY_W{1'b0}};
    for (slot = 0; slot < HB_SLOTS; slot = slot + 1) begin
      diff = $signed({2'b00, slot_centroid[slot*CENT_W+:CENT_W]}) - road_centre;
      distance = diff[CENTRE_W-1] ? -diff : diff;
      in_road_next[slot] = slot_valid[slot] && distance <= {{(CENTRE_W - `MSF_ROAD_W) {1'b0}}, road_width};
      key_next[slot*KEY_W+:KEY_W] = {distance[`MSF_ROAD_W-1:0], ~diff[CENTRE_W-1] && diff != 0};
    end
  end

  always @(posedge clk) begin
    in_road_reg <= in_road_next;
    key_reg <= key_next;
  end

  // Pick the slot that beats every other slot in the road
  reg [HB_SLOTS-1:0] pick;
  reg [CENT_W-1:0] centroid_next;
  reg [KEY_W-1:0] own_key;
  reg [KEY_W-1:0] other_key;
  reg hit_reg;
  reg [CENT_W-1:0] centroid_reg;

  always @(*) begin : picks
    integer slot;
    integer other;
    pick = in_road_reg;
    for (slot = 0; slot < HB_SLOTS; slot = slot + 1) begin
      own_key = key_reg[slot*KEY_W+:KEY_W];
      for (other = 0; other < HB_SLOTS; other = other + 1) begin
        other_key = key_reg[other*KEY_W+:KEY_W];
        if (other < slot) begin
          if (in_road_reg[other] && other_key <= own_key) begin
            pick[slot] = 1'b0;
          end
        end else if (other > slot) begin
          if (in_road_reg[other] && other_key < own_key) begin
            pick[slot] = 1'b0;
          end
        end
      end
    end
  end

  // Select the chosen centroid
  // The hit-buffer output is read again one cycle after the distance stage.
  // This is safe because the fitter holds the read crossing for nine cycles.
  always @(*) begin : chosen
    integer slot;
    centroid_next = {CENT_W{1'b0}};
    for (slot = 0; slot < HB_SLOTS; slot = slot + 1) begin
      centroid_next = centroid_next | ({CENT_W{pick[slot]}} & slot_centroid[slot*CENT_W+:CENT_W]);
    end
  end

  always @(posedge clk) begin
    hit_reg <= |in_road_reg;
    centroid_reg <= centroid_next;
  end

  assign hit = hit_reg;
  assign centroid = centroid_reg;

endmodule
