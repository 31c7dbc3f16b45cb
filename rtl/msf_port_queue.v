// Port cluster queue

`include "msf_defs.vh"

module msf_port_queue #(
    parameter WIDTH   = 24,
    parameter DEPTH   = `MSF_FIFO_DEPTH,
    parameter PTR_W   = `MSF_FIFO_PTR_W,
    parameter WRITES  = 3,
    parameter COUNT_W = 2
) (
    input                     clk,
    input                     rst,
    input  [     COUNT_W-1:0] wr_count,
    input  [WRITES*WIDTH-1:0] wr_data,
    output                    rd_valid,
    output [       WIDTH-1:0] rd_data,
    input                     rd_pop,
    output [         PTR_W:0] level
);

  reg     [WIDTH-1:0] mem         [0:DEPTH-1];
  reg     [PTR_W-1:0] wr_ptr_reg;
  reg     [PTR_W-1:0] wr_ptr_next;
  reg     [PTR_W-1:0] rd_ptr_reg;
  reg     [PTR_W-1:0] rd_ptr_next;
  reg     [  PTR_W:0] level_reg;
  reg     [  PTR_W:0] level_next;
  integer             slot;

  // Store the entries of this cycle in order
  always @(posedge clk) begin
    for (slot = 0; slot < WRITES; slot = slot + 1) begin
      if (slot < wr_count) begin
        mem[wr_ptr_reg+slot[PTR_W-1:0]] <= wr_data[slot*WIDTH+:WIDTH];
      end
    end
  end

  // Advance pointers and level
  always @* begin
    wr_ptr_next = wr_ptr_reg + {{(PTR_W - COUNT_W) {1'b0}}, wr_count};
    rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, rd_pop};
    level_next  = level_reg + {{(PTR_W + 1 - COUNT_W) {1'b0}}, wr_count};
    level_next  = level_next - {{PTR_W{1'b0}}, rd_pop};
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      level_reg  <= level_next;
    end
  end

  assign rd_valid = (level_reg != {(PTR_W + 1) {1'b0}});
  assign rd_data  = mem[rd_ptr_reg];
  assign level    = level_reg;

endmodule
