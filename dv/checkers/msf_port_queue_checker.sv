// Port queue checker

module msf_port_queue_checker #(
    parameter DEPTH   = 32,
    parameter PTR_W   = 5,
    parameter WRITES  = 3,
    parameter COUNT_W = 2
) (
    input               clk,
    input               rst,
    input [COUNT_W-1:0] wr_count,
    input               rd_valid,
    input               rd_pop,
    input [    PTR_W:0] level
);

  wire [PTR_W+1:0] fill_after;

  assign fill_after = {1'b0, level} + {{(PTR_W + 2 - COUNT_W) {1'b0}}, wr_count};

  // Never write more slots than the queue has ports
  assert property (@(posedge clk) disable iff (rst) wr_count <= WRITES)
  else $error("port queue: %0d writes in one cycle", wr_count);

  // Never overflow
  assert property (@(posedge clk) disable iff (rst) fill_after <= (DEPTH + rd_pop))
  else $error("port queue: overflow, level %0d writes %0d pop %0d", level, wr_count, rd_pop);

  // Never underflow
  assert property (@(posedge clk) disable iff (rst) rd_pop |-> rd_valid)
  else $error("port queue: pop of an empty queue");

  // Keep the level in range
  assert property (@(posedge clk) disable iff (rst) level <= DEPTH)
  else $error("port queue: level %0d", level);

endmodule

bind msf_port_queue msf_port_queue_checker #(
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .WRITES (WRITES),
    .COUNT_W(COUNT_W)
) u_port_queue_checker (
    .clk     (clk),
    .rst     (rst),
    .wr_count(wr_count),
    .rd_valid(rd_valid),
    .rd_pop  (rd_pop),
    .level   (level)
);
