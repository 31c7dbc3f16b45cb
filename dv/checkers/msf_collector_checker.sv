// Collector checker

module msf_collector_checker #(
    parameter NUM_SLOPES = 64,
    parameter NUM_SEGMENTS = 4,
    parameter SLOPE_W = 6,
    parameter BIN_W = 7,
    parameter KEY_W = 21,
    parameter NUM_GROUPS = (NUM_SLOPES + 7) / 8
) (
    input                            clk,
    input                            rst,
    input                            resync_load,
    input                            resync_load_early,
    input                            close_valid,
    input [                     7:0] close_seq,
    input [        NUM_GROUPS*8-1:0] group_control,
    input [          NUM_SLOPES-1:0] s_offer_valid,
    input [                     7:0] s_offer_seq,
    input                            s_close_valid,
    input [                     7:0] s_close_seq,
    input                            root_valid,
    input [                     7:0] root_seq,
    input [  NUM_SEGMENTS*KEY_W-1:0] root_key,
    input                            root_ovf,
    input [        NUM_SEGMENTS-1:0] cand_valid,
    input [NUM_SEGMENTS*SLOPE_W-1:0] cand_slope,
    input [  NUM_SEGMENTS*BIN_W-1:0] cand_bin,
    input                            cand_ovf_valid,
    input [                     7:0] tag_valid
);

  // Input register, snapshot, lane lists, then one merge level a cycle with
  // the last one unregistered
  localparam LATENCY = $clog2(NUM_SLOPES) + 2;
  localparam READ_BUDGET = 9;
  localparam VALID_BIT = KEY_W - 1;

  reg     [       LATENCY:1] close_pipe_valid;
  reg     [             7:0] close_pipe_seq                            [1:LATENCY];
  reg     [             7:0] closed_valid_reg;
  reg     [             7:0] closed_seq_reg                            [      0:7];
  reg                        close_seen_reg;
  reg     [             7:0] close_last_reg;
  wire    [             7:0] close_step = s_close_seq - close_last_reg;
  wire    [             2:0] offer_bank = s_offer_seq[2:0];
  wire    [NUM_SEGMENTS-1:0] root_entry_valid;
  reg                        root_order_error;
  reg                        root_near_error;
  integer                    stage;
  integer                    first;
  integer                    second;

  function automatic bit near(input [KEY_W-1:0] a, input [KEY_W-1:0] b);
    int slope_gap;
    int bin_gap;
    slope_gap = int'(a[BIN_W+:SLOPE_W]) - int'(b[BIN_W+:SLOPE_W]);
    bin_gap   = int'(a[BIN_W-1:0]) - int'(b[BIN_W-1:0]);
    return (slope_gap >= -1) && (slope_gap <= 1) && (bin_gap >= -1) && (bin_gap <= 1);
  endfunction

  // Follow closes through the engine
  always @(posedge clk) begin
    if (rst || resync_load) begin
      close_pipe_valid <= '0;
    end else begin
      close_pipe_valid <= {close_pipe_valid[LATENCY-1:1], s_close_valid};
    end
    close_pipe_seq[1] <= s_close_seq;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      close_pipe_seq[stage] <= close_pipe_seq[stage-1];
    end
  end

  // Remember the last close of each bank
  always @(posedge clk) begin
    if (rst) begin
      closed_valid_reg <= '0;
      close_seen_reg   <= 1'b0;
    end else if (s_close_valid) begin
      closed_valid_reg[s_close_seq[2:0]] <= 1'b1;
      close_seen_reg <= 1'b1;
    end
    if (s_close_valid) begin
      closed_seq_reg[s_close_seq[2:0]] <= s_close_seq;
      close_last_reg <= s_close_seq;
    end
  end

  // Check the ranked list
  genvar segment;
  for (segment = 0; segment < NUM_SEGMENTS; segment = segment + 1) begin : gen_valid
    assign root_entry_valid[segment] = root_key[segment*KEY_W+VALID_BIT];
  end

  always @* begin
    root_order_error = 1'b0;
    root_near_error  = 1'b0;
    for (first = 0; first < NUM_SEGMENTS; first = first + 1) begin
      for (second = first + 1; second < NUM_SEGMENTS; second = second + 1) begin
        if (root_entry_valid[second] && !(root_entry_valid[first] &&
            (root_key[first*KEY_W+:KEY_W] > root_key[second*KEY_W+:KEY_W]))) begin
          root_order_error = 1'b1;
        end
        if (root_entry_valid[second] && near(
                root_key[first*KEY_W+:KEY_W], root_key[second*KEY_W+:KEY_W]
            )) begin
          root_near_error = 1'b1;
        end
      end
    end
  end

  initial begin
    assert (LATENCY < READ_BUDGET)
    else $error("collector: engine latency %0d misses the read budget", LATENCY);
  end

  // Offers never meet the close of their bank
  assert property (@(posedge clk) disable iff (rst)
      s_close_valid && (|s_offer_valid) |-> offer_bank != s_close_seq[2:0])
  else $error("collector: offer of bank %0d with its close", offer_bank);

  // No offer after the close of its crossing
  assert property (@(posedge clk) disable iff (rst)
      (|s_offer_valid) |->
      !(closed_valid_reg[offer_bank] && (closed_seq_reg[offer_bank] == s_offer_seq)))
  else $error("collector: offer of closed crossing %0d", s_offer_seq);

  // Closes move forward
  assert property (@(posedge clk) disable iff (rst)
      s_close_valid && close_seen_reg |-> !close_step[7] && (close_step != 8'd0))
  else $error("collector: close %0d after %0d", s_close_seq, close_last_reg);

  // One result per close, at a fixed latency
  assert property (@(posedge clk) disable iff (rst)
      root_valid == (close_pipe_valid[LATENCY] && !resync_load))
  else $error("collector: result without its close");

  assert property (@(posedge clk) disable iff (rst)
      root_valid |-> root_seq == close_pipe_seq[LATENCY])
  else $error("collector: result of %0d for close %0d", root_seq, close_pipe_seq[LATENCY]);

  // Results are ranked and ghost free
  assert property (@(posedge clk) disable iff (rst) root_valid |-> !root_order_error)
  else $error("collector: result of %0d out of rank order", root_seq);

  assert property (@(posedge clk) disable iff (rst) root_valid |-> !root_near_error)
  else $error("collector: result of %0d keeps two neighbours", root_seq);

  // Overflow only with a full list
  assert property (@(posedge clk) disable iff (rst) root_valid && root_ovf |-> &root_entry_valid)
  else $error("collector: overflow of %0d with a short list", root_seq);

  assert property (@(posedge clk) disable iff (rst) cand_ovf_valid |-> $past(
      root_valid && root_ovf
  ))
  else $error("collector: overflow pulse without a result");

  // A resync forgets every result
  assert property (@(posedge clk) disable iff (rst) resync_load |=> tag_valid == '0)
  else $error("collector: result kept over a resync");

  // The resync copy follows its sources one cycle later, and every lane
  // group holds the resync, the registered close and the offer bank
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> resync_load == $past(
      resync_load_early
  ))
  else $error("collector: resync copy differs from its sources");

  assert property (@(posedge clk) disable iff (rst)
      1'b1 |=> group_control == {NUM_GROUPS{resync_load, close_valid, close_seq[2:0], $past(
      offer_bank
  )}})
  else $error("collector: lane group controls differ from the central registers");

  // Read data is packed from entry 0
  assert property (@(posedge clk) disable iff (rst) ((cand_valid + 1'b1) & cand_valid) == '0)
  else $error("collector: candidate valid bits %b not contiguous", cand_valid);

  for (segment = 0; segment < NUM_SEGMENTS; segment = segment + 1) begin : gen_empty
    assert property (@(posedge clk) disable iff (rst)
        !cand_valid[segment] |->
        (cand_slope[segment*SLOPE_W+:SLOPE_W] == '0) && (cand_bin[segment*BIN_W+:BIN_W] == '0))
    else $error("collector: empty candidate %0d carries data", segment);
  end

endmodule

bind msf_collector msf_collector_checker #(
    .NUM_SLOPES(NUM_SLOPES),
    .NUM_SEGMENTS(NUM_SEGMENTS),
    .SLOPE_W(SLOPE_W),
    .BIN_W(BIN_W),
    .KEY_W(KEY_W)
) u_collector_checker (
    .clk(clk),
    .rst(rst),
    .resync_load(resync_load_reg),
    .resync_load_early(resync_load_early),
    .close_valid(close_valid_reg),
    .close_seq(close_seq_reg),
    .group_control(group_control),
    .s_offer_valid(s_offer_valid),
    .s_offer_seq(s_offer_seq),
    .s_close_valid(s_close_valid),
    .s_close_seq(s_close_seq),
    .root_valid(root_valid),
    .root_seq(root_seq),
    .root_key(root_key),
    .root_ovf(root_ovf),
    .cand_valid(cand_valid),
    .cand_slope(cand_slope),
    .cand_bin(cand_bin),
    .cand_ovf_valid(cand_ovf_valid),
    .tag_valid(tag_valid)
);
