// Strip mask and offset tables

`include "msf_defs.vh"

module msf_config_tables #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS = 4,
    parameter NUM_SLOPES = 64,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter OFFSET_W = CENT_W + 1,
    parameter MASK_WORD_INDEX_W = $clog2(2 * NUM_LAYERS * NUM_STRIPS / `MSF_MASK_WORD_W),
    parameter OFFSET_INDEX_W = $clog2(2 * NUM_LAYERS * NUM_SLOPES),
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W
) (
    input                                                  clk,
    input                                                  rst,
    input                                                  scrub_enable,
    input                                                  copy_start,
    input                                                  copy_from,
    input      [                    MASK_WORD_INDEX_W-2:0] access_mask_word,
    input      [                                      2:0] access_mask_lane,
    input      [                       OFFSET_INDEX_W-1:0] access_offset_item,
    input                                                  access_offset_high,
    input      [                                      7:0] access_data,
    input                                                  mask_wr_en,
    input                                                  offset_wr_en,
    output     [                                      7:0] access_mask_byte,
    output     [                             OFFSET_W-1:0] access_offset_value,
    input      [                            NUM_PORTS-1:0] mask_rd_bank,
    input      [                    NUM_PORTS*LAYER_W-1:0] mask_rd_layer,
    input      [                    NUM_PORTS*STRIP_W-1:0] mask_rd_strip,
    input      [                            NUM_PORTS-1:0] mask_rd_pair,
    output reg [                          2*NUM_PORTS-1:0] mask_rd_bit,
    output reg [                            NUM_PORTS-1:0] mask_rd_err,
    output     [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets,
    output                                                 mask_scrub_fixed,
    output                                                 mask_scrub_double,
    output                                                 offset_scrub_fixed,
    output                                                 offset_scrub_double,
    output     [                                      5:0] mismatch
);

  localparam WORD_W = `MSF_MASK_WORD_W;
  localparam MASK_CHECK_W = `MSF_ECC_MASK_W;
  localparam OFFSET_CHECK_W = `MSF_ECC_OFFSET_W;
  localparam MASK_CODE_W = WORD_W + MASK_CHECK_W;
  localparam MASK_WORDS = 2 * NUM_LAYERS * NUM_STRIPS / WORD_W;
  localparam TABLE_WORDS = MASK_WORDS / 2;
  localparam TABLE_HALF = TABLE_WORDS / 2;
  localparam TABLE_INDEX_W = MASK_WORD_INDEX_W - 1;
  localparam HALF_STRIP_W = STRIP_W - 1;
  localparam BIT_W = $clog2(WORD_W);
  localparam OFFSET_ITEMS = 2 * NUM_LAYERS * NUM_SLOPES;
  localparam OFFSET_HALF = OFFSET_ITEMS / 2;
  localparam integer MASK_LAST_INDEX = MASK_WORDS - 1;
  localparam integer OFFSET_LAST_INDEX = OFFSET_ITEMS - 1;
  localparam [MASK_WORD_INDEX_W-1:0] MASK_LAST = MASK_LAST_INDEX[MASK_WORD_INDEX_W-1:0];
  localparam [OFFSET_INDEX_W-1:0] OFFSET_LAST = OFFSET_LAST_INDEX[OFFSET_INDEX_W-1:0];
  localparam MASK_SCRUB_W = 1 + MASK_WORD_INDEX_W;
  localparam OFFSET_SCRUB_W = 1 + OFFSET_INDEX_W;
  localparam MASK_PENDING_W = 1 + TABLE_INDEX_W + 2 * WORD_W;
  localparam OFFSET_PENDING_W = 1 + OFFSET_INDEX_W + OFFSET_W;

  // Codeword arrays. Strip 2i of a layer is bit i of the even-strip table and
  // strip 2i + 1 bit i of the odd-strip table.
  reg [MASK_CODE_W-1:0] mask_even_mem[0:TABLE_WORDS-1];
  reg [MASK_CODE_W-1:0] mask_odd_mem[0:TABLE_WORDS-1];
  reg [OFFSET_CODE_W-1:0] offset_mem[0:OFFSET_ITEMS-1];

  integer index;

  // Decode the words addressed by the register bus
  wire [WORD_W-1:0] access_even_data;
  wire [WORD_W-1:0] access_odd_data;
  wire [OFFSET_W-1:0] access_offset_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // A register access returns the corrected data and counts nothing.
  wire access_even_single;
  wire access_even_double;
  wire access_odd_single;
  wire access_odd_double;
  wire access_offset_single;
  wire access_offset_double;
  /* verilator lint_on UNUSEDSIGNAL */

  msf_secded_dec #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_access_even_dec (
      .code(mask_even_mem[access_mask_word]),
      .data(access_even_data),
      .single_err(access_even_single),
      .double_err(access_even_double)
  );

  msf_secded_dec #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_access_odd_dec (
      .code(mask_odd_mem[access_mask_word]),
      .data(access_odd_data),
      .single_err(access_odd_single),
      .double_err(access_odd_double)
  );

  msf_secded_dec #(
      .DATA_W (OFFSET_W),
      .CHECK_W(OFFSET_CHECK_W)
  ) u_access_offset_dec (
      .code(offset_mem[access_offset_item]),
      .data(access_offset_data),
      .single_err(access_offset_single),
      .double_err(access_offset_double)
  );

  // Pending second halves of table byte writes
  wire mask_pending_valid;
  wire [TABLE_INDEX_W-1:0] mask_pending_word;
  wire [WORD_W-1:0] even_pending_data;
  wire [WORD_W-1:0] odd_pending_data;
  wire offset_pending_valid;
  wire [OFFSET_INDEX_W-1:0] offset_pending_item;
  wire [OFFSET_W-1:0] offset_pending_data;
  wire [5:0] vote_mismatch;

  // Take a word still waiting for its write from the pending stage, so a read
  // or a second write in the next cycle sees the first write
  wire mask_forward = mask_pending_valid && mask_pending_word == access_mask_word;
  wire offset_forward = offset_pending_valid && offset_pending_item == access_offset_item;
  wire [WORD_W-1:0] access_even_word = mask_forward ? even_pending_data : access_even_data;
  wire [WORD_W-1:0] access_odd_word = mask_forward ? odd_pending_data : access_odd_data;
  wire [OFFSET_W-1:0] access_offset_word = offset_forward ? offset_pending_data :
      access_offset_data;

  // Interleave the even and odd nibbles of the register byte
  wire [3:0] access_even_nibble = access_even_word[access_mask_lane*4+:4];
  wire [3:0] access_odd_nibble = access_odd_word[access_mask_lane*4+:4];
  wire [3:0] write_even_nibble = {access_data[6], access_data[4], access_data[2], access_data[0]};
  wire [3:0] write_odd_nibble = {access_data[7], access_data[5], access_data[3], access_data[1]};

  assign access_mask_byte = {
    access_odd_nibble[3],
    access_even_nibble[3],
    access_odd_nibble[2],
    access_even_nibble[2],
    access_odd_nibble[1],
    access_even_nibble[1],
    access_odd_nibble[0],
    access_even_nibble[0]
  };
  assign access_offset_value = access_offset_word;

  // Merge the written byte in the first cycle of a write
  reg [WORD_W-1:0] even_merged;
  reg [WORD_W-1:0] odd_merged;
  wire [OFFSET_W-1:0] offset_merged = access_offset_high ?
      {access_data[OFFSET_W-9:0], access_offset_word[7:0]} :
      {access_offset_word[OFFSET_W-1:8], access_data};

  always @(*) begin
    even_merged = access_even_word;
    odd_merged = access_odd_word;
    even_merged[access_mask_lane*4+:4] = write_even_nibble;
    odd_merged[access_mask_lane*4+:4] = write_odd_nibble;
  end

  // Hold the merged words for one cycle. They are plain data and carry the
  // write enable and address, so they are voted.
  msf_tmr_reg #(
      .WIDTH(MASK_PENDING_W)
  ) u_mask_pending (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({mask_wr_en, access_mask_word, even_merged, odd_merged}),
      .q({mask_pending_valid, mask_pending_word, even_pending_data, odd_pending_data}),
      .mismatch(vote_mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(OFFSET_PENDING_W)
  ) u_offset_pending (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({offset_wr_en, access_offset_item, offset_merged}),
      .q({offset_pending_valid, offset_pending_item, offset_pending_data}),
      .mismatch(vote_mismatch[5])
  );

  // Encode in the second cycle
  wire [  MASK_CODE_W-1:0] even_wr_code;
  wire [  MASK_CODE_W-1:0] odd_wr_code;
  wire [OFFSET_CODE_W-1:0] offset_wr_code;

  msf_secded_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_even_wr_enc (
      .data(even_pending_data),
      .code(even_wr_code)
  );

  msf_secded_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_odd_wr_enc (
      .data(odd_pending_data),
      .code(odd_wr_code)
  );

  msf_secded_enc #(
      .DATA_W (OFFSET_W),
      .CHECK_W(OFFSET_CHECK_W)
  ) u_offset_wr_enc (
      .data(offset_pending_data),
      .code(offset_wr_code)
  );

  // Scrub pointers and pipelines
  wire mask_write_now = copy_start || mask_pending_valid;
  wire offset_write_now = copy_start || offset_pending_valid;

  wire [MASK_WORD_INDEX_W-1:0] mask_scrub_ptr;
  wire [MASK_SCRUB_W-1:0] mask_scrub_stage;
  wire [OFFSET_INDEX_W-1:0] offset_scrub_ptr;
  wire [OFFSET_SCRUB_W-1:0] offset_scrub_stage;

  wire mask_scrub_valid = mask_scrub_stage[MASK_SCRUB_W-1];
  wire [MASK_WORD_INDEX_W-1:0] mask_scrub_index = mask_scrub_stage[MASK_WORD_INDEX_W-1:0];
  wire [TABLE_INDEX_W-1:0] mask_scrub_word = mask_scrub_index[MASK_WORD_INDEX_W-1:1];
  wire mask_scrub_odd = mask_scrub_index[0];
  wire offset_scrub_valid = offset_scrub_stage[OFFSET_SCRUB_W-1];
  wire [OFFSET_INDEX_W-1:0] offset_scrub_index = offset_scrub_stage[OFFSET_INDEX_W-1:0];

  // A table write in the cycle of a read or a write-back would be lost, so
  // the scrub reads only in cycles without one and drops a word whose
  // write-back meets one, rewinding to that word.
  wire mask_scrub_read = scrub_enable && !mask_write_now;
  wire mask_scrub_cancel = mask_scrub_valid && mask_write_now;
  wire offset_scrub_read = scrub_enable && !offset_write_now;
  wire offset_scrub_cancel = offset_scrub_valid && offset_write_now;

  wire [MASK_WORD_INDEX_W-1:0] mask_scrub_ptr_next = mask_scrub_cancel ? mask_scrub_index :
      !mask_scrub_read ? mask_scrub_ptr :
      (mask_scrub_ptr == MASK_LAST) ? {MASK_WORD_INDEX_W{1'b0}} :
      mask_scrub_ptr + {{(MASK_WORD_INDEX_W - 1) {1'b0}}, 1'b1};
  wire [OFFSET_INDEX_W-1:0] offset_scrub_ptr_next = offset_scrub_cancel ? offset_scrub_index :
      !offset_scrub_read ? offset_scrub_ptr :
      (offset_scrub_ptr == OFFSET_LAST) ? {OFFSET_INDEX_W{1'b0}} :
      offset_scrub_ptr + {{(OFFSET_INDEX_W - 1) {1'b0}}, 1'b1};

  msf_tmr_reg #(
      .WIDTH(MASK_WORD_INDEX_W)
  ) u_mask_scrub_ptr (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(mask_scrub_ptr_next),
      .q(mask_scrub_ptr),
      .mismatch(vote_mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(MASK_SCRUB_W)
  ) u_mask_scrub_stage (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({mask_scrub_read, mask_scrub_ptr}),
      .q(mask_scrub_stage),
      .mismatch(vote_mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(OFFSET_INDEX_W)
  ) u_offset_scrub_ptr (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(offset_scrub_ptr_next),
      .q(offset_scrub_ptr),
      .mismatch(vote_mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(OFFSET_SCRUB_W)
  ) u_offset_scrub_stage (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({offset_scrub_read, offset_scrub_ptr}),
      .q(offset_scrub_stage),
      .mismatch(vote_mismatch[3])
  );

  assign mismatch = vote_mismatch;

  // Hold the word read by the scrub. It is a codeword, so it is not voted.
  reg [  MASK_CODE_W-1:0] mask_scrub_code_reg;
  reg [OFFSET_CODE_W-1:0] offset_scrub_code_reg;

  always @(posedge clk) begin
    if (rst) begin
      mask_scrub_code_reg   <= {MASK_CODE_W{1'b0}};
      offset_scrub_code_reg <= {OFFSET_CODE_W{1'b0}};
    end else begin
      if (mask_scrub_read) begin
        mask_scrub_code_reg <= mask_scrub_ptr[0] ? mask_odd_mem[mask_scrub_ptr[MASK_WORD_INDEX_W-1:1]] :
            mask_even_mem[mask_scrub_ptr[MASK_WORD_INDEX_W-1:1]];
      end
      if (offset_scrub_read) begin
        offset_scrub_code_reg <= offset_mem[offset_scrub_ptr];
      end
    end
  end

  // Correct the scrubbed words
  wire [WORD_W-1:0] mask_scrub_data;
  wire mask_scrub_single;
  wire mask_scrub_double_err;
  wire [MASK_CODE_W-1:0] mask_scrub_code;
  wire [OFFSET_W-1:0] offset_scrub_data;
  wire offset_scrub_single;
  wire offset_scrub_double_err;
  wire [OFFSET_CODE_W-1:0] offset_scrub_code;

  msf_secded_dec #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_mask_scrub_dec (
      .code(mask_scrub_code_reg),
      .data(mask_scrub_data),
      .single_err(mask_scrub_single),
      .double_err(mask_scrub_double_err)
  );

  msf_secded_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(MASK_CHECK_W)
  ) u_mask_scrub_enc (
      .data(mask_scrub_data),
      .code(mask_scrub_code)
  );

  msf_secded_dec #(
      .DATA_W (OFFSET_W),
      .CHECK_W(OFFSET_CHECK_W)
  ) u_offset_scrub_dec (
      .code(offset_scrub_code_reg),
      .data(offset_scrub_data),
      .single_err(offset_scrub_single),
      .double_err(offset_scrub_double_err)
  );

  msf_secded_enc #(
      .DATA_W (OFFSET_W),
      .CHECK_W(OFFSET_CHECK_W)
  ) u_offset_scrub_enc (
      .data(offset_scrub_data),
      .code(offset_scrub_code)
  );

  wire mask_scrub_done = mask_scrub_valid && !mask_write_now;
  wire offset_scrub_done = offset_scrub_valid && !offset_write_now;

  assign mask_scrub_fixed = mask_scrub_done && mask_scrub_single;
  assign mask_scrub_double = mask_scrub_done && mask_scrub_double_err;
  assign offset_scrub_fixed = offset_scrub_done && offset_scrub_single;
  assign offset_scrub_double = offset_scrub_done && offset_scrub_double_err;

  // Write the strip masks. A register byte lands in both tables at once.
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < TABLE_WORDS; index = index + 1) begin
        mask_even_mem[index] <= {MASK_CODE_W{1'b0}};
        mask_odd_mem[index]  <= {MASK_CODE_W{1'b0}};
      end
    end else if (copy_start) begin
      for (index = 0; index < TABLE_HALF; index = index + 1) begin
        if (copy_from) begin
          mask_even_mem[index] <= mask_even_mem[index+TABLE_HALF];
          mask_odd_mem[index]  <= mask_odd_mem[index+TABLE_HALF];
        end else begin
          mask_even_mem[index+TABLE_HALF] <= mask_even_mem[index];
          mask_odd_mem[index+TABLE_HALF]  <= mask_odd_mem[index];
        end
      end
    end else if (mask_pending_valid) begin
      mask_even_mem[mask_pending_word] <= even_wr_code;
      mask_odd_mem[mask_pending_word]  <= odd_wr_code;
    end else if (mask_scrub_fixed) begin
      if (mask_scrub_odd) begin
        mask_odd_mem[mask_scrub_word] <= mask_scrub_code;
      end else begin
        mask_even_mem[mask_scrub_word] <= mask_scrub_code;
      end
    end
  end

  // Write the offsets
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < OFFSET_ITEMS; index = index + 1) begin
        offset_mem[index] <= {OFFSET_CODE_W{1'b0}};
      end
    end else if (copy_start) begin
      for (index = 0; index < OFFSET_HALF; index = index + 1) begin
        if (copy_from) begin
          offset_mem[index] <= offset_mem[index+OFFSET_HALF];
        end else begin
          offset_mem[index+OFFSET_HALF] <= offset_mem[index];
        end
      end
    end else if (offset_pending_valid) begin
      offset_mem[offset_pending_item] <= offset_wr_code;
    end else if (offset_scrub_fixed) begin
      offset_mem[offset_scrub_index] <= offset_scrub_code;
    end
  end

  // Read the mask bits of strips s and s + 1 per port. Strip s + 1 sits in
  // the other table, at half-strip (s + 1) / 2, so one word of each table
  // covers both strips of a pair.
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_mask_port
      wire [LAYER_W-1:0] layer = mask_rd_layer[port*LAYER_W+:LAYER_W];
      wire [STRIP_W-1:0] strip = mask_rd_strip[port*STRIP_W+:STRIP_W];
      wire first_odd = strip[0];
      wire pair = mask_rd_pair[port];
      wire [HALF_STRIP_W-1:0] odd_half = strip[STRIP_W-1:1];
      wire [HALF_STRIP_W-1:0] even_half = strip[STRIP_W-1:1] + {{(HALF_STRIP_W - 1) {1'b0}}, first_odd};
      wire [TABLE_INDEX_W-1:0] even_word;
      wire [TABLE_INDEX_W-1:0] odd_word;

      // Select the word of the layer, none when a layer fits one word (64 strips)
      if (HALF_STRIP_W > BIT_W) begin : g_word_field
        assign even_word = {mask_rd_bank[port], layer, even_half[HALF_STRIP_W-1:BIT_W]};
        assign odd_word  = {mask_rd_bank[port], layer, odd_half[HALF_STRIP_W-1:BIT_W]};
      end else begin : g_one_word
        assign even_word = {mask_rd_bank[port], layer};
        assign odd_word  = {mask_rd_bank[port], layer};
      end

      wire [WORD_W-1:0] even_data;
      wire [WORD_W-1:0] odd_data;
      /* verilator lint_off UNUSEDSIGNAL */
      // Datapath reads correct single errors without reporting them.
      wire even_single;
      wire odd_single;
      /* verilator lint_on UNUSEDSIGNAL */
      wire even_double;
      wire odd_double;
      wire even_bit = even_data[even_half[BIT_W-1:0]];
      wire odd_bit = odd_data[odd_half[BIT_W-1:0]];

      msf_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(MASK_CHECK_W)
      ) u_even_rd_dec (
          .code(mask_even_mem[even_word]),
          .data(even_data),
          .single_err(even_single),
          .double_err(even_double)
      );

      msf_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(MASK_CHECK_W)
      ) u_odd_rd_dec (
          .code(mask_odd_mem[odd_word]),
          .data(odd_data),
          .single_err(odd_single),
          .double_err(odd_double)
      );

      // Flag a double error only in a word the request needs
      always @(posedge clk) begin
        if (rst) begin
          mask_rd_bit[2*port]   <= 1'b0;
          mask_rd_bit[2*port+1] <= 1'b0;
          mask_rd_err[port]     <= 1'b0;
        end else if (first_odd) begin
          mask_rd_bit[2*port]   <= odd_bit;
          mask_rd_bit[2*port+1] <= pair && even_bit;
          mask_rd_err[port]     <= odd_double || (pair && even_double);
        end else begin
          mask_rd_bit[2*port]   <= even_bit;
          mask_rd_bit[2*port+1] <= pair && odd_bit;
          mask_rd_err[port]     <= even_double || (pair && odd_double);
        end
      end
    end
  endgenerate

  // Flatten the offset codewords
  genvar item;
  generate
    for (item = 0; item < OFFSET_ITEMS; item = item + 1) begin : g_offset
      assign offsets[item*OFFSET_CODE_W+:OFFSET_CODE_W] = offset_mem[item];
    end
  endgenerate

endmodule
