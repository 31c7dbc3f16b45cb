// Intake port checker

module msf_intake_port_checker #(
    parameter NUM_STRIPS = 512,
    parameter STRIP_W    = 9,
    parameter CENT_W     = 12,
    parameter ENTRY_W    = 24
) (
    input                 clk,
    input                 rst,
    input                 resync_load,
    input                 s_hit_valid,
    input                 s_hit_ready,
    input                 s_hit_layer,
    input [  STRIP_W-1:0] s_hit_strip,
    input                 s_hit_pair,
    input [         11:0] s_hit_bcid,
    input [          2:0] s_hit_bcr,
    input                 init_busy,
    input [          7:0] first_live,
    input                 capture_valid,
    input                 capture_discard,
    input [  STRIP_W-1:0] capture_strip,
    input                 capture_pair,
    input                 request_valid,
    input                 request_pair,
    input                 mask_rd_pair,
    input                 late_valid,
    input                 late_pair,
    input                 oow_valid,
    input                 oow_pair,
    input                 pair_last_valid,
    input [          5:0] queue_level,
    input [          2:0] write_count,
    input [4*ENTRY_W-1:0] write_entry,
    input                 build_valid,
    input                 build_pair,
    input [  STRIP_W-1:0] build_strip,
    input [  STRIP_W-1:0] build_next_strip,
    input                 marker_write,
    input [          1:0] open_valid,
    input [          7:0] cluster_width,
    input [  STRIP_W-1:0] open_first_0,
    input [  STRIP_W-1:0] open_last_0,
    input [  STRIP_W-1:0] open_first_1,
    input [  STRIP_W-1:0] open_last_1,
    input                 build_close,
    input [          7:0] build_seq,
    input [          7:0] build_close_seq,
    input                 table_err_valid,
    input                 mask_rd_err
);

  localparam SEQ_W = 8;
  localparam SEQ_LSB = CENT_W + 2;
  localparam MARKER_BIT = CENT_W + 10;
  localparam PARITY_BIT = CENT_W + 11;
  localparam BANK_BIT = CENT_W + 1;
  localparam DEPTH = 32;
  localparam WRITES = 4;
  localparam [STRIP_W-1:0] LAST_STRIP = STRIP_W'(NUM_STRIPS - 1);

  // Entries owed above which ready must be low
  localparam READY_LIMIT = 20;

  reg                 marker_seen_reg;
  reg     [SEQ_W-1:0] marker_seq_reg;
  reg                 marker_now;
  reg     [SEQ_W-1:0] marker_now_seq;
  reg                 order_error;
  reg                 parity_error;
  reg     [SEQ_W-1:0] distance;
  wire    [SEQ_W-1:0] build_distance;
  integer             slot;
  integer             owed;
  wire                narrow;

  // Ready is low in reset and during initialization
  assert property (@(posedge clk) rst |-> !s_hit_ready)
  else $error("intake: ready high in reset");

  assert property (@(posedge clk) disable iff (rst) init_busy |-> !s_hit_ready)
  else $error("intake: ready high during initialization");

  // Ready rises with the first live crossing
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      init_busy
  ) && !init_busy |-> s_hit_ready)
  else $error("intake: ready low in the first live cycle");

  // Ready stays high while the queue has ample room. The pipeline, the
  // write stage and the open clusters can owe up to 15 entries.
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      !init_busy
  ) && ($past(
      queue_level
  ) <= READY_LIMIT - 15) |-> s_hit_ready)
  else $error("intake: ready low with room in the queue");

  // Count every entry that the port may still write without a new transfer.
  // A pair owes a second entry only while a bank has a maximum width of 1.
  assign narrow = (cluster_width[3:0] <= 4'd1) || (cluster_width[7:4] <= 4'd1);

  always @* begin
    owed = queue_level + write_count + open_valid[0] + open_valid[1] + marker_write;
    owed = owed + (capture_valid ? 1 + (capture_pair && narrow) : 0);
    owed = owed + (request_valid ? 1 + (request_pair && narrow) : 0);
    owed = owed + (build_valid ? 1 + (build_pair && narrow) : 0);
    owed = owed + ((s_hit_valid && s_hit_ready) ? 1 + (s_hit_pair && narrow) : 0);
  end

  // Ready is low whenever the margin is not met
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      !resync_load && (owed > READY_LIMIT)
  ) |-> !s_hit_ready)
  else $error("intake: ready high with %0d entries owed", $past(owed));

  // The front end holds a waiting hit
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      s_hit_valid && !s_hit_ready
  ) |-> s_hit_valid && $stable(
      s_hit_layer
  ) && $stable(
      s_hit_strip
  ) && $stable(
      s_hit_pair
  ) && $stable(
      s_hit_bcid
  ) && $stable(
      s_hit_bcr
  ))
  else $error("intake: front end dropped or changed a waiting hit");

  // Every captured hit is accepted or dropped exactly once
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      capture_valid && !capture_discard && !resync_load
  ) |-> $onehot(
      {request_valid, late_valid, oow_valid}
  ))
  else $error("intake: hit not classified once");

  // A hit transferred before a resync is counted or removed, never queued
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      capture_valid && (capture_discard || resync_load)
  ) |-> !request_valid && !(late_valid && oow_valid))
  else $error("intake: hit of a discarded crossing kept");

  // Nothing of a discarded crossing survives the resync
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      resync_load
  ) |-> (queue_level == '0) && (write_count == '0) && !build_valid && !request_valid)
  else $error("intake: entries left after a resync");

  // Table errors only for hits in the cluster stage
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && table_err_valid |-> $past(
      build_valid && mask_rd_err
  ))
  else $error("intake: table error without a hit");

  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && $past(
      !capture_valid
  ) |-> !(request_valid || late_valid || oow_valid || pair_last_valid))
  else $error("intake: classification without a hit");

  // A dropped pair counts two hits, but a pair at the last strip only one
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> request_pair == $past(
      capture_valid && capture_pair && (capture_strip != LAST_STRIP)
  ))
  else $error("intake: pair bit lost or invented");

  assert property (@(posedge clk) disable iff (rst)
      (late_pair == (late_valid && request_pair)) && (oow_pair == (oow_valid && request_pair)))
  else $error("intake: dropped pair counted as %0d hits", 1 + (late_pair || oow_pair));

  // A pair at the last strip is counted and taken as one hit
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> pair_last_valid == $past(
      capture_valid && capture_pair && (capture_strip == LAST_STRIP)
  ))
  else $error("intake: pair at the last strip not counted once");

  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && mask_rd_pair |-> $past(
      capture_valid && capture_pair && (capture_strip != LAST_STRIP)
  ))
  else $error("intake: mask of a second strip requested without a pair");

  assert property (@(posedge clk) disable iff (rst)
      build_valid && build_pair |-> (build_strip != LAST_STRIP) && (build_next_strip == build_strip + 1'b1))
  else $error("intake: pair at strip %0d wraps", build_strip);

  // An open cluster never wraps into strip 0
  assert property (@(posedge clk) disable iff (rst) open_valid[0] |-> open_first_0 <= open_last_0)
  else $error("intake: layer 0 cluster %0d to %0d", open_first_0, open_last_0);

  assert property (@(posedge clk) disable iff (rst) open_valid[1] |-> open_first_1 <= open_last_1)
  else $error("intake: layer 1 cluster %0d to %0d", open_first_1, open_last_1);

  // Scan the queue writes of this cycle
  always @* begin
    marker_now     = 1'b0;
    marker_now_seq = {SEQ_W{1'b0}};
    order_error    = 1'b0;
    parity_error   = 1'b0;
    distance       = {SEQ_W{1'b0}};
    for (slot = 0; slot < WRITES; slot = slot + 1) begin
      if (slot < write_count) begin
        if (^write_entry[slot*ENTRY_W+BANK_BIT+:PARITY_BIT-BANK_BIT+1]) begin
          parity_error = 1'b1;
        end
        distance = write_entry[slot*ENTRY_W+SEQ_LSB+:SEQ_W] - marker_seq_reg;
        if (marker_now) begin
          order_error = 1'b1;
        end
        if (write_entry[slot*ENTRY_W+MARKER_BIT]) begin
          marker_now = 1'b1;
          marker_now_seq = write_entry[slot*ENTRY_W+SEQ_LSB+:SEQ_W];
          if (marker_seen_reg && (distance != 8'd1)) begin
            order_error = 1'b1;
          end
          if (!marker_seen_reg && (marker_now_seq != first_live)) begin
            order_error = 1'b1;
          end
        end else if (marker_seen_reg && (distance[SEQ_W-1] || (distance == 8'd0))) begin
          order_error = 1'b1;
        end
      end
    end
  end

  // Markers of a discarded crossing are never written, so start over
  always @(posedge clk) begin
    if (rst || resync_load) begin
      marker_seen_reg <= 1'b0;
      marker_seq_reg  <= {SEQ_W{1'b0}};
    end else if (marker_now) begin
      marker_seen_reg <= 1'b1;
      marker_seq_reg  <= marker_now_seq;
    end
  end

  // A hit in the build stage during a close belongs to a later crossing
  assign build_distance = build_seq - build_close_seq;

  assert property (@(posedge clk) disable iff (rst)
      build_valid && build_close |-> !build_distance[SEQ_W-1] && (build_distance != 8'd0))
  else $error("intake: hit of crossing %0d meets the close of %0d", build_seq, build_close_seq);

  // Never write more than four entries
  assert property (@(posedge clk) disable iff (rst) write_count <= WRITES)
  else $error("intake: %0d queue writes in one cycle", write_count);

  // Markers come one per crossing after the clusters of their crossing
  assert property (@(posedge clk) disable iff (rst) !order_error)
  else $error("intake: marker order broken");

  assert property (@(posedge clk) disable iff (rst) !parity_error)
  else $error("intake: entry written with bad parity");

endmodule

bind msf_intake_port msf_intake_port_checker #(
    .NUM_STRIPS(NUM_STRIPS),
    .STRIP_W   (STRIP_W),
    .CENT_W    (CENT_W),
    .ENTRY_W   (ENTRY_W)
) u_intake_port_checker (
    .clk             (clk),
    .rst             (rst),
    .resync_load     (resync_load),
    .s_hit_valid     (s_hit_valid),
    .s_hit_ready     (s_hit_ready),
    .s_hit_layer     (s_hit_layer),
    .s_hit_strip     (s_hit_strip),
    .s_hit_pair      (s_hit_pair),
    .s_hit_bcid      (s_hit_bcid),
    .s_hit_bcr       (s_hit_bcr),
    .init_busy       (init_busy),
    .first_live      (first_live),
    .capture_valid   (capture_valid_reg),
    .capture_discard (capture_discard_reg),
    .capture_strip   (capture_strip_reg),
    .capture_pair    (capture_pair_reg),
    .request_valid   (request_valid_reg),
    .request_pair    (request_pair_reg),
    .mask_rd_pair    (mask_rd_pair),
    .late_valid      (late_valid_reg),
    .late_pair       (late_pair_reg),
    .oow_valid       (oow_valid_reg),
    .oow_pair        (oow_pair_reg),
    .pair_last_valid (pair_last_valid_reg),
    .queue_level     (queue_level),
    .write_count     (write_count_reg),
    .write_entry     (write_entry_reg),
    .build_valid     (build_valid_reg),
    .build_pair      (build_pair_reg),
    .build_strip     (build_strip_reg),
    .build_next_strip(build_next_strip_reg),
    .marker_write    (marker_write),
    .open_valid      (open_valid),
    .cluster_width   (cluster_width),
    .open_first_0    (gen_layer[0].open_first_reg),
    .open_last_0     (gen_layer[0].open_last_reg),
    .open_first_1    (gen_layer[1].open_first_reg),
    .open_last_1     (gen_layer[1].open_last_reg),
    .build_close     (build_close_reg),
    .build_seq       (build_seq_reg),
    .build_close_seq (build_close_seq_reg),
    .table_err_valid (table_err_valid),
    .mask_rd_err     (mask_rd_err)
);
