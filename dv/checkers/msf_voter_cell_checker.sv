// Voter lane cell checker

module msf_voter_cell_checker #(
    parameter NUM_LAYERS = 8,
    parameter NUM_BINS = 128,
    parameter LAYER_W = 3,
    parameter CENT_W = 12,
    parameter OFFSET_W = 13,
    parameter BIN_W = 7,
    parameter WORD_W = 8 * (8 + NUM_LAYERS)
) (
    input                  clk,
    input                  rst,
    input                  flush,
    input                  op_vote,
    input [   LAYER_W-1:0] op_layer,
    input [    CENT_W-1:0] op_centroid,
    input [           2:0] op_acc_bank,
    input [           3:0] op_tag,
    input [  OFFSET_W-1:0] offset,
    input                  modify_valid,
    input [           1:0] modify_kind,
    input [     BIN_W-1:0] modify_addr,
    input [           2:0] modify_bank,
    input [           3:0] modify_tag,
    input                  modify_cell_good,
    input [NUM_LAYERS-1:0] old_mask,
    input [           2:0] old_count,
    input [           1:0] pipe_errors,
    input                  write_enable,
    input [     BIN_W-1:0] write_addr,
    input [    WORD_W-1:0] write_data,
    input [    WORD_W-1:0] base_word
);

  localparam NUM_BANKS = 8;
  localparam DIFF_W = CENT_W + 3;
  localparam integer BIN_SPAN = 32 * NUM_BINS;

  // A crossing votes within about 11 crossings of its start, and the next
  // crossing with its bank and tag comes 128 crossings later, so a cell not
  // voted for 64 crossings belongs to a new crossing.
  localparam integer STALE_CYCLES = 64 * 9;

  // Reference cells: tag, layer mask, count, known, last vote cycle
  logic        [           3:0] ref_tag     [NUM_BANKS] [NUM_BINS];
  logic        [NUM_LAYERS-1:0] ref_mask    [NUM_BANKS] [NUM_BINS];
  logic        [           2:0] ref_count   [NUM_BANKS] [NUM_BINS];
  logic                         ref_known   [NUM_BANKS] [NUM_BINS];
  longint                       ref_time    [NUM_BANKS] [NUM_BINS];
  logic                         ref_used    [NUM_BANKS] [NUM_BINS];
  longint                       cycle;

  // Votes on their way to the modify stage, with the cell each must read
  logic        [           2:0] stage_valid;
  logic        [           2:0] stage_check;
  logic        [     BIN_W-1:0] stage_bin   [        3];
  logic        [           2:0] stage_bank  [        3];
  logic        [           3:0] stage_tag   [        3];
  logic        [NUM_LAYERS-1:0] stage_mask  [        3];
  logic        [           2:0] stage_count [        3];
  int                           quiet;

  // Compute the intercept bin from the lane's own offset
  logic signed [    DIFF_W-1:0] difference;
  logic                         in_range;
  logic        [     BIN_W-1:0] bin;

  always_comb begin
    difference = $signed({3'b000, op_centroid}) - $signed({{3{offset[OFFSET_W-1]}}, offset});
    in_range = (difference >= 0) && (difference < BIN_SPAN);
    bin = difference[5+:BIN_W];
  end

  wire upset = (pipe_errors != 2'd0) || (modify_valid && modify_kind == 2'd0 && !modify_cell_good);

  // Update the reference at issue and carry the expected cell
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      stage_valid <= '0;
      stage_check <= '0;
      quiet <= 0;
      foreach (ref_used[bank, word]) ref_used[bank][word] <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      quiet <= (quiet > 0) ? quiet - 1 : 0;
      stage_valid[0] <= op_vote && in_range;
      stage_check[0] <= 1'b0;
      stage_bin[0] <= bin;
      stage_bank[0] <= op_acc_bank;
      stage_tag[0] <= op_tag;
      if (op_vote && in_range) begin
        if (!ref_used[op_acc_bank][bin] || ref_tag[op_acc_bank][bin] != op_tag ||
            cycle - ref_time[op_acc_bank][bin] > STALE_CYCLES) begin
          stage_check[0] <= 1'b1;
          stage_mask[0] <= '0;
          stage_count[0] <= 3'd0;
          ref_known[op_acc_bank][bin] <= 1'b1;
          ref_mask[op_acc_bank][bin] <= NUM_LAYERS'(1) << op_layer;
          ref_count[op_acc_bank][bin] <= 3'd1;
        end else begin
          stage_check[0] <= ref_known[op_acc_bank][bin];
          stage_mask[0] <= ref_mask[op_acc_bank][bin];
          stage_count[0] <= ref_count[op_acc_bank][bin];
          ref_mask[op_acc_bank][bin] <= ref_mask[op_acc_bank][bin] | (NUM_LAYERS'(1) << op_layer);
          if (ref_count[op_acc_bank][bin] != 3'd7) begin
            ref_count[op_acc_bank][bin] <= ref_count[op_acc_bank][bin] + 3'd1;
          end
        end
        ref_used[op_acc_bank][bin] <= 1'b1;
        ref_tag[op_acc_bank][bin]  <= op_tag;
        ref_time[op_acc_bank][bin] <= cycle;
      end

      // A resync drops the vote in the read stage
      stage_valid[1] <= stage_valid[0] && !flush;
      stage_check[1] <= stage_check[0] && !flush;
      stage_bin[1]   <= stage_bin[0];
      stage_bank[1]  <= stage_bank[0];
      stage_tag[1]   <= stage_tag[0];
      stage_mask[1]  <= stage_mask[0];
      stage_count[1] <= stage_count[0];

      // Forget the cells in progress after a resync or an upset
      // Votes already dropped are not in the cells, so the crossings in
      // progress are not checked again. Later crossings start from empty cells.
      if (flush || upset) begin
        foreach (ref_known[bank, word]) ref_known[bank][word] <= 1'b0;
      end
      if (upset) begin
        stage_valid <= '0;
        stage_check <= '0;
        quiet <= 3;
      end
    end
  end

  wire               modify_vote = modify_valid && (modify_kind == 2'd0);

  // Keep the last RAM write
  logic              last_write_enable;
  logic [ BIN_W-1:0] last_write_addr;
  logic [WORD_W-1:0] last_write_data;

  always_ff @(posedge clk) begin
    last_write_enable <= !rst && write_enable;
    last_write_addr   <= write_addr;
    last_write_data   <= write_data;
  end

  wire write_same_word = write_enable && write_addr == modify_addr;
  wire last_write_same_word = last_write_enable && last_write_addr == modify_addr;

  // Take the word being written at distance one and the word written a cycle ago at distance two
  a_forward_one :
  assert property (@(posedge clk) disable iff (rst || upset)
      modify_valid && write_same_word |-> base_word == write_data)
  else $error("voter cell: bin %0d not forwarded from the write stage", modify_addr);

  a_forward_two :
  assert property (@(posedge clk) disable iff (rst || upset)
      modify_valid && !write_same_word && last_write_same_word |-> base_word == last_write_data)
  else $error("voter cell: bin %0d not forwarded from the word written a cycle ago", modify_addr);

  // Every accepted vote reaches the modify stage two cycles later, at its own cell
  a_vote_reaches_cell :
  assert property (@(posedge clk) disable iff (rst || upset || quiet != 0)
      stage_valid[1] |-> modify_vote && modify_addr == stage_bin[1] &&
          modify_bank == stage_bank[1] && modify_tag == stage_tag[1])
  else
    $error(
        "voter cell: vote for bin %0d bank %0d tag %0d not in the modify stage",
        stage_bin[1],
        stage_bank[1],
        stage_tag[1]
    );

  a_no_other_vote :
  assert property (@(posedge clk) disable iff (rst || upset || quiet != 0)
      modify_vote |-> stage_valid[1])
  else $error("voter cell: vote in the modify stage that was never accepted");

  // Every cell read holds the votes accepted for its own crossing
  a_cell_read :
  assert property (@(posedge clk) disable iff (rst || upset)
      stage_check[1] |-> old_mask == stage_mask[1] && old_count == stage_count[1])
  else
    $error(
        "voter cell: bin %0d bank %0d read mask %h count %0d, expected mask %h count %0d",
        stage_bin[1],
        stage_bank[1],
        old_mask,
        old_count,
        stage_mask[1],
        stage_count[1]
    );

endmodule

bind msf_voter_lane msf_voter_cell_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .NUM_BINS(NUM_BINS),
    .LAYER_W(LAYER_W),
    .CENT_W(CENT_W),
    .OFFSET_W(OFFSET_W),
    .BIN_W(BIN_W),
    .WORD_W(WORD_W)
) u_cell_checker (
    .clk(clk),
    .rst(rst),
    .flush(flush),
    .op_vote(op_vote),
    .op_layer(op_layer),
    .op_centroid(op_centroid),
    .op_acc_bank(op_acc_bank),
    .op_tag(op_tag),
    .offset(offset),
    .modify_valid(modify_valid_reg),
    .modify_kind(modify_kind_reg),
    .modify_addr(modify_addr_reg),
    .modify_bank(modify_bank_reg),
    .modify_tag(modify_tag_reg),
    .modify_cell_good(vote_cell_good),
    .old_mask(old_mask),
    .old_count(old_count),
    .pipe_errors(pipe_errors),
    .write_enable(write_enable),
    .write_addr(write_addr_reg),
    .write_data(write_data_reg),
    .base_word(base_word)
);
