// Dual-port RAM wrapper

module msf_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 128,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input                   clk,
    input                   wr_en,
    input  [ADDR_W-1:0]     wr_addr,
    input  [WIDTH-1:0]      wr_data,
    input                   rd_en,
    input  [ADDR_W-1:0]     rd_addr,
    output reg [WIDTH-1:0]  rd_data
);

  // Simulation model of the macro behind the wrapper. A read of the word
  // written in the same cycle returns the old contents, as the macro does.
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Registered read port
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
