// Crossing timer checker

`include "msf_defs.vh"

module msf_timer_checker (
    input                                         clk,
    input                                         rst,
    input [                      `MSF_BCID_W-1:0] orbit_length,
    input [                      `MSF_BCID_W-1:0] bcr_value,
    input                                         bcr_load,
    input                                         resync_load,
    input [                     `MSF_PHASE_W-1:0] phase,
    input                                         xing_start,
    input [                       `MSF_SEQ_W-1:0] seq,
    input [                      `MSF_BCID_W-1:0] bcid,
    input [                       `MSF_BCR_W-1:0] bcr_count,
    input                                         init_busy,
    input                                         init_busy_early,
    input [                       `MSF_SEQ_W-1:0] first_live,
    input [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history
);

  localparam ENTRY_W = `MSF_HIST_ENTRY_W;
  localparam HIST_W = `MSF_HIST_DEPTH * ENTRY_W;
  localparam DEPTH = `MSF_HIST_DEPTH;

  logic after_reset;
  logic [DEPTH-1:0] live_bits;
  logic [HIST_W-1:0] live_mask;
  int live_count;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      live_bits[entry] = history[entry*ENTRY_W+ENTRY_W-1];
      live_mask[entry*ENTRY_W+:ENTRY_W] = {1'b1, {(ENTRY_W - 1) {1'b0}}};
    end
  end

  // Count the live crossings since initialization or the last resync, up to the history depth
  always_ff @(posedge clk) begin
    if (rst) begin
      live_count <= 0;
    end else if (phase == `MSF_LAST_PHASE) begin
      if (resync_load && !init_busy) live_count <= 1;
      else if (init_busy && seq == `MSF_INIT_XINGS - 1) live_count <= 1;
      else if (!init_busy && live_count < DEPTH) live_count <= live_count + 1;
    end
  end

  // Mark the first cycle after reset
  always_ff @(posedge clk) begin
    after_reset <= rst;
  end

  // Start-up values
  a_start :
  assert property (@(posedge clk) disable iff (rst)
    after_reset |-> phase == 0 && xing_start && seq == 0 && bcid == 0 && bcr_count == 0 &&
        init_busy && first_live == `MSF_INIT_XINGS);

  // Phase counts 0 to 8
  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) phase <= `MSF_LAST_PHASE);

  a_phase_step :
  assert property (@(posedge clk) disable iff (rst) phase != `MSF_LAST_PHASE |=> phase == $past(
      phase
  ) + 1);

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (rst) phase == `MSF_LAST_PHASE |=> phase == 0);

  a_xing_start :
  assert property (@(posedge clk) disable iff (rst) xing_start == (phase == 0));

  // Counters move only at crossing starts
  a_seq_step :
  assert property (@(posedge clk) disable iff (rst) phase == `MSF_LAST_PHASE |=> seq == $past(
      seq
  ) + 8'd1);

  a_stable :
  assert property (@(posedge clk) disable iff (rst) phase != `MSF_LAST_PHASE |=> $stable(
      seq
  ) && $stable(
      bcid
  ) && $stable(
      bcr_count
  ) && $stable(
      history
  ));

  // Crossing ID load, wrap and count
  a_bcr_load :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE && bcr_load |=>
        bcid == $past(
      bcr_value
  ) && bcr_count == $past(
      bcr_count
  ) + 3'd1);

  a_bcid_wrap :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE && !bcr_load && {1'b0, bcid} + 13'd1 >= {1'b0, orbit_length} |=>
        bcid == 0 && $stable(
      bcr_count
  ));

  a_bcid_count :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE && !bcr_load && {1'b0, bcid} + 13'd1 < {1'b0, orbit_length} |=>
        bcid == $past(
      bcid
  ) + 12'd1 && $stable(
      bcr_count
  ));

  // History holds the current crossing, live after initialization, and shifts
  a_history_head :
  assert property (@(posedge clk) disable iff (rst)
    history[ENTRY_W-1:0] == {!init_busy, bcr_count, bcid});

  a_history_shift :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE |=> (history[HIST_W-1:ENTRY_W] & ~live_mask[HIST_W-1:ENTRY_W]) == $past(
      history[HIST_W-ENTRY_W-1:0] & ~live_mask[HIST_W-ENTRY_W-1:0]
  ));

  a_history_live_shift :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE && !(resync_load && !init_busy) |=> live_bits[DEPTH-1:1] == $past(
      live_bits[DEPTH-2:0]
  ));

  // Initialization ends once, at crossing 64
  a_init_end :
  assert property (@(posedge clk) disable iff (rst) $fell(
      init_busy
  ) |-> seq == `MSF_INIT_XINGS && phase == 0);

  // Live bits form a prefix as long as the crossings since the first live one
  a_live_prefix :
  assert property (@(posedge clk) disable iff (rst) live_bits == DEPTH'((1 << live_count) - 1));

  // A resync starts the live crossings again
  a_resync_first_live :
  assert property (@(posedge clk) disable iff (rst)
    phase == `MSF_LAST_PHASE && resync_load && !init_busy |=> first_live == seq &&
        live_bits == DEPTH'(1));

  a_first_live_moves :
  assert property (@(posedge clk) disable iff (rst)
    !(phase == `MSF_LAST_PHASE && resync_load && !init_busy) |=> $stable(
      first_live
  ));

  a_init_once :
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);

  // The units copy the initialization state from its value one cycle ahead
  a_init_early :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> init_busy == $past(init_busy_early));

endmodule

bind msf_timer msf_timer_checker u_timer_checker (
    .clk(clk),
    .rst(rst),
    .orbit_length(orbit_length),
    .bcr_value(bcr_value),
    .bcr_load(bcr_load),
    .resync_load(resync_load),
    .phase(phase),
    .xing_start(xing_start),
    .seq(seq),
    .bcid(bcid),
    .bcr_count(bcr_count),
    .init_busy(init_busy),
    .init_busy_early(init_busy_early),
    .first_live(first_live),
    .history(history)
);
