// Voter lane checker

module msf_voter_lane_checker #(
    parameter NUM_BINS = 128,
    parameter BIN_W = 7
) (
    input             clk,
    input             rst,
    input             visit_write,
    input [BIN_W-1:0] write_addr
);

  // DR-2 limit on the gap between two visits of one word
  localparam VISIT_LIMIT = 1024;

  longint cycle = 0;
  longint last_visit[NUM_BINS];
  int scan_word = 0;

  // Stamp every word at the write that sweeps or initializes it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      foreach (last_visit[word]) last_visit[word] <= cycle;
    end else if (visit_write) begin
      last_visit[write_addr] <= cycle;
    end
    scan_word <= (scan_word + 1) % NUM_BINS;
  end

  wire [63:0] write_gap = cycle - last_visit[write_addr];
  wire [63:0] scan_gap = cycle - last_visit[scan_word];

  // Visit gap at each visit
  assert property (@(posedge clk) disable iff (rst) visit_write |-> write_gap <= VISIT_LIMIT)
  else $error("voter lane: word %0d swept after %0d cycles", write_addr, write_gap);

  // Scan one word a cycle for a word never visited again
  assert property (@(posedge clk) disable iff (rst) scan_gap <= VISIT_LIMIT)
  else $error("voter lane: word %0d not swept for %0d cycles", scan_word, scan_gap);

endmodule

bind msf_voter_lane msf_voter_lane_checker #(
    .NUM_BINS(NUM_BINS),
    .BIN_W(BIN_W)
) u_lane_checker (
    .clk(clk),
    .rst(rst),
    .visit_write(write_enable && (write_kind_reg != KIND_VOTE)),
    .write_addr(write_addr_reg)
);
