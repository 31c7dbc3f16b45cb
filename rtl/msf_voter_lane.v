// Hough voter lane

`include "msf_defs.vh"

module msf_voter_lane #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_BINS = 128,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter BIN_W = $clog2(NUM_BINS),
    parameter OFFSET_W = CENT_W + 1,
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W,
    parameter CELL_COUNT_W = $clog2(`MSF_ACC_BANKS + 1),
    parameter NUM_CHECKS = 3,
    parameter CHECK_COUNT_W = $clog2(NUM_CHECKS + 1)
) (
    input clk,
    input rst,
    input flush,
    input op_vote,
    input op_sweep,
    input op_init,
    input op_cfg_bank,
    input [LAYER_W-1:0] op_layer,
    input [CENT_W-1:0] op_centroid,
    input [`MSF_ACC_BANK_W-1:0] op_acc_bank,
    input [`MSF_TAG_W-1:0] op_tag,
    input [BIN_W-1:0] op_visit_addr,
    input [2*NUM_LAYERS*OFFSET_CODE_W-1:0] lane_offsets,
    input [`MSF_ACC_BANKS*`MSF_TAG_W-1:0] open_tag_first,
    input [`MSF_ACC_BANKS*`MSF_TAG_W-1:0] open_tag_second,
    input [`MSF_CFG4_W-1:0] write_threshold,
    output offer_valid,
    output [BIN_W-1:0] offer_bin,
    output [NUM_LAYERS-1:0] offer_mask,
    output [`MSF_VOTE_COUNT_W-1:0] offer_count,
    output [CELL_COUNT_W-1:0] cell_errors,
    output [CHECK_COUNT_W-1:0] pipe_errors,
    output [NUM_CHECKS-1:0] stage_drop,
    output offset_error,
    output vote_mismatch
);

  localparam TAG_W = `MSF_TAG_W;
  localparam COUNT_W = `MSF_VOTE_COUNT_W;
  localparam BANK_W = `MSF_ACC_BANK_W;
  localparam NUM_BANKS = `MSF_ACC_BANKS;
  localparam THRESHOLD_W = `MSF_CFG4_W;

  // Cell {parity, tag, count, mask}, eight cells a word
  localparam CELL_W = 1 + TAG_W + COUNT_W + NUM_LAYERS;
  localparam MASK_LSB = 0;
  localparam COUNT_LSB = NUM_LAYERS;
  localparam TAG_LSB = COUNT_LSB + COUNT_W;
  localparam WORD_W = NUM_BANKS * CELL_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Intercept difference and bin, 32 eighth-strips a bin
  localparam BIN_SHIFT = 5;
  localparam DIFF_W = CENT_W + 2;
  localparam integer BIN_SPAN_VALUE = NUM_BINS << BIN_SHIFT;
  localparam [DIFF_W-2:0] BIN_SPAN = BIN_SPAN_VALUE[DIFF_W-2:0];
  localparam POP_W = $clog2(NUM_LAYERS + 1);

  // Operation kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_VOTE = 2'd0;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd1;
  localparam [KIND_W-1:0] KIND_INIT = 2'd2;

  function [POP_W-1:0] layer_count;
    input [NUM_LAYERS-1:0] mask;
    integer layer;
    begin
      layer_count = {POP_W{1'b0}};
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        layer_count = layer_count + {{(POP_W - 1) {1'b0}}, mask[layer]};
      end
    end
  endfunction

  // Read stage
  reg read_valid_reg;
  reg [KIND_W-1:0] read_kind_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [TAG_W-1:0] read_tag_reg;
  reg [BIN_W-1:0] read_visit_reg;
  reg read_parity_reg;
  reg [LAYER_W-1:0] read_layer_reg;
  reg [CENT_W-1:0] read_centroid_reg;
  reg [OFFSET_W-1:0] read_offset_reg;
  reg read_offset_error_reg;

  // Modify stage
  reg modify_valid_reg;
  reg [KIND_W-1:0] modify_kind_reg;
  reg [BIN_W-1:0] modify_addr_reg;
  reg [BANK_W-1:0] modify_bank_reg;
  reg [TAG_W-1:0] modify_tag_reg;
  reg modify_forward_write_reg;
  reg modify_forward_hold_reg;
  reg modify_parity_reg;
  reg [LAYER_W-1:0] modify_layer_reg;

  // Write stage
  reg write_valid_reg;
  reg [KIND_W-1:0] write_kind_reg;
  reg [BIN_W-1:0] write_addr_reg;
  reg [BANK_W-1:0] write_bank_reg;
  reg write_parity_reg;
  reg [WORD_W-1:0] write_data_reg;
  reg [NUM_LAYERS-1:0] write_mask_reg;
  reg [COUNT_W-1:0] write_count_reg;
  reg [CELL_COUNT_W-1:0] write_cell_errors_reg;

  // The RAM returns old data for a word read in the cycle it is written, so the
  // last word written is held for the operation two behind.
  reg [WORD_W-1:0] hold_data_reg;

  // Offer
  wire offer_valid_reg;
  reg [BIN_W-1:0] offer_bin_reg;
  reg [NUM_LAYERS-1:0] offer_mask_reg;
  reg [COUNT_W-1:0] offer_count_reg;

  wire [WORD_W-1:0] ram_rd_data;

  // Select the offset of the cluster's bank and layer
  wire [LAYER_W:0] offset_index = {op_cfg_bank, op_layer};
  wire [OFFSET_W-1:0] offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // A single error is corrected in place and never reported by a reader.
  wire offset_single;
  /* verilator lint_on UNUSEDSIGNAL */
  wire offset_double;

  // Correct the selected offset codeword
  msf_secded_dec #(
      .DATA_W (OFFSET_W),
      .CHECK_W(`MSF_ECC_OFFSET_W)
  ) u_offset_dec (
      .code(lane_offsets[offset_index*OFFSET_CODE_W+:OFFSET_CODE_W]),
      .data(offset),
      .single_err(offset_single),
      .double_err(offset_double)
  );

  // Issue the operation. The corrected offset is registered here and the
  // subtract runs in the read stage, so the decode and the subtract never
  // share a cycle.
  wire read_valid_next = op_init || op_sweep || op_vote;
  wire [KIND_W-1:0] read_kind_next = op_init ? KIND_INIT : (op_sweep ? KIND_SWEEP : KIND_VOTE);
  wire read_parity_next = ^{read_valid_next, read_kind_next, op_acc_bank, op_tag, op_visit_addr};

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      read_kind_reg <= KIND_VOTE;
      read_bank_reg <= {BANK_W{1'b0}};
      read_tag_reg <= {TAG_W{1'b0}};
      read_visit_reg <= {BIN_W{1'b0}};
      read_parity_reg <= 1'b0;
      read_offset_error_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_valid_next;
      read_kind_reg <= read_kind_next;
      read_bank_reg <= op_acc_bank;
      read_tag_reg <= op_tag;
      read_visit_reg <= op_visit_addr;
      read_parity_reg <= read_parity_next;
      read_offset_error_reg <= op_vote && offset_double;
    end
  end

  always @(posedge clk) begin
    read_layer_reg <= op_layer;
    read_centroid_reg <= op_centroid;
    read_offset_reg <= offset;
  end

  // Compute the intercept bin
  wire signed [DIFF_W-1:0] centroid_wide = {{(DIFF_W - CENT_W) {1'b0}}, read_centroid_reg};
  wire signed [DIFF_W-1:0] offset_wide = {
    {(DIFF_W - OFFSET_W) {read_offset_reg[OFFSET_W-1]}}, read_offset_reg
  };
  wire signed [DIFF_W-1:0] diff = centroid_wide - offset_wide;
  wire in_range = !diff[DIFF_W-1] && (diff[DIFF_W-2:0] < BIN_SPAN);
  wire [BIN_W-1:0] bin = diff[BIN_SHIFT+:BIN_W];

  // Check the read-stage fields and address the word
  wire read_is_vote = (read_kind_reg == KIND_VOTE);
  wire read_parity_fail = ^{read_valid_reg, read_kind_reg, read_bank_reg, read_tag_reg,
                            read_visit_reg, read_parity_reg};
  wire [BIN_W-1:0] read_addr = read_is_vote ? bin : read_visit_reg;
  wire read_live = read_valid_reg && (in_range || !read_is_vote);

  // Check the write-stage fields
  wire write_parity_fail = ^{write_valid_reg, write_kind_reg, write_addr_reg, write_bank_reg,
                             write_parity_reg};
  wire write_enable = write_valid_reg && !write_parity_fail;

  // Drop the votes in flight on a resync. Sweeps go on, because they only
  // clear cells of closed crossings.
  wire modify_valid_next = read_live && !read_parity_fail && !(flush && read_is_vote);

  // Match the word against the two operations ahead
  wire forward_write_next = modify_valid_reg && (modify_addr_reg == read_addr);
  wire forward_hold_next = write_enable && (write_addr_reg == read_addr);
  wire modify_parity_next = ^{modify_valid_next, read_kind_reg, read_addr, read_bank_reg,
                              read_tag_reg, forward_write_next, forward_hold_next};

  always @(posedge clk) begin
    if (rst) begin
      modify_valid_reg <= 1'b0;
      modify_kind_reg <= KIND_VOTE;
      modify_addr_reg <= {BIN_W{1'b0}};
      modify_bank_reg <= {BANK_W{1'b0}};
      modify_tag_reg <= {TAG_W{1'b0}};
      modify_forward_write_reg <= 1'b0;
      modify_forward_hold_reg <= 1'b0;
      modify_parity_reg <= 1'b0;
    end else begin
      modify_valid_reg <= modify_valid_next;
      modify_kind_reg <= read_kind_reg;
      modify_addr_reg <= read_addr;
      modify_bank_reg <= read_bank_reg;
      modify_tag_reg <= read_tag_reg;
      modify_forward_write_reg <= forward_write_next;
      modify_forward_hold_reg <= forward_hold_next;
      modify_parity_reg <= modify_parity_next;
    end
  end

  always @(posedge clk) begin
    modify_layer_reg <= read_layer_reg;
  end

  // Check the modify-stage fields
  wire modify_parity_fail = ^{modify_valid_reg, modify_kind_reg, modify_addr_reg,
                              modify_bank_reg, modify_tag_reg, modify_forward_write_reg,
                              modify_forward_hold_reg, modify_parity_reg};

  // Take the newest copy of the word. A suppressed write is not forwarded, so the
  // operation behind it sees the word the RAM still holds.
  reg [WORD_W-1:0] base_word;

  always @* begin
    if (modify_forward_write_reg && write_enable) begin
      base_word = write_data_reg;
    end else if (modify_forward_hold_reg) begin
      base_word = hold_data_reg;
    end else begin
      base_word = ram_rd_data;
    end
  end

  // Update the voted cell
  wire [CELL_W-1:0] vote_cell = base_word[modify_bank_reg*CELL_W+:CELL_W];
  wire vote_cell_good = ~^vote_cell;
  wire vote_cell_live = vote_cell_good && (vote_cell[TAG_LSB+:TAG_W] == modify_tag_reg);
  wire [COUNT_W-1:0] old_count = vote_cell_live ? vote_cell[COUNT_LSB+:COUNT_W] : {COUNT_W{1'b0}};
  wire [NUM_LAYERS-1:0] old_mask = vote_cell_live ? vote_cell[MASK_LSB+:NUM_LAYERS] :
      {NUM_LAYERS{1'b0}};
  wire [COUNT_W-1:0] new_count = (old_count == COUNT_MAX) ? COUNT_MAX :
      old_count + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [NUM_LAYERS-1:0] layer_bit = {{(NUM_LAYERS - 1) {1'b0}}, 1'b1} << modify_layer_reg;
  wire [NUM_LAYERS-1:0] new_mask = old_mask | layer_bit;
  wire new_parity = ^{modify_tag_reg, new_count, new_mask};
  wire [CELL_W-1:0] new_cell = {new_parity, modify_tag_reg, new_count, new_mask};

  // Count the cells of the word with bad parity
  wire [NUM_BANKS-1:0] bank_bad;
  wire [CELL_COUNT_W-1:0] sweep_cell_errors;
  genvar bank_index;

  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : gen_bank_check
      assign bank_bad[bank_index] = ^base_word[bank_index*CELL_W+:CELL_W];
    end
  endgenerate

  msf_count_ones #(
      .IN_W (NUM_BANKS),
      .OUT_W(CELL_COUNT_W)
  ) u_sweep_count (
      .bits (bank_bad),
      .count(sweep_cell_errors)
  );

  // Rebuild the word, clearing bad cells and cells of crossings that are not open
  reg [WORD_W-1:0] write_data_next;
  reg [CELL_W-1:0] bank_cell;
  reg bank_cell_good;
  reg bank_cell_open;
  integer bank;

  always @* begin
    write_data_next = {WORD_W{1'b0}};
    bank_cell = {CELL_W{1'b0}};
    bank_cell_good = 1'b0;
    bank_cell_open = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      bank_cell = base_word[bank*CELL_W+:CELL_W];
      bank_cell_good = !bank_bad[bank];
      bank_cell_open = (bank_cell[TAG_LSB+:TAG_W] == open_tag_first[bank*TAG_W+:TAG_W]) ||
          (bank_cell[TAG_LSB+:TAG_W] == open_tag_second[bank*TAG_W+:TAG_W]);
      case (modify_kind_reg)
        KIND_VOTE: begin
          if (bank[BANK_W-1:0] == modify_bank_reg) begin
            write_data_next[bank*CELL_W+:CELL_W] = new_cell;
          end else begin
            write_data_next[bank*CELL_W+:CELL_W] = bank_cell;
          end
        end
        KIND_SWEEP: begin
          if (bank_cell_good && bank_cell_open) begin
            write_data_next[bank*CELL_W+:CELL_W] = bank_cell;
          end
        end
        default: begin
          write_data_next[bank*CELL_W+:CELL_W] = {CELL_W{1'b0}};
        end
      endcase
    end
  end

  // Count the bad cells that this write removes. A vote keeps the bad cells of
  // other banks, and the sweep that clears them counts them.
  wire [CELL_COUNT_W-1:0] cell_errors_next =
      (modify_kind_reg == KIND_VOTE) ? {{(CELL_COUNT_W - 1) {1'b0}}, !vote_cell_good} :
      ((modify_kind_reg == KIND_SWEEP) ? sweep_cell_errors : {CELL_COUNT_W{1'b0}});

  // Drop the operation on a failed check or a resync, and regenerate the parity
  wire write_valid_next = modify_valid_reg && !modify_parity_fail &&
      !(flush && (modify_kind_reg == KIND_VOTE));
  wire write_parity_next = ^{write_valid_next, modify_kind_reg, modify_addr_reg, modify_bank_reg};

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
      write_kind_reg <= KIND_VOTE;
      write_addr_reg <= {BIN_W{1'b0}};
      write_bank_reg <= {BANK_W{1'b0}};
      write_parity_reg <= 1'b0;
      write_cell_errors_reg <= {CELL_COUNT_W{1'b0}};
    end else begin
      write_valid_reg <= write_valid_next;
      write_kind_reg <= modify_kind_reg;
      write_addr_reg <= modify_addr_reg;
      write_bank_reg <= modify_bank_reg;
      write_parity_reg <= write_parity_next;
      write_cell_errors_reg <= cell_errors_next;
    end
  end

  always @(posedge clk) begin
    write_data_reg  <= write_data_next;
    write_mask_reg  <= new_mask;
    write_count_reg <= new_count;
    hold_data_reg   <= write_data_reg;
  end

  // Accumulator words of this slope
  msf_ram_1r1w #(
      .DEPTH (NUM_BINS),
      .WIDTH (WORD_W),
      .ADDR_W(BIN_W)
  ) u_ram (
      .clk(clk),
      .wr_en(write_enable),
      .wr_addr(write_addr_reg),
      .wr_data(write_data_reg),
      .rd_en(read_live),
      .rd_addr(read_addr),
      .rd_data(ram_rd_data)
  );

  // Offer a cell at or above threshold
  wire [POP_W-1:0] write_layers = layer_count(write_mask_reg);
  wire offer_valid_next = write_enable && (write_kind_reg == KIND_VOTE) &&
      ({{(THRESHOLD_W + 1 - POP_W) {1'b0}}, write_layers} >= {1'b0, write_threshold});

  // Vote the offer valid bit, because it writes a collector slot
  msf_tmr_reg #(
      .WIDTH(1)
  ) u_offer_valid (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(offer_valid_next && !flush),
      .q(offer_valid_reg),
      .mismatch(vote_mismatch)
  );

  always @(posedge clk) begin
    offer_bin_reg   <= write_addr_reg;
    offer_mask_reg  <= write_mask_reg;
    offer_count_reg <= write_count_reg;
  end

  // Report every failed check and every bad cell removed
  msf_count_ones #(
      .IN_W (NUM_CHECKS),
      .OUT_W(CHECK_COUNT_W)
  ) u_check_count (
      .bits (stage_drop),
      .count(pipe_errors)
  );

  assign cell_errors = write_enable ? write_cell_errors_reg : {CELL_COUNT_W{1'b0}};
  assign offset_error = read_offset_error_reg;

  // Report the stage of every dropped operation
  assign stage_drop = {write_parity_fail, modify_parity_fail, read_parity_fail};

  assign offer_valid = offer_valid_reg;
  assign offer_bin = offer_bin_reg;
  assign offer_mask = offer_mask_reg;
  assign offer_count = offer_count_reg;

endmodule
