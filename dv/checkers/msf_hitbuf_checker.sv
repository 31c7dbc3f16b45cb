// Hit buffer checker

`include "msf_defs.vh"

module msf_hitbuf_checker #(
    parameter NUM_LAYERS = 8,
    parameter HB_SLOTS   = 8,
    parameter FILL_W     = 4
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           resync_load,
    input logic [         `MSF_SEQ_W-1:0] seq,
    input logic                           s_clu_valid,
    input logic [         `MSF_SEQ_W-1:0] s_clu_seq,
    input logic [         `MSF_SEQ_W-1:0] rd_seq,
    input logic [NUM_LAYERS*HB_SLOTS-1:0] rd_valid,
    input logic                           ovf_valid,
    input logic [         `MSF_SEQ_W-1:0] ovf_seq,
    input logic [             FILL_W-1:0] wr_fill,
    input logic                           wr_room
);

  // Writes
  a_write_in_flight :
  assert property (@(posedge clk) disable iff (rst)
      s_clu_valid |-> `MSF_SEQ_W'(seq - s_clu_seq) < `MSF_HB_BANKS);

  a_write_not_read :
  assert property (@(posedge clk) disable iff (rst) s_clu_valid |-> s_clu_seq != rd_seq);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (rst) s_clu_valid |-> int'(wr_fill) <= HB_SLOTS);

  // Overflow reports
  a_overflow_reported :
  assert property (@(posedge clk) disable iff (rst)
      s_clu_valid && !resync_load && !wr_room |=> ovf_valid && ovf_seq == $past(
      s_clu_seq
  ));

  a_overflow_cause :
  assert property (@(posedge clk) disable iff (rst)
      ovf_valid |-> $past(s_clu_valid && !resync_load && !wr_room));

  // Read slots fill from slot 0
  genvar layer;
  generate
    for (layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
      wire [HB_SLOTS-1:0] slots = rd_valid[layer*HB_SLOTS+:HB_SLOTS];

      a_read_contiguous :
      assert property (@(posedge clk) disable iff (rst) (slots & (slots + 1'b1)) == '0);
    end
  endgenerate

endmodule

bind msf_hitbuf msf_hitbuf_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .HB_SLOTS  (HB_SLOTS),
    .FILL_W    (FILL_W)
) u_hitbuf_checker (
    .clk        (clk),
    .rst        (rst),
    .resync_load(resync_load_reg),
    .seq        (seq),
    .s_clu_valid(s_clu_valid),
    .s_clu_seq  (s_clu_seq),
    .rd_seq     (rd_seq),
    .rd_valid   (rd_valid),
    .ovf_valid  (ovf_valid),
    .ovf_seq    (ovf_seq),
    .wr_fill    (wr_fill),
    .wr_room    (wr_room)
);
