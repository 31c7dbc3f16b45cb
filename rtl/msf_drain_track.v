// Port drain tracking

`include "msf_defs.vh"

module msf_drain_track #(
    parameter ENTRY_W = 24,
    parameter CENT_W  = 12,
    parameter PTR_W   = 5,
    parameter WRITES  = 4,
    parameter COUNT_W = 3
) (
    input                         clk,
    input                         rst,
    input                         resync_load,
    input                         marker_valid,
    input  [    `MSF_TRACK_W-1:0] marker_slot,
    input  [         COUNT_W-1:0] write_count,
    input  [  WRITES*ENTRY_W-1:0] write_entry,
    input  [           PTR_W-1:0] write_pointer,
    input  [           PTR_W-1:0] read_pointer,
    input  [             PTR_W:0] level,
    output [`MSF_TRACK_SLOTS-1:0] marker_drained,
    output                        mismatch
);

  localparam TRACK_SLOTS = `MSF_TRACK_SLOTS;
  localparam TRACK_W = `MSF_TRACK_W;
  localparam integer TRACK_REUSE_XINGS = TRACK_SLOTS / 2;
  localparam [TRACK_W-1:0] TRACK_REUSE = TRACK_REUSE_XINGS[TRACK_W-1:0];
  localparam STATE_W = TRACK_SLOTS * (2 + PTR_W);
  localparam ENTRY_SEQ_LSB = `MSF_ENTRY_SEQ_LSB(CENT_W);
  localparam ENTRY_MARKER_BIT = `MSF_ENTRY_MARKER_BIT(CENT_W);

  wire    [      TRACK_SLOTS-1:0] marked_reg;
  wire    [      TRACK_SLOTS-1:0] held_reg;
  wire    [TRACK_SLOTS*PTR_W-1:0] last_reg;
  reg     [      TRACK_SLOTS-1:0] marked_next;
  reg     [      TRACK_SLOTS-1:0] held_next;
  reg     [TRACK_SLOTS*PTR_W-1:0] last_next;
  reg     [          TRACK_W-1:0] slot;
  reg     [          TRACK_W-1:0] reuse_slot;
  reg     [          ENTRY_W-1:0] entry;
  reg     [      TRACK_SLOTS-1:0] queued;
  reg     [            PTR_W-1:0] distance;
  integer                         write_index;
  integer                         check;

  // Keep, for each crossing, the queue slot of its last cluster and whether
  // that cluster is still queued. A slot is freed when the marker of the
  // crossing eight later is written, which is after its own crossing has
  // closed and before the crossing that reuses it writes a cluster.
  always @* begin
    marked_next = marked_reg;
    last_next   = last_reg;
    entry       = {ENTRY_W{1'b0}};
    slot        = marker_slot;
    reuse_slot  = slot + TRACK_REUSE;

    // Release slots whose last cluster has left the queue
    held_next   = queued;

    // Note the marker and free the slot of the crossing eight later
    if (marker_valid) begin
      marked_next[slot] = 1'b1;
      marked_next[reuse_slot] = 1'b0;
      held_next[reuse_slot] = 1'b0;
    end

    // Record the clusters written in this cycle
    for (write_index = 0; write_index < WRITES; write_index = write_index + 1) begin
      entry = write_entry[write_index*ENTRY_W+:ENTRY_W];
      if ((write_index < write_count) && !entry[ENTRY_MARKER_BIT]) begin
        slot = entry[ENTRY_SEQ_LSB+:TRACK_W];
        held_next[slot] = 1'b1;
        last_next[slot*PTR_W+:PTR_W] = write_pointer + write_index[PTR_W-1:0];
      end
    end

    if (resync_load) begin
      marked_next = {TRACK_SLOTS{1'b0}};
      held_next   = {TRACK_SLOTS{1'b0}};
    end
  end

  // Vote the tracking, because a wrong slot would close a crossing before
  // its last cluster has left
  msf_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_track (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({marked_next, held_next, last_next}),
      .q       ({marked_reg, held_reg, last_reg}),
      .mismatch(mismatch)
  );

  // Report a crossing drained as soon as its last cluster has left
  always @* begin
    for (check = 0; check < TRACK_SLOTS; check = check + 1) begin
      distance = last_reg[check*PTR_W+:PTR_W] - read_pointer;
      queued[check] = held_reg[check] && ({1'b0, distance} < level);
    end
  end

  assign marker_drained = marked_reg & ~queued;

endmodule
