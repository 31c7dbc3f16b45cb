// Epoch switch and crossing table

`include "msf_defs.vh"

module msf_config_epoch (
    input                                   clk,
    input                                   rst,
    input                                   init_busy,
    input                                   xing_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low sequence bits index the crossing table.
    input  [                `MSF_SEQ_W-1:0] seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                   apply_receive,
    input                                   apply_load,
    input                                   resync_load,
    input                                   copy_end,
    output                                  apply_accept,
    output                                  apply_refuse,
    output                                  live_bank,
    output [                           7:0] epoch,
    output                                  drain,
    output                                  drain_end,
    output                                  copy,
    output                                  copy_start,
    output [             `MSF_HB_BANKS-1:0] xing_bank,
    output [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    output [             `MSF_HB_BANKS-1:0] xing_epoch_first,
    output [                           1:0] mismatch
);

  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam XING_SLOTS = `MSF_HB_BANKS;
  localparam XING_INDEX_W = `MSF_HB_BANK_W;
  localparam EPOCH_NUM_W = 8;
  localparam DRAIN_CYCLES = `MSF_FRAME_DELAY * `MSF_XING_CYCLES;
  localparam DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_CYCLES - 1;
  localparam EPOCH_STATE_W = 4 + EPOCH_NUM_W;
  localparam DRAIN_STATE_W = 3 + DRAIN_W;
  localparam XING_TABLE_W = XING_SLOTS * (2 + EPOCH_W);

  // Epoch state
  wire live_bank_reg;
  reg live_bank_next;
  wire [EPOCH_NUM_W-1:0] epoch_reg;
  reg [EPOCH_NUM_W-1:0] epoch_next;
  wire apply_recent_reg;
  reg apply_recent_next;
  wire apply_armed_reg;
  reg apply_armed_next;
  wire epoch_first_reg;
  reg epoch_first_next;
  wire drain_reg;
  reg drain_next;
  wire [DRAIN_W-1:0] drain_left_reg;
  reg [DRAIN_W-1:0] drain_left_next;
  wire copy_reg;
  reg copy_next;
  wire copy_start_reg;

  // Crossing table
  wire [XING_SLOTS-1:0] xing_bank_reg;
  reg [XING_SLOTS-1:0] xing_bank_next;
  wire [XING_SLOTS*EPOCH_W-1:0] xing_epoch_reg;
  reg [XING_SLOTS*EPOCH_W-1:0] xing_epoch_next;
  wire [XING_SLOTS-1:0] xing_epoch_first_reg;
  reg [XING_SLOTS-1:0] xing_epoch_first_next;

  // Judge an apply at receipt
  wire apply_take = apply_receive && !init_busy;
  wire apply_busy = apply_recent_reg || apply_armed_reg || drain_reg || copy_reg;
  wire epoch_switch = apply_load && apply_armed_reg;

  assign apply_accept = apply_take && !apply_busy;
  assign apply_refuse = apply_take && apply_busy;

  // End the drain after 14 crossings, or at once on a resync
  assign drain_end = drain_reg && (drain_left_reg == {DRAIN_W{1'b0}} || resync_load);

  // Arm an apply seen in phase 0 at once. The decoder reports an apply one
  // cycle after its transfer, so it was received in phase 8 of the crossing
  // before, and its load comes in phase 8 of this crossing.
  always @(*) begin
    if (xing_start) begin
      apply_recent_next = 1'b0;
      apply_armed_next  = apply_armed_reg || apply_recent_reg || apply_accept;
    end else begin
      apply_recent_next = apply_recent_reg || apply_accept;
      apply_armed_next  = apply_armed_reg && !apply_load;
    end
  end

  // Switch the live bank for crossing S
  always @(*) begin
    live_bank_next   = live_bank_reg;
    epoch_next       = epoch_reg;
    epoch_first_next = epoch_first_reg;
    if (epoch_switch) begin
      live_bank_next   = !live_bank_reg;
      epoch_next       = epoch_reg + 1'b1;
      epoch_first_next = 1'b1;
    end else if (xing_start) begin
      epoch_first_next = 1'b0;
    end
  end

  // Count the drain in cycles from phase 0 of S, then copy
  always @(*) begin
    drain_next = drain_reg;
    drain_left_next = drain_left_reg;
    if (epoch_switch) begin
      drain_next = 1'b1;
      drain_left_next = DRAIN_LAST;
    end else if (drain_end) begin
      drain_next = 1'b0;
    end else if (drain_reg) begin
      drain_left_next = drain_left_reg - 1'b1;
    end
    copy_next = drain_end || (copy_reg && !copy_end);
  end

  // Record the bank and epoch of each crossing
  always @(*) begin
    xing_bank_next = xing_bank_reg;
    xing_epoch_next = xing_epoch_reg;
    xing_epoch_first_next = xing_epoch_first_reg;
    if (xing_start) begin
      xing_bank_next[seq[XING_INDEX_W-1:0]] = live_bank_reg;
      xing_epoch_next[seq[XING_INDEX_W-1:0]*EPOCH_W+:EPOCH_W] = epoch_reg[EPOCH_W-1:0];
      xing_epoch_first_next[seq[XING_INDEX_W-1:0]] = epoch_first_reg;
    end
  end

  msf_tmr_reg #(
      .WIDTH(EPOCH_STATE_W + DRAIN_STATE_W)
  ) u_epoch (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        live_bank_next,
        epoch_next,
        apply_recent_next,
        apply_armed_next,
        epoch_first_next,
        drain_next,
        drain_left_next,
        copy_next,
        drain_end
      }),
      .q({
        live_bank_reg,
        epoch_reg,
        apply_recent_reg,
        apply_armed_reg,
        epoch_first_reg,
        drain_reg,
        drain_left_reg,
        copy_reg,
        copy_start_reg
      }),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(XING_TABLE_W)
  ) u_xing_table (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({xing_bank_next, xing_epoch_next, xing_epoch_first_next}),
      .q({xing_bank_reg, xing_epoch_reg, xing_epoch_first_reg}),
      .mismatch(mismatch[1])
  );

  assign live_bank = live_bank_reg;
  assign epoch = epoch_reg;
  assign drain = drain_reg;
  assign copy = copy_reg;
  assign copy_start = copy_start_reg;
  assign xing_bank = xing_bank_reg;
  assign xing_epoch = xing_epoch_reg;
  assign xing_epoch_first = xing_epoch_first_reg;

endmodule
