// Register read pipeline

`include "msf_defs.vh"

module msf_config_read #(
    parameter COEF_ADDR_W = 9
) (
    input                        clk,
    input                        rst,
    input                        req_rd,
    input                        target_none,
    input                        target_wide,
    input                        target_coef,
    input  [                3:0] target_byte,
    input  [     `MSF_CNT_W-1:0] target_value,
    input  [    COEF_ADDR_W-1:0] coef_addr,
    input                        coef_rd_valid,
    input  [`MSF_COEF_SET_W-1:0] coef_rd_data,
    output                       decode,
    output                       rd_issue,
    output [    COEF_ADDR_W-1:0] rd_issue_addr,
    output [                7:0] reg_rd_data,
    output                       reg_rd_done,
    output [                1:0] mismatch
);

  localparam CNT_W = `MSF_CNT_W;
  localparam COEF_SET_W = `MSF_COEF_SET_W;

  // Read reply kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] K_ZERO = 2'd0;
  localparam [KIND_W-1:0] K_SINGLE = 2'd1;
  localparam [KIND_W-1:0] K_CAPTURE = 2'd2;
  localparam [KIND_W-1:0] K_CAPTURED = 2'd3;

  // Read states
  localparam RD_STATE_W = 3;
  localparam [RD_STATE_W-1:0] RD_IDLE = 3'd0;
  localparam [RD_STATE_W-1:0] RD_DECODE = 3'd1;
  localparam [RD_STATE_W-1:0] RD_WAIT_RAM = 3'd2;
  localparam [RD_STATE_W-1:0] RD_RAM = 3'd3;
  localparam [RD_STATE_W-1:0] RD_REPLY = 3'd4;

  localparam READ_W = RD_STATE_W + KIND_W + 4 + COEF_ADDR_W + CNT_W + 8 + 1;

  wire [RD_STATE_W-1:0] rd_state_reg;
  reg [RD_STATE_W-1:0] rd_state_next;
  wire [KIND_W-1:0] rd_kind_reg;
  wire [3:0] rd_byte_reg;
  wire [COEF_ADDR_W-1:0] rd_coef_addr_reg;
  wire [CNT_W-1:0] rd_value_reg;
  wire [COEF_SET_W-1:0] capture_reg;
  reg [COEF_SET_W-1:0] capture_next;
  wire [7:0] rd_data_reg;
  reg [7:0] rd_data_next;
  wire rd_done_reg;
  reg rd_done_next;

  assign decode = rd_state_reg == RD_DECODE;

  // Share the coefficient RAM read port. A register read takes it only in a
  // cycle without a fitter read, because the fitter is never stalled. The
  // fitter reads at most four cycles in a row, one per segment, so the read
  // still ends within eight cycles.
  wire rd_coef_first = decode && target_coef && (target_byte == 4'd0);

  assign rd_issue = (rd_coef_first || (rd_state_reg == RD_WAIT_RAM)) && !coef_rd_valid;
  assign rd_issue_addr = (rd_state_reg == RD_WAIT_RAM) ? rd_coef_addr_reg : coef_addr;

  // Classify the reply
  reg [KIND_W-1:0] target_kind;

  always @(*) begin
    if (target_none) begin
      target_kind = K_ZERO;
    end else if (!target_wide) begin
      target_kind = K_SINGLE;
    end else if (target_byte == 4'd0) begin
      target_kind = K_CAPTURE;
    end else begin
      target_kind = K_CAPTURED;
    end
  end

  // Step the read pipeline
  wire [COEF_SET_W-1:0] reply_value = (rd_state_reg == RD_RAM) ? coef_rd_data :
      {{(COEF_SET_W - CNT_W) {1'b0}}, rd_value_reg};

  always @(*) begin
    rd_state_next = rd_state_reg;
    capture_next  = capture_reg;
    rd_data_next  = rd_data_reg;
    rd_done_next  = 1'b0;
    case (rd_state_reg)
      RD_IDLE: begin
        if (req_rd) begin
          rd_state_next = RD_DECODE;
        end
      end
      RD_DECODE: begin
        if (rd_coef_first) begin
          rd_state_next = rd_issue ? RD_RAM : RD_WAIT_RAM;
        end else begin
          rd_state_next = RD_REPLY;
        end
      end
      RD_WAIT_RAM: begin
        if (rd_issue) begin
          rd_state_next = RD_RAM;
        end
      end
      RD_RAM, RD_REPLY: begin
        rd_state_next = RD_IDLE;
        rd_done_next  = 1'b1;
        case (rd_kind_reg)
          K_SINGLE: rd_data_next = reply_value[7:0];
          K_CAPTURE: begin
            rd_data_next = reply_value[7:0];
            capture_next = reply_value;
          end
          K_CAPTURED: rd_data_next = capture_reg[rd_byte_reg*8+:8];
          default: rd_data_next = 8'd0;
        endcase
      end
      default: rd_state_next = RD_IDLE;
    endcase
  end

  // Hold the decoded read
  msf_tmr_reg #(
      .WIDTH(READ_W)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        rd_state_next,
        decode ? target_kind : rd_kind_reg,
        decode ? target_byte : rd_byte_reg,
        decode ? coef_addr : rd_coef_addr_reg,
        decode ? target_value : rd_value_reg,
        rd_data_next,
        rd_done_next
      }),
      .q({
        rd_state_reg,
        rd_kind_reg,
        rd_byte_reg,
        rd_coef_addr_reg,
        rd_value_reg,
        rd_data_reg,
        rd_done_reg
      }),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(COEF_SET_W)
  ) u_capture (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(capture_next),
      .q(capture_reg),
      .mismatch(mismatch[1])
  );

  assign reg_rd_data = rd_data_reg;
  assign reg_rd_done = rd_done_reg;

endmodule
