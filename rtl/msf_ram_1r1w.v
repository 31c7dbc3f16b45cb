// Dual-port RAM wrapper

module msf_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 128,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input                   clk,
    input                   wr_en,
    input      [ADDR_W-1:0] wr_addr,
    input      [ WIDTH-1:0] wr_data,
    input                   rd_en,
    input      [ADDR_W-1:0] rd_addr,
    output reg [ WIDTH-1:0] rd_data
);

`ifdef MSF_ASAP7_MACROS
  // Arrays up to this size stay in flops
  localparam FLOP_LIMIT_BITS = 4096;

  // Register file macro shape, the deepest that the array fills
  localparam MACRO_DEPTH = (DEPTH >= 128) ? 128 : (DEPTH >= 64) ? 64 : 32;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH >= MACRO_DEPTH) ? DEPTH / MACRO_DEPTH : 1;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_W = COLS * MACRO_WIDTH;

  // Only power-of-two depths of at least one macro tile exactly
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT_BITS) && (DEPTH >= 32) &&
                          (DEPTH == (1 << ADDR_W));
`else
  localparam USE_MACROS = 0;
`endif

  // Simulation model of the macro behind the wrapper. A read of the word
  // written in the same cycle returns the old contents, as the macro does.
  // The array is left unused when the wrapper maps to macros.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (USE_MACROS) begin : gen_macros
`ifdef MSF_ASAP7_MACROS
      wire [PADDED_W-1:0] wr_data_padded;
      // The upper bits of the last column are padding and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_W-1:0] row_rd_data[0:ROWS-1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROWS-1:0] row_wr_en;
      wire [ROWS-1:0] row_rd_en;
      genvar row;
      genvar col;

      // Pad the last column
      if (PADDED_W > WIDTH) begin : gen_pad
        assign wr_data_padded = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};
      end else begin : gen_no_pad
        assign wr_data_padded = wr_data;
      end

      // Decode the row and register the read select
      if (ROWS > 1) begin : gen_rows
        localparam ROW_W = ADDR_W - MACRO_ADDR_W;
        reg [ROW_W-1:0] rd_row_reg;

        for (row = 0; row < ROWS; row = row + 1) begin : gen_decode
          localparam [ROW_W-1:0] ROW_INDEX = row;

          assign row_wr_en[row] = wr_en && (wr_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_INDEX);
          assign row_rd_en[row] = rd_en && (rd_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_INDEX);
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_addr[ADDR_W-1:MACRO_ADDR_W];
          end
        end

        always @(*) begin
          rd_data = row_rd_data[rd_row_reg][WIDTH-1:0];
        end
      end else begin : gen_one_row
        assign row_wr_en = wr_en;
        assign row_rd_en = rd_en;

        always @(*) begin
          rd_data = row_rd_data[0][WIDTH-1:0];
        end
      end

      // Tile rows and columns
      for (row = 0; row < ROWS; row = row + 1) begin : gen_row
        for (col = 0; col < COLS; col = col + 1) begin : gen_col
          if (MACRO_DEPTH == 128) begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO_DEPTH == 64) begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end
`endif
    end else begin : gen_flops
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
    end
  endgenerate

endmodule
