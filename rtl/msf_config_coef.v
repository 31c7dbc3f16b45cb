// Fit coefficient table

`include "msf_defs.vh"

module msf_config_coef #(
    parameter NUM_LAYERS  = 8,
    parameter COEF_ADDR_W = NUM_LAYERS + 1
) (
    input                        clk,
    input                        rst,
    input                        init_busy,
    input                        scrub_enable,
    input                        coef_rd_valid,
    input                        coef_rd_bank,
    input  [     NUM_LAYERS-1:0] coef_rd_mask,
    output [`MSF_COEF_SET_W-1:0] coef_rd_data,
    output                       coef_rd_err,
    input                        reg_rd_en,
    input  [    COEF_ADDR_W-1:0] reg_rd_addr,
    input                        commit_en,
    input  [    COEF_ADDR_W-1:0] commit_addr,
    input  [`MSF_COEF_SET_W-1:0] commit_data,
    input                        copy_begin,
    input                        copy_active,
    input                        copy_from,
    output                       copy_end,
    output                       scrub_fixed,
    output                       scrub_double,
    output [                2:0] mismatch
);

  localparam COEF_SET_W = `MSF_COEF_SET_W;
  localparam CHECK_W = `MSF_ECC_COEF_W;
  localparam CODE_W = COEF_SET_W + CHECK_W;
  localparam COEF_WORDS = 2 << NUM_LAYERS;
  localparam COPY_INDEX_W = NUM_LAYERS + 1;
  localparam [COEF_ADDR_W-1:0] LAST_WORD = {COEF_ADDR_W{1'b1}};

  // Voted state fields
  localparam INIT_W = COEF_ADDR_W + 1;
  localparam COPY_W = COPY_INDEX_W + 2 + 2 * NUM_LAYERS;
  localparam SCRUB_W = 3 * COEF_ADDR_W + 2;
  localparam VOTED_UNITS = 3;

  wire [VOTED_UNITS-1:0] vote_mismatch;

  // Initialization state
  wire [COEF_ADDR_W-1:0] init_addr;
  wire init_done_state;
  wire init_write = init_busy && !init_done_state;

  wire [INIT_W-1:0] init_next = init_write ?
      {init_addr == LAST_WORD, init_addr + {{(COEF_ADDR_W - 1) {1'b0}}, 1'b1}} :
      {init_done_state, init_addr};

  msf_tmr_reg #(
      .WIDTH(INIT_W)
  ) u_init (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(init_next),
      .q({init_done_state, init_addr}),
      .mismatch(vote_mismatch[0])
  );

  // Copy state
  wire [COPY_INDEX_W-1:0] copy_index;
  wire copy_rd_valid;
  wire copy_wr_valid;
  wire [NUM_LAYERS-1:0] copy_rd_mask;
  wire [NUM_LAYERS-1:0] copy_wr_mask;

  // Copy one word in each cycle that the fitter and the register bus leave
  // the read port free
  wire copy_reads_done = copy_index[NUM_LAYERS];
  wire copy_read = copy_active && !copy_reads_done && !coef_rd_valid && !reg_rd_en;
  wire [COEF_ADDR_W-1:0] copy_rd_addr = {copy_from, copy_index[NUM_LAYERS-1:0]};
  wire [COEF_ADDR_W-1:0] copy_wr_addr = {!copy_from, copy_wr_mask};

  assign copy_end = copy_active && copy_reads_done && !copy_rd_valid && !copy_wr_valid;

  wire [COPY_INDEX_W-1:0] copy_index_next = copy_begin ? {COPY_INDEX_W{1'b0}} :
      copy_read ? copy_index + {{(COPY_INDEX_W - 1) {1'b0}}, 1'b1} : copy_index;
  wire [NUM_LAYERS-1:0] copy_rd_mask_next = copy_read ? copy_index[NUM_LAYERS-1:0] : copy_rd_mask;
  wire [NUM_LAYERS-1:0] copy_wr_mask_next = copy_rd_valid ? copy_rd_mask : copy_wr_mask;

  msf_tmr_reg #(
      .WIDTH(COPY_W)
  ) u_copy (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({copy_index_next, copy_read, copy_rd_valid, copy_rd_mask_next, copy_wr_mask_next}),
      .q({copy_index, copy_rd_valid, copy_wr_valid, copy_rd_mask, copy_wr_mask}),
      .mismatch(vote_mismatch[1])
  );

  // Scrub state: pointer, read stage and write-back stage
  wire [COEF_ADDR_W-1:0] scrub_ptr;
  wire scrub_rd_valid;
  wire [COEF_ADDR_W-1:0] scrub_rd_index;
  wire scrub_wb_valid;
  wire [COEF_ADDR_W-1:0] scrub_wb_index;

  // Other writes own the write port, and the scrub keeps off the word it
  // holds from its read to its write-back
  wire other_write = init_write || copy_wr_valid || commit_en;
  wire scrub_read = scrub_enable && !init_busy && !copy_active && !coef_rd_valid && !reg_rd_en &&
      !other_write;
  wire scrub_wb_cancel = scrub_wb_valid && other_write;
  wire scrub_rd_cancel = scrub_rd_valid && other_write;

  wire [COEF_ADDR_W-1:0] scrub_ptr_next = scrub_wb_cancel ? scrub_wb_index :
      scrub_rd_cancel ? scrub_rd_index :
      scrub_read ? scrub_ptr + {{(COEF_ADDR_W - 1) {1'b0}}, 1'b1} : scrub_ptr;
  wire scrub_wb_valid_next = scrub_rd_valid && !scrub_rd_cancel && !scrub_wb_cancel;

  msf_tmr_reg #(
      .WIDTH(SCRUB_W)
  ) u_scrub (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({scrub_ptr_next, scrub_read, scrub_ptr, scrub_wb_valid_next, scrub_rd_index}),
      .q({scrub_ptr, scrub_rd_valid, scrub_rd_index, scrub_wb_valid, scrub_wb_index}),
      .mismatch(vote_mismatch[2])
  );

  assign mismatch = vote_mismatch;

  // Select the read, the fitter first
  wire ram_rd_en = coef_rd_valid || reg_rd_en || copy_read || scrub_read;
  wire [COEF_ADDR_W-1:0] ram_rd_addr = coef_rd_valid ? {coef_rd_bank, coef_rd_mask} :
      reg_rd_en ? reg_rd_addr : copy_read ? copy_rd_addr : scrub_ptr;
  wire [CODE_W-1:0] ram_rd_code;

  // Decode every word read
  wire [COEF_SET_W-1:0] rd_data;
  wire rd_single;
  wire rd_double;

  msf_secded_dec #(
      .DATA_W (COEF_SET_W),
      .CHECK_W(CHECK_W)
  ) u_rd_dec (
      .code(ram_rd_code),
      .data(rd_data),
      .single_err(rd_single),
      .double_err(rd_double)
  );

  assign coef_rd_data = rd_data;
  assign coef_rd_err  = rd_double;

  // Hold the copied codeword and the scrubbed data. Both are protected by
  // their code, so neither is voted.
  reg [CODE_W-1:0] copy_code_reg;
  reg [COEF_SET_W-1:0] scrub_data_reg;
  reg scrub_single_reg;
  reg scrub_double_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_code_reg <= {CODE_W{1'b0}};
      scrub_data_reg <= {COEF_SET_W{1'b0}};
      scrub_single_reg <= 1'b0;
      scrub_double_reg <= 1'b0;
    end else begin
      if (copy_rd_valid) begin
        copy_code_reg <= ram_rd_code;
      end
      if (scrub_rd_valid) begin
        scrub_data_reg   <= rd_data;
        scrub_single_reg <= rd_single;
        scrub_double_reg <= rd_double;
      end
    end
  end

  wire scrub_wb_done = scrub_wb_valid && !other_write;

  assign scrub_fixed  = scrub_wb_done && scrub_single_reg;
  assign scrub_double = scrub_wb_done && scrub_double_reg;

  // Encode register commits and corrected words
  wire [CODE_W-1:0] wr_code;

  msf_secded_enc #(
      .DATA_W (COEF_SET_W),
      .CHECK_W(CHECK_W)
  ) u_wr_enc (
      .data(commit_en ? commit_data : scrub_data_reg),
      .code(wr_code)
  );

  // Select the write. Zero is a valid codeword.
  wire ram_wr_en = init_write || copy_wr_valid || commit_en || scrub_fixed;
  wire [COEF_ADDR_W-1:0] ram_wr_addr = init_write ? init_addr :
      copy_wr_valid ? copy_wr_addr : commit_en ? commit_addr : scrub_wb_index;
  wire [CODE_W-1:0] ram_wr_data = init_write ? {CODE_W{1'b0}} :
      copy_wr_valid ? copy_code_reg : wr_code;

  msf_ram_1r1w #(
      .DEPTH(COEF_WORDS),
      .WIDTH(CODE_W)
  ) u_coef_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_code)
  );

endmodule
