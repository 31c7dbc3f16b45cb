// Cover points of the test plan

`include "msf_defs.vh"

// Counter events, resyncs and the epoch switch at the top level
module msf_cover_top #(
    parameter NUM_PORTS = 4,
    parameter STRIP_W   = 9
) (
    input                                               clk,
    input                                               rst,
    input [                           `MSF_PHASE_W-1:0] phase,
    input [                             `MSF_SEQ_W-1:0] seq,
    input [                          `MSF_HB_BANKS-1:0] xing_bank,
    input [                          `MSF_HB_BANKS-1:0] xing_epoch_first,
    input                                               clu_valid,
    input [                             `MSF_SEQ_W-1:0] clu_seq,
    input                                               clu_bank,
    input [                              NUM_PORTS-1:0] head_valid,
    input                                               fcmd_resync_load,
    input [`MSF_NUM_COUNTERS*`MSF_CNT_STEP_W-1:0] counter_inc,
    input                                               apply_refuse,
    input [                                        7:0] status,
    input [                      NUM_PORTS*STRIP_W-1:0] mask_strip,
    input [                              NUM_PORTS-1:0] mask_pair
);

  localparam STEP_W = `MSF_CNT_STEP_W;
  localparam IN_FLIGHT = `MSF_MAX_LATENESS;
  localparam STATUS_DRAIN = 1;
  localparam STATUS_APPLY_REFUSED = 5;
  localparam FLAG_WAIT = 3;

  function automatic bit counted(int index);
    return counter_inc[index*STEP_W+:STEP_W] != '0;
  endfunction

  // Follow the old-epoch crossings still voting after each epoch switch
  bit tracking;
  bit [`MSF_SEQ_W-1:0] switch_seq;
  bit new_bank;
  bit [IN_FLIGHT-1:0] old_voted;
  wire [`MSF_SEQ_W-1:0] old_distance = switch_seq - clu_seq;

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      old_voted <= '0;
    end else if (phase == 4'd1 && xing_epoch_first[seq[3:0]]) begin
      tracking <= 1'b1;
      switch_seq <= seq;
      new_bank <= xing_bank[seq[3:0]];
      old_voted <= '0;
    end else if (tracking && clu_valid && clu_bank != new_bank && old_distance >= 1 &&
                 old_distance <= IN_FLIGHT) begin
      old_voted[old_distance-1] <= 1'b1;
    end
  end

  // Epoch switch with six crossings in flight
  c_apply_six_in_flight :
  cover property (@(posedge clk) disable iff (rst) tracking && (&old_voted));

  // Follow an apply refused and flagged in the drain of the last switch
  bit [1:0] six_flag_wait;
  bit refused_in_drain;

  always @(posedge clk) begin
    if (rst || (phase == 4'd1 && xing_epoch_first[seq[3:0]])) begin
      six_flag_wait <= '0;
      refused_in_drain <= 1'b0;
    end else if (status[STATUS_APPLY_REFUSED]) begin
      six_flag_wait <= '0;
      if (six_flag_wait != '0) refused_in_drain <= 1'b1;
    end else if (tracking && apply_refuse && status[STATUS_DRAIN]) begin
      six_flag_wait <= FLAG_WAIT;
    end else if (six_flag_wait != '0) begin
      six_flag_wait <= six_flag_wait - 1'b1;
    end
  end

  // Six-in-flight switch with a second apply refused and flagged in its drain
  wire six_then_refused = tracking && (&old_voted) && refused_in_drain;
  bit six_then_refused_reg;

  always @(posedge clk) begin
    six_then_refused_reg <= six_then_refused;
  end

  c_apply_six_then_refused :
  cover property (@(posedge clk) disable iff (rst) six_then_refused && !six_then_refused_reg);

  // Strip mask read of an accepted hit correcting a single error
  // The decoder flags sit in one generate block per port, which a bind cannot reach port by
  // port, so they are read by hierarchical name.
  wire [NUM_PORTS-1:0] mask_corrected;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_mask_read
      wire request = g_port[port].u_intake_port.request_valid_reg;
      wire even_single = u_config.u_tables.g_mask_port[port].even_single;
      wire odd_single = u_config.u_tables.g_mask_port[port].odd_single;
      wire odd_strip = mask_strip[port*STRIP_W];
      wire used_single = mask_pair[port] ? (even_single || odd_single) :
          odd_strip ? odd_single : even_single;
      assign mask_corrected[port] = request && used_single;
    end
  endgenerate

  c_mask_read_corrected :
  cover property (@(posedge clk) disable iff (rst) |mask_corrected);

  // Overload counters
  c_forced_close :
  cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_FORCED_CLOSES));
  c_queue_drop : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_QUEUE_DROPS));
  c_hitbuf_overflow :
  cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_HITBUF_OVF));

  // Command resync while port queues hold entries
  c_resync_mid_traffic :
  cover property (@(posedge clk) disable iff (rst) fcmd_resync_load && (|head_valid));

  // Corrected voted registers, one point per unit counter
  c_votes_timer : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_TIMER));
  c_votes_intake : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_INTAKE));
  c_votes_merge : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_MERGE));
  c_votes_voter : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_VOTER));
  c_votes_collector :
  cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_COLLECTOR));
  c_votes_fitter : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_FITTER));
  c_votes_framer : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_FRAMER));
  c_votes_config : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_CONFIG));
  c_votes_fcmd : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_FCMD));
  c_votes_i2c : cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_I2C));
  c_votes_counters :
  cover property (@(posedge clk) disable iff (rst) counted(`MSF_CNT_VOTES_COUNTERS));

endmodule

// Forwarding, saturation and corrected offsets in one voter lane
module msf_cover_voter_lane #(
    parameter BANK_W = 3
) (
    input              clk,
    input              rst,
    input              modify_live,
    input              modify_vote,
    input              modify_sweep,
    input [BANK_W-1:0] modify_bank,
    input              forward_write,
    input              forward_hold,
    input              write_enable,
    input              write_vote,
    input              write_sweep,
    input [BANK_W-1:0] write_bank,
    input              cell_live,
    input              count_full,
    input              count_below_full,
    input              layer_seen,
    input              offset_corrected
);

  // Remember the operation written last cycle, whose word the lane holds
  bit hold_vote;
  bit hold_sweep;
  bit [BANK_W-1:0] hold_bank;

  always @(posedge clk) begin
    hold_vote  <= write_enable && write_vote;
    hold_sweep <= write_enable && write_sweep;
    hold_bank  <= write_bank;
  end

  wire from_write = forward_write && write_enable;
  wire from_hold = forward_hold && !from_write;
  wire vote_now = modify_live && modify_vote;

  // Two votes on one cell at distances one and two
  c_forward_one :
  cover property (@(posedge clk) disable iff (rst)
      vote_now && from_write && write_vote && write_bank == modify_bank);
  c_forward_two :
  cover property (@(posedge clk) disable iff (rst)
      vote_now && from_hold && hold_vote && hold_bank == modify_bank);

  // A sweep and a vote on one word, in either order
  c_sweep_vote_word :
  cover property (@(posedge clk) disable iff (rst)
      modify_live && ((modify_vote && ((from_write && write_sweep) || (from_hold && hold_sweep))) ||
      (modify_sweep && ((from_write && write_vote) || (from_hold && hold_vote)))));

  // Duplicate layer filling the count, then voting into a full count
  c_count_saturates :
  cover property (@(posedge clk) disable iff (rst)
      vote_now && cell_live && count_below_full && layer_seen);
  c_saturated_mask_kept :
  cover property (@(posedge clk) disable iff (rst) vote_now && cell_live && count_full && layer_seen);

  // Vote reading an offset with a corrected single error
  c_offset_read_corrected : cover property (@(posedge clk) disable iff (rst) offset_corrected);

endmodule

// Lateness outcomes of one intake port
module msf_cover_intake (
    input clk,
    input rst,
    input xing_start,
    input edge_accepted,
    input late_valid,
    input oow_valid
);

  // Gather the outcomes of each crossing
  bit seen_edge;
  bit seen_late;

  always @(posedge clk) begin
    if (rst || xing_start) begin
      seen_edge <= edge_accepted;
      seen_late <= late_valid;
    end else begin
      seen_edge <= seen_edge || edge_accepted;
      seen_late <= seen_late || late_valid;
    end
  end

  c_lateness_6_accepted : cover property (@(posedge clk) disable iff (rst) edge_accepted);
  c_lateness_7_dropped : cover property (@(posedge clk) disable iff (rst) late_valid);
  c_lateness_6_and_7_one_crossing :
  cover property (@(posedge clk) disable iff (rst) seen_edge && seen_late);
  c_out_of_window : cover property (@(posedge clk) disable iff (rst) oow_valid);

endmodule

// Fast-command decoding
module msf_cover_fcmd (
    input                        clk,
    input                        rst,
    input                        take,
    input                        first,
    input                        accept,
    input                        single_error,
    input                        double_error,
    input [                 7:0] word,
    input [`MSF_FCMD_CODE_W-1:0] code
);

  // Name the command that a double error came from when only one command is two bits away
  function automatic bit double_from(bit [3:0] command);
    int near = 0;
    for (int other = `MSF_FCMD_BCR; other <= `MSF_FCMD_RESYNC; other++) begin
      if ($countones(word ^ msf_ecc_pkg::fcmd_codeword(4'(other))) == 2) near++;
    end
    return near == 1 && $countones(word ^ msf_ecc_pkg::fcmd_codeword(command)) == 2;
  endfunction

  wire corrected = accept && single_error;
  wire double_dropped = take && first && double_error;

  c_fcmd_bcr : cover property (@(posedge clk) disable iff (rst) accept && code == `MSF_FCMD_BCR);
  c_fcmd_orbit :
  cover property (@(posedge clk) disable iff (rst) accept && code == `MSF_FCMD_ORBIT);
  c_fcmd_apply :
  cover property (@(posedge clk) disable iff (rst) accept && code == `MSF_FCMD_APPLY);
  c_fcmd_cal : cover property (@(posedge clk) disable iff (rst) accept && code == `MSF_FCMD_CAL);
  c_fcmd_resync :
  cover property (@(posedge clk) disable iff (rst) accept && code == `MSF_FCMD_RESYNC);

  // Single errors corrected, per command
  c_fcmd_corrected_bcr :
  cover property (@(posedge clk) disable iff (rst) corrected && code == `MSF_FCMD_BCR);
  c_fcmd_corrected_orbit :
  cover property (@(posedge clk) disable iff (rst) corrected && code == `MSF_FCMD_ORBIT);
  c_fcmd_corrected_apply :
  cover property (@(posedge clk) disable iff (rst) corrected && code == `MSF_FCMD_APPLY);
  c_fcmd_corrected_cal :
  cover property (@(posedge clk) disable iff (rst) corrected && code == `MSF_FCMD_CAL);
  c_fcmd_corrected_resync :
  cover property (@(posedge clk) disable iff (rst) corrected && code == `MSF_FCMD_RESYNC);

  // Double errors dropped, per command
  c_fcmd_double_dropped_bcr :
  cover property (@(posedge clk) disable iff (rst) double_dropped && double_from(`MSF_FCMD_BCR));
  c_fcmd_double_dropped_orbit :
  cover property (@(posedge clk) disable iff (rst) double_dropped && double_from(`MSF_FCMD_ORBIT));
  c_fcmd_double_dropped_apply :
  cover property (@(posedge clk) disable iff (rst) double_dropped && double_from(`MSF_FCMD_APPLY));
  c_fcmd_double_dropped_cal :
  cover property (@(posedge clk) disable iff (rst) double_dropped && double_from(`MSF_FCMD_CAL));
  c_fcmd_double_dropped_resync :
  cover property (@(posedge clk) disable iff (rst)
      double_dropped && double_from(`MSF_FCMD_RESYNC));

  c_fcmd_second_dropped : cover property (@(posedge clk) disable iff (rst) take && !first);

endmodule

// Watchdog resync causes
module msf_cover_watchdog (
    input clk,
    input rst,
    input stall,
    input close_late,
    input slot_missing
);

  c_watchdog_close_check :
  cover property (@(posedge clk) disable iff (rst) stall && close_late);
  c_watchdog_slot_check :
  cover property (@(posedge clk) disable iff (rst) stall && slot_missing && !close_late);

endmodule

// Resync in the drain
module msf_cover_config (
    input clk,
    input rst,
    input resync_load,
    input drain
);

  c_resync_drain : cover property (@(posedge clk) disable iff (rst) resync_load && drain);

endmodule

// Refused applies as STATUS shows them
module msf_cover_status (
    input       clk,
    input       rst,
    input       apply_refuse,
    input [7:0] status
);

  localparam STATUS_DRAIN = 1;
  localparam STATUS_COPY = 2;
  localparam STATUS_APPLY_REFUSED = 5;
  localparam FLAG_WAIT = 3;

  // Wait for the flag of an apply refused while the flag was clear
  bit [1:0] drain_wait;
  bit [1:0] copy_wait;

  always @(posedge clk) begin
    if (rst || status[STATUS_APPLY_REFUSED]) begin
      drain_wait <= '0;
      copy_wait  <= '0;
    end else begin
      if (apply_refuse && status[STATUS_DRAIN]) drain_wait <= FLAG_WAIT;
      else if (drain_wait != '0) drain_wait <= drain_wait - 1'b1;
      if (apply_refuse && status[STATUS_COPY]) copy_wait <= FLAG_WAIT;
      else if (copy_wait != '0) copy_wait <= copy_wait - 1'b1;
    end
  end

  c_apply_refused_drain :
  cover property (@(posedge clk) disable iff (rst)
      drain_wait != '0 && status[STATUS_APPLY_REFUSED]);
  c_apply_refused_copy :
  cover property (@(posedge clk) disable iff (rst)
      copy_wait != '0 && status[STATUS_APPLY_REFUSED]);

endmodule

// Crossing-counter wrap
module msf_cover_timer (
    input                    clk,
    input                    rst,
    input                    wrap,
    input [`MSF_BCID_W-1:0] orbit_length
);

  c_orbit_wrap : cover property (@(posedge clk) disable iff (rst) wrap);
  c_orbit_wrap_shortest :
  cover property (@(posedge clk) disable iff (rst) wrap && orbit_length == `MSF_ORBIT_MIN);
  c_orbit_wrap_longest :
  cover property (@(posedge clk) disable iff (rst) wrap && (&orbit_length));

endmodule

// Scrub results of the mask and offset tables
module msf_cover_tables (
    input clk,
    input rst,
    input mask_scrub_fixed,
    input mask_scrub_double,
    input offset_scrub_fixed,
    input offset_scrub_double
);

  c_scrub_mask_single : cover property (@(posedge clk) disable iff (rst) mask_scrub_fixed);
  c_scrub_mask_double : cover property (@(posedge clk) disable iff (rst) mask_scrub_double);
  c_scrub_offset_single : cover property (@(posedge clk) disable iff (rst) offset_scrub_fixed);
  c_scrub_offset_double : cover property (@(posedge clk) disable iff (rst) offset_scrub_double);

endmodule

// Scrub results and fitter reads of the coefficient table
module msf_cover_coef (
    input clk,
    input rst,
    input scrub_fixed,
    input scrub_double,
    input fitter_read,
    input read_single
);

  // Line up the fitter's read with its data a cycle later
  bit fitter_read_reg;

  always @(posedge clk) begin
    fitter_read_reg <= !rst && fitter_read;
  end

  c_scrub_coef_single : cover property (@(posedge clk) disable iff (rst) scrub_fixed);
  c_scrub_coef_double : cover property (@(posedge clk) disable iff (rst) scrub_double);
  c_coef_read_corrected :
  cover property (@(posedge clk) disable iff (rst) fitter_read_reg && read_single);

endmodule

bind msf_top msf_cover_top #(
    .NUM_PORTS(NUM_PORTS),
    .STRIP_W  (STRIP_W)
) u_cover_top (
    .clk(clk),
    .rst(rst),
    .phase(phase),
    .seq(seq),
    .xing_bank(xing_bank),
    .xing_epoch_first(xing_epoch_first),
    .clu_valid(clu_valid),
    .clu_seq(clu_seq),
    .clu_bank(clu_bank),
    .head_valid(head_valid),
    .fcmd_resync_load(fcmd_resync_load),
    .counter_inc(counter_inc),
    .apply_refuse(u_config.apply_refuse),
    .status(u_config.status_value),
    .mask_strip(mask_rd_strip),
    .mask_pair(mask_rd_pair)
);

bind msf_voter_lane msf_cover_voter_lane #(
    .BANK_W(BANK_W)
) u_cover_lane (
    .clk(clk),
    .rst(rst),
    .modify_live(modify_valid_reg && !modify_parity_fail),
    .modify_vote(modify_kind_reg == KIND_VOTE),
    .modify_sweep(modify_kind_reg == KIND_SWEEP),
    .modify_bank(modify_bank_reg),
    .forward_write(modify_forward_write_reg),
    .forward_hold(modify_forward_hold_reg),
    .write_enable(write_enable),
    .write_vote(write_kind_reg == KIND_VOTE),
    .write_sweep(write_kind_reg == KIND_SWEEP),
    .write_bank(write_bank_reg),
    .cell_live(vote_cell_live),
    .count_full(old_count == COUNT_MAX),
    .count_below_full(old_count == COUNT_MAX - 1),
    .layer_seen((old_mask & layer_bit) != 0),
    .offset_corrected(op_vote && offset_single)
);

bind msf_intake_port msf_cover_intake u_cover_intake (
    .clk(clk),
    .rst(rst),
    .xing_start(xing_start),
    .edge_accepted(capture_valid_reg && latest_match[MAX_LATENESS]),
    .late_valid(late_valid),
    .oow_valid(oow_valid)
);

bind msf_fcmd msf_cover_fcmd u_cover_fcmd (
    .clk(clk),
    .rst(rst),
    .take(take),
    .first(first),
    .accept(accept),
    .single_error(single_error),
    .double_error(double_error),
    .word(word),
    .code(code)
);

bind msf_watchdog msf_cover_watchdog u_cover_watchdog (
    .clk(clk),
    .rst(rst),
    .stall(stall),
    .close_late(lag_stall),
    .slot_missing(missing_reg)
);

bind msf_config_epoch msf_cover_config u_cover_config (
    .clk(clk),
    .rst(rst),
    .resync_load(resync_load),
    .drain(drain_reg)
);

bind msf_config msf_cover_status u_cover_status (
    .clk(clk),
    .rst(rst),
    .apply_refuse(apply_refuse),
    .status(status_value)
);

bind msf_timer msf_cover_timer u_cover_timer (
    .clk(clk),
    .rst(rst),
    .wrap(last_phase && !bcr_load && orbit_end),
    .orbit_length(orbit_length)
);

bind msf_config_tables msf_cover_tables u_cover_tables (
    .clk(clk),
    .rst(rst),
    .mask_scrub_fixed(mask_scrub_fixed),
    .mask_scrub_double(mask_scrub_double),
    .offset_scrub_fixed(offset_scrub_fixed),
    .offset_scrub_double(offset_scrub_double)
);

bind msf_config_coef msf_cover_coef u_cover_coef (
    .clk(clk),
    .rst(rst),
    .scrub_fixed(scrub_fixed),
    .scrub_double(scrub_double),
    .fitter_read(coef_rd_valid),
    .read_single(rd_single)
);
