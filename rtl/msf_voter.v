// Hough voter

`include "msf_defs.vh"

module msf_voter #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter BIN_W = $clog2(NUM_BINS),
    parameter OFFSET_W = CENT_W + 1,
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W
) (
    input clk,
    input rst,
    input init_busy_early,
    input resync_load_early,
    input [`MSF_SEQ_W-1:0] seq,
    input [`MSF_SEQ_W-1:0] first_live,
    input s_clu_valid,
    input [`MSF_SEQ_W-1:0] s_clu_seq,
    input s_clu_bank,
    input [LAYER_W-1:0] s_clu_layer,
    input [CENT_W-1:0] s_clu_centroid,
    input s_close_valid,
    input [`MSF_SEQ_W-1:0] s_close_seq,
    output vote_stall,
    input [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets,
    input [2*`MSF_CFG4_W-1:0] threshold,
    output [NUM_SLOPES-1:0] m_offer_valid,
    output [`MSF_SEQ_W-1:0] m_offer_seq,
    output [NUM_SLOPES*BIN_W-1:0] m_offer_bin,
    output [NUM_SLOPES*NUM_LAYERS-1:0] m_offer_mask,
    output [NUM_SLOPES*`MSF_VOTE_COUNT_W-1:0] m_offer_count,
    output m_close_valid,
    output [`MSF_SEQ_W-1:0] m_close_seq,
    output [`MSF_CNT_STEP_W-1:0] pipe_parity_count,
    output [`MSF_CNT_STEP_W-1:0] cell_parity_count,
    output table_err_valid,
    output [`MSF_SEQ_W-1:0] table_err_seq,
    output [`MSF_CNT_STEP_W-1:0] table_err_count,
    output [`MSF_CNT_STEP_W-1:0] vote_mismatch_count
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam TAG_W = `MSF_TAG_W;
  localparam BANK_W = `MSF_ACC_BANK_W;
  localparam NUM_BANKS = `MSF_ACC_BANKS;
  localparam THRESHOLD_W = `MSF_CFG4_W;
  localparam COUNT_W = `MSF_VOTE_COUNT_W;
  localparam LANE_OFFSETS_W = 2 * NUM_LAYERS * OFFSET_CODE_W;
  localparam STEP_W = `MSF_CNT_STEP_W;
  localparam CELL_COUNT_W = $clog2(NUM_BANKS + 1);

  // Lane events are summed in groups of eight lanes, then over the groups
  localparam GROUP_LANES = 8;
  localparam NUM_GROUPS = (NUM_SLOPES + GROUP_LANES - 1) / GROUP_LANES;
  localparam GROUP_W = 7;
  localparam OWN_VOTED = 20 + NUM_GROUPS;
  localparam OWN_COUNT_W = $clog2(OWN_VOTED + 1);

  // Sweep credit, one every four cycles up to the hard limit
  localparam CREDIT_W = 7;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 7'd64;
  localparam TICK_W = 2;
  localparam integer LAST_BIN_INDEX = NUM_BINS - 1;
  localparam [BIN_W-1:0] LAST_BIN = LAST_BIN_INDEX[BIN_W-1:0];
  localparam [SEQ_W-1:0] INIT_CLOSED = `MSF_INIT_XINGS - 1;

  // Lane stage checks and the sweeps they can drop
  localparam NUM_CHECKS = 3;
  localparam HISTORY_W = NUM_CHECKS + 1;
  localparam REWIND_W = $clog2(HISTORY_W + 1);
  localparam integer BIN_COUNT = NUM_BINS;
  localparam [BIN_W-1:0] BIN_WRAP = BIN_COUNT[BIN_W-1:0];

  // Close pipeline beside the read, modify and write stages
  localparam CLOSE_STAGES = 3;

  // Voted control state
  wire [BIN_W-1:0] visit_addr_reg;
  wire [TICK_W-1:0] tick_reg;
  wire [CREDIT_W-1:0] credit_reg;
  wire vote_stall_reg;
  wire [SEQ_W-1:0] closed_through_reg;
  wire [OWN_VOTED-1:0] mismatch;

  // Keep copies of the initialization state and the resync, and decide one
  // cycle ahead whether the sweep may run
  wire init_busy_reg;
  wire resync_load_reg;
  wire sweep_ready_reg;
  wire sweep_ready_next;

  msf_tmr_reg #(
      .WIDTH(3),
      .RESET_VALUE(3'b100)
  ) u_control (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({init_busy_early, resync_load_early, sweep_ready_next}),
      .q({init_busy_reg, resync_load_reg, sweep_ready_reg}),
      .mismatch(mismatch[19])
  );

  // Choose the operation of this cycle. A vote arriving with a resync
  // belongs to a discarded crossing and is dropped. The sweep waits in the
  // cycle that raises the stall, so the held-back cycle finds the credit at
  // its limit and no vote cycle is given up below it.
  wire op_init = init_busy_reg;
  wire op_sweep = sweep_ready_reg && !s_clu_valid;

  // Find the sweeps to repeat. A lane reports the stage of every operation it
  // drops, and the sweep history says whether that operation was a sweep. The
  // address steps back over every sweep issued since the oldest dropped one,
  // because the lane's own copy of the address may be the field that failed.
  wire [NUM_SLOPES*NUM_CHECKS-1:0] lane_stage_drop;
  wire [NUM_CHECKS-1:0] stage_drop_reg;
  wire [HISTORY_W-1:0] sweep_history_reg;
  reg [NUM_CHECKS-1:0] stage_drop_next;
  reg [REWIND_W-1:0] sweeps_since;
  reg [REWIND_W-1:0] rewind;
  integer drop_lane;
  integer age;

  always @* begin
    stage_drop_next = {NUM_CHECKS{1'b0}};
    for (drop_lane = 0; drop_lane < NUM_SLOPES; drop_lane = drop_lane + 1) begin
      stage_drop_next = stage_drop_next | lane_stage_drop[drop_lane*NUM_CHECKS+:NUM_CHECKS];
    end
  end

  // Bit i of the history is a sweep issued i + 1 cycles ago, and the
  // operation checked in stage s one cycle ago was issued s + 2 cycles ago.
  always @* begin
    sweeps_since = {REWIND_W{1'b0}};
    rewind = {REWIND_W{1'b0}};
    for (age = 0; age < HISTORY_W; age = age + 1) begin
      sweeps_since = sweeps_since + {{(REWIND_W - 1) {1'b0}}, sweep_history_reg[age]};
      if ((age > 0) && stage_drop_reg[age-1] && sweep_history_reg[age]) begin
        rewind = sweeps_since;
      end
    end
  end

  wire [HISTORY_W-1:0] sweep_history_next = {sweep_history_reg[HISTORY_W-2:0], op_sweep};

  msf_tmr_reg #(
      .WIDTH(NUM_CHECKS + HISTORY_W)
  ) u_sweep_repeat (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({stage_drop_next, sweep_history_next}),
      .q({stage_drop_reg, sweep_history_reg}),
      .mismatch(mismatch[18])
  );

  // Step the sweep and initialization address, or step it back to repeat
  wire [BIN_W-1:0] rewind_addr = {{(BIN_W - REWIND_W) {1'b0}}, rewind};
  wire [BIN_W-1:0] visit_back = visit_addr_reg - rewind_addr +
      ((visit_addr_reg < rewind_addr) ? BIN_WRAP : {BIN_W{1'b0}});
  wire [BIN_W-1:0] visit_step = (visit_addr_reg == LAST_BIN) ? {BIN_W{1'b0}} :
      visit_addr_reg + {{(BIN_W - 1) {1'b0}}, 1'b1};
  wire [BIN_W-1:0] visit_addr_next = (rewind != {REWIND_W{1'b0}}) ? visit_back :
      ((op_init || op_sweep) ? visit_step : visit_addr_reg);

  msf_tmr_reg #(
      .WIDTH(BIN_W)
  ) u_visit_addr (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(visit_addr_next),
      .q(visit_addr_reg),
      .mismatch(mismatch[0])
  );

  // Earn and spend sweep credit
  wire tick_earn = (tick_reg == {TICK_W{1'b1}});
  wire [TICK_W-1:0] tick_next = init_busy_reg ? {TICK_W{1'b0}} :
      tick_reg + {{(TICK_W - 1) {1'b0}}, 1'b1};
  wire [CREDIT_W:0] credit_sum = {1'b0, credit_reg} + {{CREDIT_W{1'b0}}, tick_earn} -
      {{CREDIT_W{1'b0}}, op_sweep};
  wire [CREDIT_W-1:0] credit_next = init_busy_reg ? {CREDIT_W{1'b0}} :
      ((credit_sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX : credit_sum[CREDIT_W-1:0]);

  // Stall once per credit at the limit, because the stalled cycle spends it
  wire vote_stall_next = !init_busy_reg && (credit_next == CREDIT_MAX) && !vote_stall_reg;

  // Let the sweep run in the next cycle if it has credit and no stall
  assign sweep_ready_next = !init_busy_early && !vote_stall_next &&
      (credit_next != {CREDIT_W{1'b0}});

  msf_tmr_reg #(
      .WIDTH(TICK_W)
  ) u_tick (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(tick_next),
      .q(tick_reg),
      .mismatch(mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(CREDIT_W)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(credit_next),
      .q(credit_reg),
      .mismatch(mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_vote_stall (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(vote_stall_next),
      .q(vote_stall_reg),
      .mismatch(mismatch[3])
  );

  // Follow the close stream. A resync in phase 8 of R - 1 closes every
  // crossing before R, so the sweep clears their cells.
  wire [SEQ_W-1:0] closed_through_next = init_busy_reg ? first_live - {{(SEQ_W - 1) {1'b0}}, 1'b1} :
      (resync_load_reg ? seq : (s_close_valid ? s_close_seq : closed_through_reg));

  msf_tmr_reg #(
      .WIDTH(SEQ_W),
      .RESET_VALUE(INIT_CLOSED)
  ) u_closed_through (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(closed_through_next),
      .q(closed_through_reg),
      .mismatch(mismatch[4])
  );

  // Find the two open tags of every bank
  wire [NUM_BANKS*TAG_W-1:0] open_tag_first_reg;
  wire [NUM_BANKS*TAG_W-1:0] open_tag_second_reg;
  reg [NUM_BANKS*TAG_W-1:0] open_tag_first_next;
  reg [NUM_BANKS*TAG_W-1:0] open_tag_second_next;
  reg [TAG_W-1:0] open_tag;
  // Cells carry a 7-bit crossing, so the top bit of the sequence is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEQ_W-1:0] open_from = closed_through_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  integer bank;

  // A bank below the first open crossing's bank opens in the next tag
  always @* begin
    open_tag = {TAG_W{1'b0}};
    open_tag_first_next = {NUM_BANKS * TAG_W{1'b0}};
    open_tag_second_next = {NUM_BANKS * TAG_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      open_tag = open_from[BANK_W+:TAG_W] +
          {{(TAG_W - 1) {1'b0}}, (bank[BANK_W-1:0] < open_from[BANK_W-1:0])};
      open_tag_first_next[bank*TAG_W+:TAG_W] = open_tag;
      open_tag_second_next[bank*TAG_W+:TAG_W] = open_tag + {{(TAG_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Vote the open tags, because a wrong tag lets the sweep clear a live crossing
  msf_tmr_reg #(
      .WIDTH(2 * NUM_BANKS * TAG_W)
  ) u_open_tags (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({open_tag_second_next, open_tag_first_next}),
      .q({open_tag_second_reg, open_tag_first_reg}),
      .mismatch(mismatch[5])
  );

  // Carry the cluster's crossing and the close beside the lanes, voted
  wire [SEQ_W-1:0] read_seq_reg;
  wire [SEQ_W-1:0] modify_seq_reg;
  wire [SEQ_W-1:0] write_seq_reg;
  wire [SEQ_W-1:0] offer_seq_reg;
  wire [CLOSE_STAGES-1:0] close_valid_reg;
  wire [SEQ_W-1:0] read_close_seq_reg;
  wire [SEQ_W-1:0] modify_close_seq_reg;
  wire [SEQ_W-1:0] write_close_seq_reg;
  wire m_close_valid_reg;
  wire [SEQ_W-1:0] m_close_seq_reg;
  wire [CLOSE_STAGES-1:0] close_valid_next = resync_load_reg ? {CLOSE_STAGES{1'b0}} :
      {close_valid_reg[CLOSE_STAGES-2:0], s_close_valid};
  wire m_close_valid_next = close_valid_reg[CLOSE_STAGES-1] && !resync_load_reg;

  msf_tmr_reg #(
      .WIDTH(4 * SEQ_W)
  ) u_seq_pipe (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({s_clu_seq, read_seq_reg, modify_seq_reg, write_seq_reg}),
      .q({read_seq_reg, modify_seq_reg, write_seq_reg, offer_seq_reg}),
      .mismatch(mismatch[6])
  );

  msf_tmr_reg #(
      .WIDTH((CLOSE_STAGES + 1) * (1 + SEQ_W))
  ) u_close_pipe (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        close_valid_next,
        m_close_valid_next,
        s_close_seq,
        read_close_seq_reg,
        modify_close_seq_reg,
        write_close_seq_reg
      }),
      .q({
        close_valid_reg,
        m_close_valid_reg,
        read_close_seq_reg,
        modify_close_seq_reg,
        write_close_seq_reg,
        m_close_seq_reg
      }),
      .mismatch(mismatch[7])
  );

  // Carry the threshold of the cluster's bank
  reg  [THRESHOLD_W-1:0] read_threshold_reg;
  reg  [THRESHOLD_W-1:0] modify_threshold_reg;
  reg  [THRESHOLD_W-1:0] write_threshold_reg;
  wire [THRESHOLD_W-1:0] cluster_threshold = threshold[s_clu_bank*THRESHOLD_W+:THRESHOLD_W];

  always @(posedge clk) begin
    read_threshold_reg   <= cluster_threshold;
    modify_threshold_reg <= read_threshold_reg;
    write_threshold_reg  <= modify_threshold_reg;
  end

  // Report a double error in an offset with the cluster's crossing, voted
  // because the crossing picks the frame that is flagged
  wire [NUM_SLOPES-1:0] lane_offset_error;
  wire table_err_valid_reg;
  wire [SEQ_W-1:0] table_err_seq_reg;

  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_table_err (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({|lane_offset_error, read_seq_reg}),
      .q({table_err_valid_reg, table_err_seq_reg}),
      .mismatch(mismatch[8])
  );

  // Sum the lane events of each group
  wire [NUM_SLOPES*CELL_COUNT_W-1:0] lane_cell_errors;
  wire [NUM_SLOPES*2-1:0] lane_pipe_errors;
  wire [NUM_SLOPES-1:0] lane_mismatch;
  reg [NUM_GROUPS*GROUP_W-1:0] group_cell_next;
  reg [NUM_GROUPS*GROUP_W-1:0] group_pipe_next;
  wire [NUM_GROUPS*GROUP_W-1:0] group_table_next;
  wire [NUM_GROUPS*GROUP_W-1:0] group_vote_next;
  wire [NUM_GROUPS*GROUP_W-1:0] group_cell_reg;
  wire [NUM_GROUPS*GROUP_W-1:0] group_pipe_reg;
  wire [NUM_GROUPS*GROUP_W-1:0] group_table_reg;
  wire [NUM_GROUPS*GROUP_W-1:0] group_vote_reg;
  wire [OWN_COUNT_W-1:0] own_votes_next;
  wire [OWN_COUNT_W-1:0] own_votes_reg;
  integer group;
  integer member;
  integer lane_index;

  always @* begin
    group_cell_next = {NUM_GROUPS * GROUP_W{1'b0}};
    group_pipe_next = {NUM_GROUPS * GROUP_W{1'b0}};
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP_LANES; member = member + 1) begin
        lane_index = group * GROUP_LANES + member;
        if (lane_index < NUM_SLOPES) begin
          group_cell_next[group*GROUP_W+:GROUP_W] = group_cell_next[group*GROUP_W+:GROUP_W] +
              {{(GROUP_W - CELL_COUNT_W) {1'b0}}, lane_cell_errors[lane_index*CELL_COUNT_W+:CELL_COUNT_W]};
          group_pipe_next[group*GROUP_W+:GROUP_W] = group_pipe_next[group*GROUP_W+:GROUP_W] +
              {{(GROUP_W - 2) {1'b0}}, lane_pipe_errors[lane_index*2+:2]};
        end
      end
    end
  end

  // Give each group of lanes its own copy of the operation controls and
  // the visit address, loaded with the values of the central registers, and
  // count the offset errors and corrections of each group
  wire [NUM_GROUPS-1:0] group_op_init;
  wire [NUM_GROUPS-1:0] group_op_vote;
  wire [NUM_GROUPS-1:0] group_op_sweep;
  wire [NUM_GROUPS-1:0] group_flush;
  wire [NUM_GROUPS*BIN_W-1:0] group_visit_addr;

  genvar group_index;
  generate
    for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin : gen_group
      localparam FIRST_LANE = group_index * GROUP_LANES;
      localparam MEMBERS = (NUM_SLOPES - FIRST_LANE < GROUP_LANES) ? NUM_SLOPES - FIRST_LANE : GROUP_LANES;
      wire lane_init_busy;
      wire lane_resync_load;
      wire lane_sweep_ready;

      msf_tmr_reg #(
          .WIDTH(3 + BIN_W),
          .RESET_VALUE({3'b100, {BIN_W{1'b0}}})
      ) u_lane_control (
          .clk(clk),
          .rst(rst),
          .en(1'b1),
          .d({init_busy_early, resync_load_early, sweep_ready_next, visit_addr_next}),
          .q({
            lane_init_busy,
            lane_resync_load,
            lane_sweep_ready,
            group_visit_addr[group_index*BIN_W+:BIN_W]
          }),
          .mismatch(mismatch[20+group_index])
      );

      assign group_op_init[group_index] = lane_init_busy;
      assign group_op_vote[group_index] = !lane_init_busy && !lane_resync_load && s_clu_valid;
      assign group_op_sweep[group_index] = lane_sweep_ready && !s_clu_valid;
      assign group_flush[group_index] = lane_resync_load;

      msf_count_ones #(
          .IN_W (MEMBERS),
          .OUT_W(GROUP_W)
      ) u_table_count (
          .bits (lane_offset_error[FIRST_LANE+:MEMBERS]),
          .count(group_table_next[group_index*GROUP_W+:GROUP_W])
      );

      msf_count_ones #(
          .IN_W (MEMBERS),
          .OUT_W(GROUP_W)
      ) u_vote_count (
          .bits (lane_mismatch[FIRST_LANE+:MEMBERS]),
          .count(group_vote_next[group_index*GROUP_W+:GROUP_W])
      );
    end
  endgenerate

  // Count the corrections of the voter's own registers
  msf_count_ones #(
      .IN_W (OWN_VOTED),
      .OUT_W(OWN_COUNT_W)
  ) u_own_count (
      .bits (mismatch),
      .count(own_votes_next)
  );

  // Register the group sums, voted like the counters they feed
  msf_tmr_reg #(
      .WIDTH(NUM_GROUPS * GROUP_W)
  ) u_group_cell (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(group_cell_next),
      .q(group_cell_reg),
      .mismatch(mismatch[9])
  );

  msf_tmr_reg #(
      .WIDTH(NUM_GROUPS * GROUP_W)
  ) u_group_pipe (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(group_pipe_next),
      .q(group_pipe_reg),
      .mismatch(mismatch[10])
  );

  msf_tmr_reg #(
      .WIDTH(NUM_GROUPS * GROUP_W)
  ) u_group_table (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(group_table_next),
      .q(group_table_reg),
      .mismatch(mismatch[11])
  );

  msf_tmr_reg #(
      .WIDTH(NUM_GROUPS * GROUP_W)
  ) u_group_vote (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(group_vote_next),
      .q(group_vote_reg),
      .mismatch(mismatch[12])
  );

  msf_tmr_reg #(
      .WIDTH(OWN_COUNT_W)
  ) u_own_votes (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(own_votes_next),
      .q(own_votes_reg),
      .mismatch(mismatch[13])
  );

  // Sum the groups
  reg  [STEP_W-1:0] cell_total_next;
  reg  [STEP_W-1:0] pipe_total_next;
  reg  [STEP_W-1:0] table_total_next;
  reg  [STEP_W-1:0] vote_total_next;
  wire [STEP_W-1:0] cell_total_reg;
  wire [STEP_W-1:0] pipe_total_reg;
  wire [STEP_W-1:0] table_total_reg;
  wire [STEP_W-1:0] vote_total_reg;

  always @* begin
    cell_total_next  = {STEP_W{1'b0}};
    pipe_total_next  = {STEP_W{1'b0}};
    table_total_next = {STEP_W{1'b0}};
    vote_total_next  = {{(STEP_W - OWN_COUNT_W) {1'b0}}, own_votes_reg};
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      cell_total_next = cell_total_next +
          {{(STEP_W - GROUP_W) {1'b0}}, group_cell_reg[group*GROUP_W+:GROUP_W]};
      pipe_total_next = pipe_total_next +
          {{(STEP_W - GROUP_W) {1'b0}}, group_pipe_reg[group*GROUP_W+:GROUP_W]};
      table_total_next = table_total_next +
          {{(STEP_W - GROUP_W) {1'b0}}, group_table_reg[group*GROUP_W+:GROUP_W]};
      vote_total_next = vote_total_next +
          {{(STEP_W - GROUP_W) {1'b0}}, group_vote_reg[group*GROUP_W+:GROUP_W]};
    end
  end

  // Register the totals, voted like the counters they feed
  msf_tmr_reg #(
      .WIDTH(STEP_W)
  ) u_cell_total (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(cell_total_next),
      .q(cell_total_reg),
      .mismatch(mismatch[14])
  );

  msf_tmr_reg #(
      .WIDTH(STEP_W)
  ) u_pipe_total (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(pipe_total_next),
      .q(pipe_total_reg),
      .mismatch(mismatch[15])
  );

  msf_tmr_reg #(
      .WIDTH(STEP_W)
  ) u_table_total (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(table_total_next),
      .q(table_total_reg),
      .mismatch(mismatch[16])
  );

  msf_tmr_reg #(
      .WIDTH(STEP_W)
  ) u_vote_total (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(vote_total_next),
      .q(vote_total_reg),
      .mismatch(mismatch[17])
  );

  // One lane per slope bin
  genvar slope;
  genvar entry;
  generate
    for (slope = 0; slope < NUM_SLOPES; slope = slope + 1) begin : gen_lane
      wire [LANE_OFFSETS_W-1:0] lane_offsets;

      // Gather the offsets of this slope, bank at the upper index
      for (entry = 0; entry < 2 * NUM_LAYERS; entry = entry + 1) begin : gen_offset
        assign lane_offsets[entry*OFFSET_CODE_W+:OFFSET_CODE_W] =
            offsets[(entry*NUM_SLOPES+slope)*OFFSET_CODE_W+:OFFSET_CODE_W];
      end

      msf_voter_lane #(
          .NUM_LAYERS(NUM_LAYERS),
          .NUM_STRIPS(NUM_STRIPS),
          .NUM_BINS(NUM_BINS),
          .LAYER_W(LAYER_W),
          .STRIP_W(STRIP_W),
          .CENT_W(CENT_W),
          .BIN_W(BIN_W),
          .OFFSET_W(OFFSET_W),
          .OFFSET_CODE_W(OFFSET_CODE_W),
          .CELL_COUNT_W(CELL_COUNT_W),
          .NUM_CHECKS(NUM_CHECKS)
      ) u_lane (
          .clk(clk),
          .rst(rst),
          .flush(group_flush[slope/GROUP_LANES]),
          .op_vote(group_op_vote[slope/GROUP_LANES]),
          .op_sweep(group_op_sweep[slope/GROUP_LANES]),
          .op_init(group_op_init[slope/GROUP_LANES]),
          .op_cfg_bank(s_clu_bank),
          .op_layer(s_clu_layer),
          .op_centroid(s_clu_centroid),
          .op_acc_bank(s_clu_seq[BANK_W-1:0]),
          .op_tag(s_clu_seq[BANK_W+:TAG_W]),
          .op_visit_addr(group_visit_addr[(slope/GROUP_LANES)*BIN_W+:BIN_W]),
          .lane_offsets(lane_offsets),
          .open_tag_first(open_tag_first_reg),
          .open_tag_second(open_tag_second_reg),
          .write_threshold(write_threshold_reg),
          .offer_valid(m_offer_valid[slope]),
          .offer_bin(m_offer_bin[slope*BIN_W+:BIN_W]),
          .offer_mask(m_offer_mask[slope*NUM_LAYERS+:NUM_LAYERS]),
          .offer_count(m_offer_count[slope*COUNT_W+:COUNT_W]),
          .cell_errors(lane_cell_errors[slope*CELL_COUNT_W+:CELL_COUNT_W]),
          .pipe_errors(lane_pipe_errors[slope*2+:2]),
          .stage_drop(lane_stage_drop[slope*NUM_CHECKS+:NUM_CHECKS]),
          .offset_error(lane_offset_error[slope]),
          .vote_mismatch(lane_mismatch[slope])
      );
    end
  endgenerate

  assign vote_stall = vote_stall_reg;
  assign m_offer_seq = offer_seq_reg;
  assign m_close_valid = m_close_valid_reg;
  assign m_close_seq = m_close_seq_reg;
  assign pipe_parity_count = pipe_total_reg;
  assign cell_parity_count = cell_total_reg;
  assign table_err_valid = table_err_valid_reg;
  assign table_err_seq = table_err_seq_reg;
  assign table_err_count = table_total_reg;
  assign vote_mismatch_count = vote_total_reg;

endmodule
