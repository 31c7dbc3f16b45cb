// Medway-SF segment finder top level

`include "msf_defs.vh"

module msf_top #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS = 4,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter NUM_SEGMENTS = 4,
    parameter LINK_W = 32,
    parameter HB_SLOTS = 8,
    parameter STRIP_W = $clog2(NUM_STRIPS)
) (
    input                              clk,
    input                              rst,
    input  [            NUM_PORTS-1:0] s_hit_valid,
    output [            NUM_PORTS-1:0] s_hit_ready,
    input  [            NUM_PORTS-1:0] s_hit_layer,
    input  [    NUM_PORTS*STRIP_W-1:0] s_hit_strip,
    input  [            NUM_PORTS-1:0] s_hit_pair,
    input  [NUM_PORTS*`MSF_BCID_W-1:0] s_hit_bcid,
    input  [ NUM_PORTS*`MSF_BCR_W-1:0] s_hit_bcr,
    output [               LINK_W-1:0] m_link_data,
    input                              s_fcmd_valid,
    input  [                      7:0] s_fcmd_data,
    input                              i2c_scl,
    input                              i2c_sda,
    output                             i2c_sda_oe,
    input  [                      6:0] i2c_addr,
    output                             cal_pulse
);

  localparam LAYER_W = $clog2(NUM_LAYERS);
  localparam CENT_W = STRIP_W + 3;
  localparam SLOPE_W = $clog2(NUM_SLOPES);
  localparam BIN_W = $clog2(NUM_BINS);
  localparam OFFSET_W = CENT_W + 1;
  localparam FIT_INT_W = CENT_W + 2;
  localparam CHI2_W = (LINK_W == 32) ? 8 : 7;
  localparam SEG_W = SLOPE_W + BIN_W + NUM_LAYERS + `MSF_QUAL_W + CHI2_W + `MSF_FIT_SLOPE_W + FIT_INT_W;
  localparam ENTRY_W = `MSF_ENTRY_W(CENT_W);
  localparam SEQ_W = `MSF_SEQ_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam OFFSETS_W = 2 * NUM_LAYERS * NUM_SLOPES * (OFFSET_W + `MSF_ECC_OFFSET_W);
  localparam INC_W = `MSF_CNT_INC_W;
  localparam STEP_W = `MSF_CNT_STEP_W;

  // Crossing timer
  wire [`MSF_PHASE_W-1:0] phase;
  wire xing_start;
  wire [SEQ_W-1:0] seq;
  wire [`MSF_BCID_W-1:0] bcid;
  wire [`MSF_BCR_W-1:0] bcr_count;
  wire init_busy;
  wire init_busy_early;
  wire [SEQ_W-1:0] first_live;
  wire [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history;

  // Configuration
  wire [`MSF_BCID_W-1:0] orbit_length;
  wire [`MSF_BCID_W-1:0] bcr_value;
  wire [7:0] cal_delay;
  wire [7:0] watchdog_margin;
  wire scrub_enable;
  wire [`MSF_HB_BANKS-1:0] xing_bank;
  wire [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch;
  wire [`MSF_HB_BANKS-1:0] xing_epoch_first;
  wire [NUM_PORTS-1:0] mask_rd_bank;
  wire [NUM_PORTS*LAYER_W-1:0] mask_rd_layer;
  wire [NUM_PORTS*STRIP_W-1:0] mask_rd_strip;
  wire [NUM_PORTS-1:0] mask_rd_pair;
  wire [2*NUM_PORTS-1:0] mask_rd_bit;
  wire [OFFSETS_W-1:0] offsets;
  wire [2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos;
  wire [2*CFG4_W-1:0] threshold;
  wire [2*CFG4_W-1:0] cluster_width;
  wire [2*`MSF_ROAD_W-1:0] road_width;
  wire [2*CFG4_W-1:0] min_layers;
  wire [2*CFG4_W-1:0] qual_layers;
  wire [2*`MSF_CHI2_CUT_W-1:0] qual_chi2;
  wire coef_rd_valid;
  wire coef_rd_bank;
  wire [NUM_LAYERS-1:0] coef_rd_mask;
  wire [`MSF_COEF_SET_W-1:0] coef_rd_data;
  wire coef_rd_err;
  wire [INC_W-1:0] ecc_corrected;
  wire [INC_W-1:0] ecc_uncorrectable;
  wire [`MSF_VOTES_CONFIG_W-1:0] config_mismatch;
  wire [STEP_W-1:0] counters_mismatch;
  wire reg_wr_valid;
  wire reg_rd_valid;
  wire [`MSF_REG_ADDR_W-1:0] reg_addr;
  wire [7:0] reg_wr_data;
  wire [7:0] reg_rd_data;
  wire reg_rd_done;
  wire i2c_timeout_valid;
  wire [`MSF_VOTES_I2C_W-1:0] i2c_mismatch;
  wire apply_accepted_valid;
  wire apply_refused_valid;

  // Intake ports
  wire [NUM_PORTS-1:0] head_valid;
  wire [NUM_PORTS*ENTRY_W-1:0] follow_entry;
  wire [NUM_PORTS-1:0] head_pop;
  wire [NUM_PORTS*`MSF_TRACK_SLOTS-1:0] marker_drained;
  wire [NUM_PORTS-1:0] late_valid;
  wire [NUM_PORTS-1:0] late_pair;
  wire [NUM_PORTS*SEQ_W-1:0] late_seq;
  wire [NUM_PORTS-1:0] oow_valid;
  wire [NUM_PORTS-1:0] oow_pair;
  wire [NUM_PORTS-1:0] pair_last_valid;
  wire [NUM_PORTS*`MSF_VOTES_INTAKE_W-1:0] intake_mismatch;
  wire [`MSF_VOTES_MERGE_W-1:0] merge_mismatch;
  wire [STEP_W-1:0] voter_mismatch;
  wire [`MSF_VOTES_HITBUF_W-1:0] hitbuf_mismatch;
  wire [`MSF_VOTES_COLLECTOR_W-1:0] collector_mismatch;
  wire [`MSF_VOTES_FITTER_W-1:0] fitter_mismatch;
  wire [`MSF_VOTES_FRAMER_W-1:0] framer_mismatch;

  // Merged stream
  wire vote_stall;
  wire clu_valid;
  wire [SEQ_W-1:0] clu_seq;
  wire clu_bank;
  wire [LAYER_W-1:0] clu_layer;
  wire [CENT_W-1:0] clu_centroid;
  wire merge_close_valid;
  wire [SEQ_W-1:0] merge_close_seq;
  wire [SEQ_W-1:0] closed_through;
  wire queue_drop_valid;
  wire [SEQ_W-1:0] queue_drop_seq;
  wire forced_close_valid;
  wire [INC_W-1:0] queue_parity_count;

  // Voter offers
  wire [NUM_SLOPES-1:0] offer_valid;
  wire [SEQ_W-1:0] offer_seq;
  wire [NUM_SLOPES*BIN_W-1:0] offer_bin;
  wire [NUM_SLOPES*NUM_LAYERS-1:0] offer_mask;
  wire [NUM_SLOPES*`MSF_VOTE_COUNT_W-1:0] offer_count;
  wire voter_close_valid;
  wire [SEQ_W-1:0] voter_close_seq;
  wire [STEP_W-1:0] pipe_parity_count;
  wire [STEP_W-1:0] cell_parity_count;
  wire [STEP_W-1:0] voter_table_err_count;

  // Hit buffer
  wire [SEQ_W-1:0] hb_rd_seq;
  wire [NUM_LAYERS*HB_SLOTS-1:0] hb_rd_valid;
  wire [NUM_LAYERS*HB_SLOTS*CENT_W-1:0] hb_rd_centroid;
  wire hb_ovf_valid;
  wire [SEQ_W-1:0] hb_ovf_seq;

  // Collector results
  wire [SEQ_W-1:0] cand_rd_seq;
  wire [NUM_SEGMENTS-1:0] cand_valid;
  wire [NUM_SEGMENTS*SLOPE_W-1:0] cand_slope;
  wire [NUM_SEGMENTS*BIN_W-1:0] cand_bin;
  wire cand_ovf_valid;
  wire [SEQ_W-1:0] cand_ovf_seq;

  // Fit results
  wire fit_valid;
  wire [SEQ_W-1:0] fit_seq;
  wire [`MSF_SEG_COUNT_W-1:0] fit_count;
  wire [NUM_SEGMENTS*SEG_W-1:0] fit_segments;

  // Commands, watchdog and table errors
  wire resync_load;
  wire resync_load_early;
  wire bcr_load;
  wire apply_receive;
  wire apply_load;
  wire fcmd_resync_load;
  wire fcmd_resync_early;
  wire watchdog_resync_load;
  wire watchdog_resync_early;
  wire fcmd_corrected_valid;
  wire [1:0] fcmd_dropped_count;
  wire orbit_valid;
  wire orbit_error_valid;
  wire [`MSF_VOTES_TIMER_W-1:0] timer_vote_mismatch;
  wire [`MSF_VOTES_FCMD_W-1:0] fcmd_vote_mismatch;
  wire [`MSF_VOTES_WATCHDOG_W-1:0] watchdog_vote_mismatch;
  wire cal_valid;
  wire [SEQ_W-1:0] cal_seq;
  wire slot_missing_valid;
  wire [NUM_PORTS-1:0] mask_rd_err;
  wire [NUM_PORTS+1:0] table_err_valid;
  wire [(NUM_PORTS+2)*SEQ_W-1:0] table_err_seq;

  // Counters
  wire [`MSF_NUM_COUNTERS*STEP_W-1:0] counter_inc;
  wire [`MSF_NUM_COUNTERS*`MSF_CNT_W-1:0] counters;

  msf_timer u_timer (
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
      .history(history),
      .vote_mismatch_count(timer_vote_mismatch)
  );

  msf_fcmd u_fcmd (
      .clk(clk),
      .rst(rst),
      .s_fcmd_valid(s_fcmd_valid),
      .s_fcmd_data(s_fcmd_data),
      .phase(phase),
      .xing_start(xing_start),
      .seq(seq),
      .bcid(bcid),
      .init_busy_early(init_busy_early),
      .cal_delay(cal_delay),
      .bcr_load(bcr_load),
      .apply_receive(apply_receive),
      .apply_load(apply_load),
      .fcmd_resync_load(fcmd_resync_load),
      .fcmd_resync_early(fcmd_resync_early),
      .cal_pulse(cal_pulse),
      .cal_valid(cal_valid),
      .cal_seq(cal_seq),
      .corrected_valid(fcmd_corrected_valid),
      .dropped_count(fcmd_dropped_count),
      .orbit_valid(orbit_valid),
      .orbit_error_valid(orbit_error_valid),
      .vote_mismatch_count(fcmd_vote_mismatch)
  );

  msf_watchdog u_watchdog (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .xing_start(xing_start),
      .seq(seq),
      .init_busy_early(init_busy_early),
      .closed_through(closed_through),
      .slot_missing_valid(slot_missing_valid),
      .resync_load_early(resync_load_early),
      .watchdog_margin(watchdog_margin),
      .watchdog_resync_load(watchdog_resync_load),
      .watchdog_resync_early(watchdog_resync_early),
      .vote_mismatch_count(watchdog_vote_mismatch)
  );

  // Resync by command or by the watchdog. Units downstream of the intake
  // keep their own copies, loaded a cycle early, to keep this net short.
  assign resync_load = fcmd_resync_load || watchdog_resync_load;
  assign resync_load_early = fcmd_resync_early || watchdog_resync_early;

  msf_i2c_target u_i2c_target (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .i2c_scl(i2c_scl),
      .i2c_sda(i2c_sda),
      .i2c_sda_oe(i2c_sda_oe),
      .i2c_addr(i2c_addr),
      .reg_wr_valid(reg_wr_valid),
      .reg_rd_valid(reg_rd_valid),
      .reg_addr(reg_addr),
      .reg_wr_data(reg_wr_data),
      .reg_rd_data(reg_rd_data),
      .reg_rd_done(reg_rd_done),
      .timeout_valid(i2c_timeout_valid),
      .vote_mismatch_count(i2c_mismatch)
  );

  msf_config #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES)
  ) u_config (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .xing_start(xing_start),
      .seq(seq),
      .reg_wr_valid(reg_wr_valid),
      .reg_rd_valid(reg_rd_valid),
      .reg_addr(reg_addr),
      .reg_wr_data(reg_wr_data),
      .reg_rd_data(reg_rd_data),
      .reg_rd_done(reg_rd_done),
      .apply_receive(apply_receive),
      .apply_load(apply_load),
      .resync_load(resync_load),
      .apply_accepted_valid(apply_accepted_valid),
      .apply_refused_valid(apply_refused_valid),
      .counters(counters),
      .xing_bank(xing_bank),
      .xing_epoch(xing_epoch),
      .xing_epoch_first(xing_epoch_first),
      .mask_rd_bank(mask_rd_bank),
      .mask_rd_layer(mask_rd_layer),
      .mask_rd_strip(mask_rd_strip),
      .mask_rd_pair(mask_rd_pair),
      .mask_rd_bit(mask_rd_bit),
      .mask_rd_err(mask_rd_err),
      .offsets(offsets),
      .z_pos(z_pos),
      .threshold(threshold),
      .cluster_width(cluster_width),
      .road_width(road_width),
      .min_layers(min_layers),
      .qual_layers(qual_layers),
      .qual_chi2(qual_chi2),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_mask(coef_rd_mask),
      .coef_rd_data(coef_rd_data),
      .coef_rd_err(coef_rd_err),
      .orbit_length(orbit_length),
      .bcr_value(bcr_value),
      .cal_delay(cal_delay),
      .watchdog_margin(watchdog_margin),
      .scrub_enable(scrub_enable),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .vote_mismatch_count(config_mismatch)
  );

  // Hit intake, one unit per port
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      msf_intake_port #(
          .NUM_LAYERS(NUM_LAYERS),
          .NUM_STRIPS(NUM_STRIPS),
          .PORT_INDEX(port)
      ) u_intake_port (
          .clk(clk),
          .rst(rst),
          .resync_load(resync_load),
          .s_hit_valid(s_hit_valid[port]),
          .s_hit_ready(s_hit_ready[port]),
          .s_hit_layer(s_hit_layer[port]),
          .s_hit_strip(s_hit_strip[port*STRIP_W+:STRIP_W]),
          .s_hit_pair(s_hit_pair[port]),
          .s_hit_bcid(s_hit_bcid[port*`MSF_BCID_W+:`MSF_BCID_W]),
          .s_hit_bcr(s_hit_bcr[port*`MSF_BCR_W+:`MSF_BCR_W]),
          .phase(phase),
          .xing_start(xing_start),
          .seq(seq),
          .init_busy(init_busy),
          .first_live(first_live),
          .history(history),
          .xing_bank(xing_bank),
          .cluster_width(cluster_width),
          .mask_rd_bank(mask_rd_bank[port]),
          .mask_rd_layer(mask_rd_layer[port*LAYER_W+:LAYER_W]),
          .mask_rd_strip(mask_rd_strip[port*STRIP_W+:STRIP_W]),
          .mask_rd_pair(mask_rd_pair[port]),
          .mask_rd_bit(mask_rd_bit[2*port+:2]),
          .mask_rd_err(mask_rd_err[port]),
          .head_valid(head_valid[port]),
          .follow_entry(follow_entry[port*ENTRY_W+:ENTRY_W]),
          .head_pop(head_pop[port]),
          .marker_drained(marker_drained[port*`MSF_TRACK_SLOTS+:`MSF_TRACK_SLOTS]),
          .late_valid(late_valid[port]),
          .late_pair(late_pair[port]),
          .late_seq(late_seq[port*SEQ_W+:SEQ_W]),
          .oow_valid(oow_valid[port]),
          .oow_pair(oow_pair[port]),
          .pair_last_valid(pair_last_valid[port]),
          .table_err_valid(table_err_valid[port]),
          .table_err_seq(table_err_seq[port*SEQ_W+:SEQ_W]),
          .vote_mismatch_count(intake_mismatch[port*`MSF_VOTES_INTAKE_W+:`MSF_VOTES_INTAKE_W])
      );
    end
  endgenerate

  msf_merge #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS (NUM_PORTS)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .resync_load_early(resync_load_early),
      .head_valid(head_valid),
      .follow_entry(follow_entry),
      .head_pop(head_pop),
      .marker_drained(marker_drained),
      .phase(phase),
      .seq(seq),
      .first_live(first_live),
      .init_busy_early(init_busy_early),
      .vote_stall(vote_stall),
      .m_clu_valid(clu_valid),
      .m_clu_seq(clu_seq),
      .m_clu_bank(clu_bank),
      .m_clu_layer(clu_layer),
      .m_clu_centroid(clu_centroid),
      .m_close_valid(merge_close_valid),
      .m_close_seq(merge_close_seq),
      .closed_through(closed_through),
      .queue_drop_valid(queue_drop_valid),
      .queue_drop_seq(queue_drop_seq),
      .forced_close_valid(forced_close_valid),
      .parity_drop_count(queue_parity_count),
      .vote_mismatch_count(merge_mismatch)
  );

  msf_voter #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS  (NUM_BINS)
  ) u_voter (
      .clk(clk),
      .rst(rst),
      .init_busy_early(init_busy_early),
      .resync_load_early(resync_load_early),
      .seq(seq),
      .first_live(first_live),
      .s_clu_valid(clu_valid),
      .s_clu_seq(clu_seq),
      .s_clu_bank(clu_bank),
      .s_clu_layer(clu_layer),
      .s_clu_centroid(clu_centroid),
      .s_close_valid(merge_close_valid),
      .s_close_seq(merge_close_seq),
      .vote_stall(vote_stall),
      .offsets(offsets),
      .threshold(threshold),
      .m_offer_valid(offer_valid),
      .m_offer_seq(offer_seq),
      .m_offer_bin(offer_bin),
      .m_offer_mask(offer_mask),
      .m_offer_count(offer_count),
      .m_close_valid(voter_close_valid),
      .m_close_seq(voter_close_seq),
      .pipe_parity_count(pipe_parity_count),
      .cell_parity_count(cell_parity_count),
      .table_err_valid(table_err_valid[NUM_PORTS]),
      .table_err_seq(table_err_seq[NUM_PORTS*SEQ_W+:SEQ_W]),
      .table_err_count(voter_table_err_count),
      .vote_mismatch_count(voter_mismatch)
  );

  msf_hitbuf #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .HB_SLOTS  (HB_SLOTS)
  ) u_hitbuf (
      .clk(clk),
      .rst(rst),
      .resync_load_early(resync_load_early),
      .xing_start(xing_start),
      .seq(seq),
      .s_clu_valid(clu_valid),
      .s_clu_seq(clu_seq),
      .s_clu_layer(clu_layer),
      .s_clu_centroid(clu_centroid),
      .rd_seq(hb_rd_seq),
      .rd_valid(hb_rd_valid),
      .rd_centroid(hb_rd_centroid),
      .ovf_valid(hb_ovf_valid),
      .ovf_seq(hb_ovf_seq),
      .vote_mismatch_count(hitbuf_mismatch)
  );

  msf_collector #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_SLOPES  (NUM_SLOPES),
      .NUM_BINS    (NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS)
  ) u_collector (
      .clk(clk),
      .rst(rst),
      .resync_load_early(resync_load_early),
      .s_offer_valid(offer_valid),
      .s_offer_seq(offer_seq),
      .s_offer_bin(offer_bin),
      .s_offer_mask(offer_mask),
      .s_offer_count(offer_count),
      .s_close_valid(voter_close_valid),
      .s_close_seq(voter_close_seq),
      .cand_rd_seq(cand_rd_seq),
      .cand_valid(cand_valid),
      .cand_slope(cand_slope),
      .cand_bin(cand_bin),
      .cand_ovf_valid(cand_ovf_valid),
      .cand_ovf_seq(cand_ovf_seq),
      .vote_mismatch_count(collector_mismatch)
  );

  msf_fitter #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS(NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W(LINK_W),
      .HB_SLOTS(HB_SLOTS)
  ) u_fitter (
      .clk(clk),
      .rst(rst),
      .resync_load_early(resync_load_early),
      .phase(phase),
      .seq(seq),
      .xing_bank(xing_bank),
      .closed_through(closed_through),
      .cand_rd_seq(cand_rd_seq),
      .cand_valid(cand_valid),
      .cand_slope(cand_slope),
      .cand_bin(cand_bin),
      .hb_rd_seq(hb_rd_seq),
      .hb_rd_valid(hb_rd_valid),
      .hb_rd_centroid(hb_rd_centroid),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_mask(coef_rd_mask),
      .coef_rd_data(coef_rd_data),
      .coef_rd_err(coef_rd_err),
      .offsets(offsets),
      .z_pos(z_pos),
      .road_width(road_width),
      .min_layers(min_layers),
      .qual_layers(qual_layers),
      .qual_chi2(qual_chi2),
      .m_fit_valid(fit_valid),
      .m_fit_seq(fit_seq),
      .m_fit_count(fit_count),
      .m_fit_segments(fit_segments),
      .vote_mismatch_count(fitter_mismatch),
      .table_err_valid(table_err_valid[NUM_PORTS+1]),
      .table_err_seq(table_err_seq[(NUM_PORTS+1)*SEQ_W+:SEQ_W])
  );

  msf_framer #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS(NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W(LINK_W)
  ) u_framer (
      .clk(clk),
      .rst(rst),
      .resync_load_early(resync_load_early),
      .phase(phase),
      .xing_start(xing_start),
      .seq(seq),
      .bcid(bcid),
      .init_busy_early(init_busy_early),
      .xing_epoch(xing_epoch),
      .xing_epoch_first(xing_epoch_first),
      .s_fit_valid(fit_valid),
      .s_fit_seq(fit_seq),
      .s_fit_count(fit_count),
      .s_fit_segments(fit_segments),
      .late_valid(late_valid),
      .late_seq(late_seq),
      .queue_drop_valid(queue_drop_valid),
      .queue_drop_seq(queue_drop_seq),
      .hb_ovf_valid(hb_ovf_valid),
      .hb_ovf_seq(hb_ovf_seq),
      .cand_ovf_valid(cand_ovf_valid),
      .cand_ovf_seq(cand_ovf_seq),
      .clu_valid(clu_valid),
      .clu_seq(clu_seq),
      .table_err_valid(table_err_valid),
      .table_err_seq(table_err_seq),
      .cal_valid(cal_valid),
      .cal_seq(cal_seq),
      .slot_missing_valid(slot_missing_valid),
      .vote_mismatch_count(framer_mismatch),
      .m_link_data(m_link_data)
  );

  msf_counter_events #(
      .NUM_PORTS(NUM_PORTS)
  ) u_counter_events (
      .clk(clk),
      .rst(rst),
      .late_valid(late_valid),
      .late_pair(late_pair),
      .oow_valid(oow_valid),
      .oow_pair(oow_pair),
      .pair_last_valid(pair_last_valid),
      .mask_err_valid(table_err_valid[NUM_PORTS-1:0]),
      .queue_drop_valid(queue_drop_valid),
      .hb_ovf_valid(hb_ovf_valid),
      .forced_close_valid(forced_close_valid),
      .cand_ovf_valid(cand_ovf_valid),
      .queue_parity_count(queue_parity_count),
      .pipe_parity_count(pipe_parity_count),
      .cell_parity_count(cell_parity_count),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .voter_table_err_count(voter_table_err_count),
      .fit_table_err_valid(table_err_valid[NUM_PORTS+1]),
      .apply_accepted_valid(apply_accepted_valid),
      .apply_refused_valid(apply_refused_valid),
      .fcmd_resync_load(fcmd_resync_load),
      .watchdog_resync_load(watchdog_resync_load),
      .fcmd_corrected_valid(fcmd_corrected_valid),
      .fcmd_dropped_count(fcmd_dropped_count),
      .orbit_valid(orbit_valid),
      .orbit_error_valid(orbit_error_valid),
      .i2c_timeout_valid(i2c_timeout_valid),
      .timer_vote_mismatch(timer_vote_mismatch),
      .intake_mismatch(intake_mismatch),
      .merge_mismatch(merge_mismatch),
      .voter_mismatch(voter_mismatch),
      .hitbuf_mismatch(hitbuf_mismatch),
      .collector_mismatch(collector_mismatch),
      .fitter_mismatch(fitter_mismatch),
      .framer_mismatch(framer_mismatch),
      .config_mismatch(config_mismatch),
      .fcmd_vote_mismatch(fcmd_vote_mismatch),
      .watchdog_vote_mismatch(watchdog_vote_mismatch),
      .i2c_mismatch(i2c_mismatch),
      .counters_mismatch(counters_mismatch),
      .counter_inc(counter_inc)
  );

  msf_counters u_counters (
      .clk(clk),
      .rst(rst),
      .inc(counter_inc),
      .counters(counters),
      .vote_mismatch_count(counters_mismatch)
  );

  // Pins and results whose units are not connected yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, bcr_count, scrub_enable};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
