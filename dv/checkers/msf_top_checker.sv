// Top-level port checker

module msf_top_checker #(
    parameter integer NUM_PORTS = 4,
    parameter integer STRIP_W = 9,
    parameter integer LINK_W = 32,
    parameter integer INIT_COPIES = 5,
    parameter integer RESYNC_COPIES = 7
) (
    input                         clk,
    input                         rst,
    input [        NUM_PORTS-1:0] s_hit_valid,
    input [        NUM_PORTS-1:0] s_hit_ready,
    input [        NUM_PORTS-1:0] s_hit_layer,
    input [NUM_PORTS*STRIP_W-1:0] s_hit_strip,
    input [     NUM_PORTS*12-1:0] s_hit_bcid,
    input [      NUM_PORTS*3-1:0] s_hit_bcr,
    input [           LINK_W-1:0] m_link_data,
    input                         resync_load,
    input                         init_busy,
    input [      INIT_COPIES-1:0] init_busy_copies,
    input [    RESYNC_COPIES-1:0] resync_load_copies
);

  localparam [3:0] LastPhase = 4'd8;
  localparam integer InitCycles = 64 * 9;
  localparam integer FirstFrameXing = 78;
  localparam integer CountW = 32;

  // Track the schedule from reset
  reg [CountW-1:0] cycle_reg;
  reg [3:0] phase_reg;
  reg [CountW-1:0] xing_reg;
  reg reset_seen_reg;
  reg init_done_reg;
  reg frames_live_reg;

  // Skip the first edge, where flops still hold their power-up values
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg <= '0;
      phase_reg <= '0;
      xing_reg <= '0;
      reset_seen_reg <= 1'b1;
      init_done_reg <= 1'b0;
      frames_live_reg <= 1'b0;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      phase_reg <= (phase_reg == LastPhase) ? 4'd0 : phase_reg + 1'b1;
      if (phase_reg == LastPhase) xing_reg <= xing_reg + 1'b1;
      if (cycle_reg == InitCycles - 1) init_done_reg <= 1'b1;
      if (phase_reg == LastPhase && xing_reg == FirstFrameXing - 1) frames_live_reg <= 1'b1;
    end
  end

  // Count the alignment frames after a resync
  localparam integer ResyncAlignXings = 14;
  reg [4:0] align_left_reg;

  always @(posedge clk) begin
    if (rst) begin
      align_left_reg <= '0;
    end else if (resync_load) begin
      align_left_reg <= 5'(ResyncAlignXings);
    end else if (phase_reg == LastPhase && align_left_reg != 0) begin
      align_left_reg <= align_left_reg - 1'b1;
    end
  end

  // Alignment word of the current phase
  wire [LINK_W-1:0] align_word = (LINK_W == 32) ?
      LINK_W'({16'h3CA5, phase_reg, 12'h5C3}) : LINK_W'({4'h3, phase_reg, 8'hA5});
  wire [LINK_W-1:0] align_word_zero = (LINK_W == 32) ?
      LINK_W'({16'h3CA5, 4'd0, 12'h5C3}) : LINK_W'({4'h3, 4'd0, 8'hA5});

  // Hold ready low in reset
  ready_low_in_reset :
  assert property (@(posedge clk) armed && rst |-> s_hit_ready == '0)
  else $error("s_hit_ready high in reset");

  // Hold ready low during initialization
  ready_low_in_init :
  assert property (@(posedge clk) disable iff (rst) reset_seen_reg && !init_done_reg |-> s_hit_ready == '0)
  else $error("s_hit_ready high during initialization, cycle %0d", cycle_reg);

  // Send alignment word 0 in reset
  link_align_in_reset :
  assert property (@(posedge clk) armed && rst && $past(rst) |-> m_link_data == align_word_zero)
  else $error("link word %h in reset", m_link_data);

  // Keep the link word known
  link_known :
  assert property (@(posedge clk) disable iff (rst) reset_seen_reg |-> !$isunknown(m_link_data))
  else $error("link word unknown");

  // Send alignment frames until the first frame
  link_align_frames :
  assert property (@(posedge clk) disable iff (rst)
      reset_seen_reg && !frames_live_reg |-> m_link_data == align_word)
  else $error("link word %h in alignment crossing %0d phase %0d", m_link_data, xing_reg, phase_reg);

  // Start exactly one frame per crossing at phase 0
  link_header_at_phase_zero :
  assert property (@(posedge clk) disable iff (rst)
      frames_live_reg && phase_reg == 0 && align_left_reg == 0 |-> m_link_data[LINK_W-1])
  else $error("no frame header in crossing %0d", xing_reg);

  // Send alignment frames in the 14 crossings from a resync
  link_align_after_resync :
  assert property (@(posedge clk) disable iff (rst)
      frames_live_reg && align_left_reg != 0 |-> m_link_data == align_word)
  else $error("link word %h in crossing %0d after a resync", m_link_data, xing_reg);

  // Every unit's copy of the initialization state and of the resync equals
  // the timer's register and the OR of both resync sources in every cycle
  init_copies_equal :
  assert property (@(posedge clk) disable iff (rst) init_busy_copies == {INIT_COPIES{init_busy}})
  else $error("copies %b of init_busy differ from %b", init_busy_copies, init_busy);

  resync_copies_equal :
  assert property (@(posedge clk) disable iff (rst)
      resync_load_copies == {RESYNC_COPIES{resync_load}})
  else $error("copies %b of resync_load differ from %b", resync_load_copies, resync_load);

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port

      // Hold a waiting hit stable until transfer
      hit_held :
      assert property (@(posedge clk) disable iff (rst)
          s_hit_valid[port] && !s_hit_ready[port] |=> s_hit_valid[port] &&
          $stable(
          s_hit_layer[port]
      ) && $stable(
          s_hit_strip[port*STRIP_W+:STRIP_W]
      ) && $stable(
          s_hit_bcid[port*12+:12]
      ) && $stable(
          s_hit_bcr[port*3+:3]
      ))
      else $error("port %0d dropped or changed a waiting hit", port);

      // Accept no transfer while the port is not ready
      no_transfer_in_reset :
      assert property (@(posedge clk)
          armed && (rst || !init_done_reg) |-> !(s_hit_valid[port] && s_hit_ready[port]))
      else $error("port %0d accepted a transfer in reset or initialization", port);

      // Cover a stalled hit
      hit_stalled :
      cover property (@(posedge clk) disable iff (rst) s_hit_valid[port] && !s_hit_ready[port] && init_done_reg);
    end
  endgenerate

endmodule

bind msf_top msf_top_checker #(
    .NUM_PORTS(NUM_PORTS),
    .STRIP_W($clog2(NUM_STRIPS)),
    .LINK_W(LINK_W)
) u_top_checker (
    .clk(clk),
    .rst(rst),
    .s_hit_valid(s_hit_valid),
    .s_hit_ready(s_hit_ready),
    .s_hit_layer(s_hit_layer),
    .s_hit_strip(s_hit_strip),
    .s_hit_bcid(s_hit_bcid),
    .s_hit_bcr(s_hit_bcr),
    .m_link_data(m_link_data),
    .resync_load(resync_load),
    .init_busy(init_busy),
    .init_busy_copies({
      u_fcmd.init_busy_reg,
      u_watchdog.init_busy_reg,
      u_merge.init_busy_reg,
      u_voter.init_busy_reg,
      u_framer.init_busy_reg
    }),
    .resync_load_copies({
      u_watchdog.resync_load_reg,
      u_merge.resync_load_reg,
      u_voter.resync_load_reg,
      u_hitbuf.resync_load_reg,
      u_collector.resync_load_reg,
      u_fitter.resync_load_reg,
      u_framer.resync_load_reg
    })
);
