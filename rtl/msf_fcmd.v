// Fast-command decoder

`include "msf_defs.vh"

module msf_fcmd (
    input                          clk,
    input                          rst,
    input                          s_fcmd_valid,
    input  [                  7:0] s_fcmd_data,
    input  [     `MSF_PHASE_W-1:0] phase,
    input                          xing_start,
    input  [       `MSF_SEQ_W-1:0] seq,
    input  [      `MSF_BCID_W-1:0] bcid,
    input                          init_busy_early,
    input  [                  7:0] cal_delay,
    output                         bcr_load,
    output                         apply_receive,
    output                         apply_load,
    output                         fcmd_resync_load,
    output                         fcmd_resync_early,
    output                         cal_pulse,
    output                         cal_valid,
    output [       `MSF_SEQ_W-1:0] cal_seq,
    output                         corrected_valid,
    output [                  1:0] dropped_count,
    output                         orbit_valid,
    output                         orbit_error_valid,
    output [`MSF_VOTES_FCMD_W-1:0] vote_mismatch_count
);

  localparam PHASE_W = `MSF_PHASE_W;
  localparam SEQ_W = `MSF_SEQ_W;
  localparam CODE_W = `MSF_FCMD_CODE_W;
  localparam NUM_VOTED = 9;
  localparam VOTES_W = `MSF_VOTES_FCMD_W;
  localparam DELAY_W = 8;
  localparam [PHASE_W-1:0] LAST_PHASE = `MSF_LAST_PHASE;
  localparam [PHASE_W-1:0] ACTION_PHASE = `MSF_LAST_PHASE - 1;

  // The decoder sees a transfer one cycle late, so phase 1 holds phase 0's transfer
  localparam [PHASE_W-1:0] FIRST_INPUT_PHASE = 1;

  // Input register: valid and codeword
  localparam INPUT_W = 9;

  // Command slot: valid and code
  localparam SLOT_W = CODE_W + 1;

  // Action bits, one per command that acts on a crossing boundary
  localparam ACT_BCR = 0;
  localparam ACT_APPLY = 1;
  localparam ACT_RESYNC = 2;
  localparam ACT_CAL = 3;
  localparam ACT_W = 4;

  // Event bits counted one cycle after they happen
  localparam EVENT_CORRECTED = 0;
  localparam EVENT_DECODE_DROP = 1;
  localparam EVENT_CAL_DROP = 2;
  localparam EVENT_ORBIT = 3;
  localparam EVENT_ORBIT_ERROR = 4;
  localparam EVENT_W = 5;

  wire                 taken_reg;
  wire [   SLOT_W-1:0] pending_reg;
  wire [   SLOT_W-1:0] scheduled_reg;
  wire [    ACT_W-1:0] action_reg;
  wire                 orbit_check_reg;
  wire [  EVENT_W-1:0] event_reg;
  wire                 cal_pending_reg;
  wire [  DELAY_W-1:0] cal_count_reg;
  wire                 cal_pulse_reg;
  wire [    SEQ_W-1:0] cal_seq_reg;

  reg                  taken_next;
  reg  [   SLOT_W-1:0] pending_next;
  reg  [   SLOT_W-1:0] scheduled_next;
  reg  [    ACT_W-1:0] action_next;
  reg                  orbit_check_next;
  reg  [  EVENT_W-1:0] event_next;
  reg                  cal_pending_next;
  reg  [  DELAY_W-1:0] cal_count_next;
  reg                  cal_pulse_next;
  reg  [    SEQ_W-1:0] cal_seq_next;

  wire                 input_valid_reg;
  wire [          7:0] input_data_reg;
  wire                 init_busy_reg;

  wire [NUM_VOTED-1:0] mismatch;
  wire [  VOTES_W-1:0] mismatch_sum;
  reg  [  VOTES_W-1:0] vote_mismatch_count_reg;

  // Keep a copy of the initialization state
  msf_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_init_busy (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(init_busy_early),
      .q(init_busy_reg),
      .mismatch(mismatch[8])
  );

  // Register the port, dropping transfers of initialization
  msf_tmr_reg #(
      .WIDTH(INPUT_W)
  ) u_input (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({s_fcmd_valid && !init_busy_reg, s_fcmd_data}),
      .q({input_valid_reg, input_data_reg}),
      .mismatch(mismatch[7])
  );

  // Syndrome and overall parity
  wire [7:0] word = input_data_reg;
  wire [2:0] syndrome;
  wire       parity_odd = ^word;

  assign syndrome[0] = word[1] ^ word[3] ^ word[5] ^ word[7];
  assign syndrome[1] = word[2] ^ word[3] ^ word[6] ^ word[7];
  assign syndrome[2] = word[4] ^ word[5] ^ word[6] ^ word[7];

  // Flip the data bit a single error points at
  wire single_error = parity_odd;
  wire double_error = !parity_odd && (syndrome != 3'd0);
  wire [CODE_W-1:0] code = {
    word[7] ^ (single_error && syndrome == 3'd7),
    word[6] ^ (single_error && syndrome == 3'd6),
    word[5] ^ (single_error && syndrome == 3'd5),
    word[3] ^ (single_error && syndrome == 3'd3)
  };
  wire assigned = (code >= `MSF_FCMD_BCR) && (code <= `MSF_FCMD_RESYNC);

  // Take the first command of each crossing
  wire input_first_phase = (phase == FIRST_INPUT_PHASE);
  wire take = input_valid_reg;
  wire first = take && (input_first_phase || !taken_reg);
  wire accept = first && !double_error && assigned;
  wire decode_drop = take && !accept;

  // Pending calibration at the boundary
  wire pulse_due = cal_pending_reg && (cal_count_reg == {DELAY_W{1'b0}});
  wire cal_busy = cal_pending_reg && !pulse_due;
  wire cal_take = action_reg[ACT_CAL] && !cal_busy;
  wire cal_now = cal_take && (cal_delay == {DELAY_W{1'b0}});

  // Record the command of this crossing and hand it on once its last transfer is judged
  always @(*) begin
    taken_next = input_first_phase ? take : (taken_reg || take);
    pending_next = pending_reg;
    scheduled_next = scheduled_reg;
    if (xing_start) begin
      pending_next   = {SLOT_W{1'b0}};
      scheduled_next = accept ? {1'b1, code} : pending_reg;
    end else if (accept) begin
      pending_next = {1'b1, code};
    end
  end

  // Raise the actions of the last crossing's command in phase 8
  always @(*) begin
    action_next = {ACT_W{1'b0}};
    orbit_check_next = 1'b0;
    if (scheduled_reg[CODE_W]) begin
      if (phase == ACTION_PHASE) begin
        action_next[ACT_BCR] = (scheduled_reg[CODE_W-1:0] == `MSF_FCMD_BCR);
        action_next[ACT_APPLY] = (scheduled_reg[CODE_W-1:0] == `MSF_FCMD_APPLY);
        action_next[ACT_RESYNC] = (scheduled_reg[CODE_W-1:0] == `MSF_FCMD_RESYNC);
        action_next[ACT_CAL] = (scheduled_reg[CODE_W-1:0] == `MSF_FCMD_CAL);
      end
      if (phase == LAST_PHASE) begin
        orbit_check_next = (scheduled_reg[CODE_W-1:0] == `MSF_FCMD_ORBIT);
      end
    end
  end

  // Count down to the pulse and take a new calibration if none is waiting
  always @(*) begin
    cal_pending_next = cal_pending_reg;
    cal_count_next = cal_count_reg;
    cal_pulse_next = 1'b0;
    cal_seq_next = cal_seq_reg;
    if (phase == LAST_PHASE) begin
      cal_seq_next = seq + 1'b1;
      if (pulse_due) begin
        cal_pending_next = 1'b0;
        cal_pulse_next   = 1'b1;
      end else if (cal_pending_reg) begin
        cal_count_next = cal_count_reg - 1'b1;
      end

      if (cal_now) begin
        cal_pulse_next = 1'b1;
      end else if (cal_take) begin
        cal_pending_next = 1'b1;
        cal_count_next   = cal_delay - 1'b1;
      end
    end
  end

  // Gather the events of this cycle
  always @(*) begin
    event_next = {EVENT_W{1'b0}};
    event_next[EVENT_CORRECTED] = first && single_error;
    event_next[EVENT_DECODE_DROP] = decode_drop;
    event_next[EVENT_CAL_DROP] = action_reg[ACT_CAL] && cal_busy;
    event_next[EVENT_ORBIT] = orbit_check_reg;
    event_next[EVENT_ORBIT_ERROR] = orbit_check_reg && (bcid != {`MSF_BCID_W{1'b0}});
  end

  // Voted state
  msf_tmr_reg #(
      .WIDTH(1)
  ) u_taken (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(taken_next),
      .q(taken_reg),
      .mismatch(mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(2 * SLOT_W)
  ) u_slots (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({scheduled_next, pending_next}),
      .q({scheduled_reg, pending_reg}),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(ACT_W + 1)
  ) u_action (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({orbit_check_next, action_next}),
      .q({orbit_check_reg, action_reg}),
      .mismatch(mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(EVENT_W)
  ) u_event (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(event_next),
      .q(event_reg),
      .mismatch(mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(1 + DELAY_W)
  ) u_cal_wait (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({cal_pending_next, cal_count_next}),
      .q({cal_pending_reg, cal_count_reg}),
      .mismatch(mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_cal_pulse (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cal_pulse_next),
      .q(cal_pulse_reg),
      .mismatch(mismatch[5])
  );

  msf_tmr_reg #(
      .WIDTH(SEQ_W)
  ) u_cal_seq (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cal_seq_next),
      .q(cal_seq_reg),
      .mismatch(mismatch[6])
  );

  // Count the corrected registers
  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits (mismatch),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign bcr_load = action_reg[ACT_BCR];
  assign apply_load = action_reg[ACT_APPLY];
  assign fcmd_resync_load = action_reg[ACT_RESYNC];

  // Announce the resync one cycle ahead, for the copies in every unit
  assign fcmd_resync_early = action_next[ACT_RESYNC];

  // Send an apply in the cycle it is judged, one cycle after its transfer. An
  // apply sent in phase 8 then arrives in phase 0, which the configuration
  // unit books to the crossing before. A registered receipt would arrive in
  // phase 1 and be booked one crossing late.
  assign apply_receive = accept && (code == `MSF_FCMD_APPLY);

  assign corrected_valid = event_reg[EVENT_CORRECTED];
  assign dropped_count = {1'b0, event_reg[EVENT_DECODE_DROP]} + {1'b0, event_reg[EVENT_CAL_DROP]};
  assign orbit_valid = event_reg[EVENT_ORBIT];
  assign orbit_error_valid = event_reg[EVENT_ORBIT_ERROR];
  assign cal_pulse = cal_pulse_reg;
  assign cal_valid = cal_pulse_reg;
  assign cal_seq = cal_seq_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
