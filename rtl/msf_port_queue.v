// Port cluster queue

`include "msf_defs.vh"

module msf_port_queue #(
    parameter WIDTH   = 24,
    parameter DEPTH   = `MSF_FIFO_DEPTH,
    parameter PTR_W   = `MSF_FIFO_PTR_W,
    parameter WRITES  = 4,
    parameter COUNT_W = 3
) (
    input                     clk,
    input                     rst,
    input                     flush,
    input  [     COUNT_W-1:0] wr_count,
    input  [WRITES*WIDTH-1:0] wr_data,
    output                    rd_valid,
    output [       WIDTH-1:0] rd_follow,
    input                     rd_pop,
    output [         PTR_W:0] level,
    output [       PTR_W-1:0] write_pointer,
    output [       PTR_W-1:0] read_pointer,
    output [             2:0] mismatch
);

  reg     [WIDTH-1:0] mem                [0:DEPTH-1];
  wire    [PTR_W-1:0] wr_ptr_reg;
  reg     [PTR_W-1:0] wr_ptr_next;
  wire    [PTR_W-1:0] rd_ptr_reg;
  reg     [PTR_W-1:0] rd_ptr_next;
  wire    [  PTR_W:0] level_reg;
  reg     [  PTR_W:0] level_next;
  wire    [PTR_W-1:0] second_ptr;
  wire                follow_from_memory;
  integer             slot;

  // Store the entries of this cycle in order
  always @(posedge clk) begin
    for (slot = 0; slot < WRITES; slot = slot + 1) begin
      if (slot < wr_count) begin
        mem[wr_ptr_reg+slot[PTR_W-1:0]] <= wr_data[slot*WIDTH+:WIDTH];
      end
    end
  end

  // Advance pointers and level, or empty the queue on a flush
  always @* begin
    wr_ptr_next = wr_ptr_reg + {{(PTR_W - COUNT_W) {1'b0}}, wr_count};
    rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, rd_pop};
    level_next  = level_reg + {{(PTR_W + 1 - COUNT_W) {1'b0}}, wr_count};
    level_next  = level_next - {{PTR_W{1'b0}}, rd_pop};
    if (flush) begin
      rd_ptr_next = wr_ptr_reg;
      wr_ptr_next = wr_ptr_reg;
      level_next  = {(PTR_W + 1) {1'b0}};
    end
  end

  // Voted pointers and level
  msf_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_wr_ptr (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (wr_ptr_next),
      .q       (wr_ptr_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_rd_ptr (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (rd_ptr_next),
      .q       (rd_ptr_reg),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(PTR_W + 1)
  ) u_level (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (level_next),
      .q       (level_reg),
      .mismatch(mismatch[2])
  );

  // Offer the entry that becomes the head when the head is popped, which is
  // the second entry or, with at most one queued, slot 0 of the write stage.
  // That slot also fills an empty queue. The head register is in the merge.
  assign second_ptr = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign follow_from_memory = (level_reg > {{PTR_W{1'b0}}, 1'b1});
  assign rd_follow = follow_from_memory ? mem[second_ptr] : wr_data[0+:WIDTH];

  assign rd_valid = (level_reg != {(PTR_W + 1) {1'b0}});
  assign level    = level_reg;
  assign write_pointer = wr_ptr_reg;
  assign read_pointer  = rd_ptr_reg;

endmodule
