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
    output [       WIDTH-1:0] rd_data,
    input                     rd_pop,
    output [         PTR_W:0] level,
    output [       PTR_W-1:0] write_pointer,
    output [       PTR_W-1:0] read_pointer,
    output [             2:0] mismatch
);

  reg     [WIDTH-1:0] mem              [0:DEPTH-1];
  wire    [PTR_W-1:0] wr_ptr_reg;
  reg     [PTR_W-1:0] wr_ptr_next;
  wire    [PTR_W-1:0] rd_ptr_reg;
  reg     [PTR_W-1:0] rd_ptr_next;
  wire    [  PTR_W:0] level_reg;
  reg     [  PTR_W:0] level_next;
  reg     [WIDTH-1:0] head_reg;
  reg     [WIDTH-1:0] head_next;
  wire    [PTR_W-1:0] second_ptr;
  wire                head_from_memory;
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

  // Keep a registered copy of the head entry, so that the pop decision does
  // not wait for the array read. The next head is the entry after a popped
  // one or, when the queue runs empty, the first entry written now.
  assign second_ptr = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign head_from_memory = (level_reg > {{PTR_W{1'b0}}, rd_pop});

  always @* begin
    if (head_from_memory) begin
      head_next = rd_pop ? mem[second_ptr] : head_reg;
    end else begin
      head_next = wr_data[0+:WIDTH];
    end
  end

  always @(posedge clk) begin
    head_reg <= head_next;
  end

  assign rd_valid = (level_reg != {(PTR_W + 1) {1'b0}});
  assign rd_data  = head_reg;
  assign level    = level_reg;
  assign write_pointer = wr_ptr_reg;
  assign read_pointer  = rd_ptr_reg;

endmodule
