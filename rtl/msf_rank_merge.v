// Merge of two ranked candidate lists

module msf_rank_merge #(
    parameter KEY_W   = 21,
    parameter IN_LEN  = 2,
    parameter OUT_LEN = 4
) (
    input [IN_LEN*KEY_W-1:0] a_key,
    input a_ovf,
    input [IN_LEN*KEY_W-1:0] b_key,
    input b_ovf,
    output [OUT_LEN*KEY_W-1:0] out_key,
    output out_ovf
);

  // Both inputs are sorted with the best key at index 0. Entry i of a is
  // placed at i plus the number of b entries above it, and entry j of b at j
  // plus the number of a entries at or above it. Only empty (all-zero) keys
  // can tie, and the split still gives them distinct places.

  localparam PLACE_W = IN_LEN + 1;

  wire [IN_LEN*IN_LEN-1:0] b_above;
  wire [IN_LEN*PLACE_W-1:0] a_place;
  wire [IN_LEN*PLACE_W-1:0] b_place;
  wire [IN_LEN-1:0] a_valid;
  wire [IN_LEN-1:0] b_valid;

  genvar a_index;
  genvar b_index;
  genvar offset;
  genvar slot;

  generate
    // Compare every pair
    for (a_index = 0; a_index < IN_LEN; a_index = a_index + 1) begin : gen_compare_a
      for (b_index = 0; b_index < IN_LEN; b_index = b_index + 1) begin : gen_compare_b
        assign b_above[a_index*IN_LEN+b_index] =
            b_key[b_index*KEY_W+:KEY_W] > a_key[a_index*KEY_W+:KEY_W];
      end
    end

    // Decode each entry's offset from its thermometer count
    for (a_index = 0; a_index < IN_LEN; a_index = a_index + 1) begin : gen_place_a
      for (offset = 0; offset <= IN_LEN; offset = offset + 1) begin : gen_offset
        wire count_reached;
        wire count_ends;
        if (offset == 0) begin : gen_first
          assign count_reached = 1'b1;
        end else begin : gen_later
          assign count_reached = b_above[a_index*IN_LEN+offset-1];
        end
        if (offset == IN_LEN) begin : gen_last
          assign count_ends = 1'b1;
        end else begin : gen_inner
          assign count_ends = !b_above[a_index*IN_LEN+offset];
        end
        assign a_place[a_index*PLACE_W+offset] = count_reached && count_ends;
      end
    end

    for (b_index = 0; b_index < IN_LEN; b_index = b_index + 1) begin : gen_place_b
      for (offset = 0; offset <= IN_LEN; offset = offset + 1) begin : gen_offset
        wire count_reached;
        wire count_ends;
        if (offset == 0) begin : gen_first
          assign count_reached = 1'b1;
        end else begin : gen_later
          assign count_reached = !b_above[(offset-1)*IN_LEN+b_index];
        end
        if (offset == IN_LEN) begin : gen_last
          assign count_ends = 1'b1;
        end else begin : gen_inner
          assign count_ends = b_above[offset*IN_LEN+b_index];
        end
        assign b_place[b_index*PLACE_W+offset] = count_reached && count_ends;
      end
    end

    // Gather the entries of each output slot
    for (slot = 0; slot < OUT_LEN; slot = slot + 1) begin : gen_slot
      wire    [2*IN_LEN*KEY_W-1:0] term;
      reg     [         KEY_W-1:0] slot_key;
      integer                      source;

      for (a_index = 0; a_index < IN_LEN; a_index = a_index + 1) begin : gen_term
        if ((slot >= a_index) && (slot - a_index <= IN_LEN)) begin : gen_take
          assign term[a_index*KEY_W+:KEY_W] =
              a_place[a_index*PLACE_W+slot-a_index] ? a_key[a_index*KEY_W+:KEY_W] : {KEY_W{1'b0}};
          assign term[(IN_LEN+a_index)*KEY_W+:KEY_W] =
              b_place[a_index*PLACE_W+slot-a_index] ? b_key[a_index*KEY_W+:KEY_W] : {KEY_W{1'b0}};
        end else begin : gen_skip
          assign term[a_index*KEY_W+:KEY_W] = {KEY_W{1'b0}};
          assign term[(IN_LEN+a_index)*KEY_W+:KEY_W] = {KEY_W{1'b0}};
        end
      end

      always @(*) begin
        slot_key = {KEY_W{1'b0}};
        for (source = 0; source < 2 * IN_LEN; source = source + 1) begin
          slot_key = slot_key | term[source*KEY_W+:KEY_W];
        end
      end

      assign out_key[slot*KEY_W+:KEY_W] = slot_key;
    end

    // Collect the valid bits
    for (a_index = 0; a_index < IN_LEN; a_index = a_index + 1) begin : gen_valid
      assign a_valid[a_index] = a_key[a_index*KEY_W+KEY_W-1];
      assign b_valid[a_index] = b_key[a_index*KEY_W+KEY_W-1];
    end
  endgenerate

  // Flag a valid entry pushed past the output
  reg spill;
  integer a_count;
  integer b_count;

  // Valid bits are contiguous from index 0, so more than OUT_LEN entries are
  // valid exactly when some valid pair has indices summing to OUT_LEN - 1 or
  // more. This avoids adding the two counts.
  always @(*) begin
    spill = 1'b0;
    for (a_count = 0; a_count < IN_LEN; a_count = a_count + 1) begin
      for (b_count = 0; b_count < IN_LEN; b_count = b_count + 1) begin
        if (a_count + b_count >= OUT_LEN - 1) begin
          spill = spill | (a_valid[a_count] & b_valid[b_count]);
        end
      end
    end
  end

  assign out_ovf = a_ovf || b_ovf || spill;

endmodule
