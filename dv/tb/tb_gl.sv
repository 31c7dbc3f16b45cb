// Port-only top-level testbench

module tb_gl #(
    parameter integer NUM_LAYERS = 8,
    parameter integer NUM_STRIPS = 512,
    parameter integer NUM_PORTS = 4,
    parameter integer NUM_SLOPES = 64,
    parameter integer NUM_BINS = 128,
    parameter integer NUM_SEGMENTS = 4,
    parameter integer LINK_W = 32,
    parameter integer HB_SLOTS = 8
);

  import msf_tb_pkg::*;

  localparam integer STRIP_W = $clog2(NUM_STRIPS);

  // Register addresses
  localparam integer AddrMask = 'h0000;
  localparam integer AddrZ = 'h0600;
  localparam integer AddrThreshold = 'h0610;
  localparam integer AddrLive = 'h4000;
  localparam integer AddrStatus = 'h8010;
  localparam integer AddrCounters = 'h8100;
  localparam integer CntPairsAtLastStrip = 32;

  // I2C target address on the strap pins
  localparam bit [6:0] I2cAddress = 7'h2A;

  // Fast command codes
  localparam integer CodeOrbit = 2;
  localparam integer CodeApply = 3;
  localparam integer CodeCal = 4;
  localparam integer CommandDelay = 2;

  // Counters read at the end, and the range that must stay zero without upsets
  localparam integer ReadCounters = 20;
  localparam integer FirstUpsetCounter = 6;
  localparam integer LastUpsetCounter = 11;

  // Stimulus timing
  localparam integer FirstTrafficXing = InitXings + 1;
  localparam integer MaxJitter = 6;
  localparam integer WindowCycles = 63;
  localparam integer ReleaseMargin = 8;

  // Shadow contents written through I2C: one masked strip pair, z positions and cuts
  localparam integer MaskedLayer = 1;
  localparam integer MaskedStrip = 20;
  localparam integer ZPitch = 32;
  localparam integer ZShift = 8;
  localparam integer AddrCoef = 'h1000;
  localparam integer CoefScale = 28;
  localparam integer CoefBytes = 5;

  // Clock, design and models
  `include "msf_tb_bench.svh"

  typedef bit [7:0] byte_list_t[$];

  // Test settings
  string log_path;
  int seed;
  int crossings;

  // Live z positions as the stimulus sees them
  int z_pos[NUM_LAYERS];
  int apply_xing = -1;

  // Stimulus bookkeeping
  bit traffic_on = 0;
  int traffic_xings = 0;
  int last_tag_xing = 0;
  int clusters_sent = 0;
  int tracks_sent = 0;
  int pulses_seen = 0;

  // Log every calibration pulse at the pin
  always @(posedge clk) begin
    if (!rst && cal_pulse) begin
      $fdisplay(log_fd, "P %0d %0d", current_xing(), cycle_count % XingCycles);
      pulses_seen++;
    end
  end

  // Release cycle of a cluster, clamped into its window unless sent late on purpose
  function automatic int release_cycle(int xing, int lateness, int width);
    int cycle = XingCycles * (xing + lateness) + random_range(0, XingCycles - 1);
    int latest = XingCycles * xing + WindowCycles - width - ReleaseMargin;
    if (lateness <= MaxJitter && cycle > latest) cycle = latest;
    if (cycle < int'(cycle_count) + 1) cycle = int'(cycle_count) + 1;
    return cycle;
  endfunction

  // Queue one cluster of a crossing
  function automatic void send_cluster(int xing, int layer, int first_strip, int last_strip,
                                       int lateness);
    if (first_strip < 0) first_strip = 0;
    if (last_strip > NUM_STRIPS - 1) last_strip = NUM_STRIPS - 1;
    if (last_strip < first_strip) return;
    u_frontend.push_cluster(layer, first_strip, last_strip, u_receiver.expected_bcid(xing),
                            u_receiver.expected_bcr(xing), release_cycle(
                            xing, lateness, last_strip - first_strip + 1),
                            XingCycles * xing + WindowCycles - 1);
    clusters_sent++;
    if (xing > last_tag_xing) last_tag_xing = xing;
  endfunction

  // Lateness of a cluster, one in a hundred past the window
  function automatic int random_lateness();
    return chance(10) ? random_range(MaxJitter + 1, MaxJitter + 2) : random_range(0, MaxJitter);
  endfunction

  // Queue a straight track through most layers
  function automatic void send_track(int xing);
    int position = random_range(16, 8 * NUM_STRIPS - 16);
    int slope = random_range(-2, 2);
    int width;
    int first_strip;
    int dropped = random_range(0, NUM_LAYERS - 1);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (layer == dropped && chance(500)) continue;
      width = random_range(1, 2);
      first_strip = (position + slope * z_pos[layer]) / 8 - (width - 1) / 2;
      send_cluster(xing, layer, first_strip, first_strip + width - 1, random_lateness());
    end
    tracks_sent++;
  endfunction

  // Queue one crossing of tracks and noise
  function automatic void traffic_crossing(int xing);
    int roll = random_range(0, 9);
    int tracks = (roll < 6) ? 0 : (roll < 9) ? 1 : 2;
    int width;
    int first_strip;
    for (int i = 0; i < tracks; i++) send_track(xing);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (!chance(50)) continue;
      width = random_range(1, 2);
      first_strip = random_range(0, NUM_STRIPS - width);
      send_cluster(xing, layer, first_strip, first_strip + width - 1, random_lateness());
    end

    // Cover the masked pair once the new bank is live
    if (apply_xing >= 0 && xing >= apply_xing && xing % 16 == 0) begin
      send_cluster(xing, MaskedLayer, MaskedStrip - 1, MaskedStrip + 2, 0);
    end
    traffic_xings++;
  endfunction

  // Send traffic in every crossing while the flag is up
  task automatic run_traffic();
    int xing = FirstTrafficXing;
    while (traffic_on) begin
      wait_xing(xing);
      if (apply_xing >= 0 && xing == apply_xing + CommandDelay) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) z_pos[layer] = z_value(layer);
      end
      traffic_crossing(xing);
      if (xing % 1000 == 0) begin
        $display("tb: crossing %0d, %0d clusters sent, %0d frames", xing, clusters_sent,
                 u_receiver.data_frames);
      end
      xing++;
    end
  endtask

  // Shadow z position of a layer
  // The layers sit off centre so that no coefficient of the full mask is zero.
  function automatic int z_value(int layer);
    return ZPitch * layer - ZPitch * (NUM_LAYERS - 1) / 2 + ZShift;
  endfunction

  // Write bytes through the pins and fail on a missing acknowledge
  task automatic pin_write(int address, byte_list_t data);
    bit ok;
    $display("tb: crossing %0d writing %0d bytes at %04h", current_xing(), data.size(), address);
    u_i2c.write(address, data, ok);
    if (!ok)
      tb_error($sformatf("write of %0d bytes at %04h not acknowledged", data.size(), address));
  endtask

  // Read bytes through the pins, which the model compares from the log
  task automatic pin_read(int address, int count, output byte_list_t data);
    bit ok;
    $display("tb: crossing %0d reading %0d bytes at %04h", current_xing(), count, address);
    u_i2c.read(address, count, data, ok);
    if (!ok || data.size() != count) tb_error($sformatf("read at %04h not acknowledged", address));
  endtask

  // Write the shadow bank: a masked strip pair, z positions and cuts
  task automatic write_shadow();
    byte_list_t data;
    data.push_back(8'(3 << (MaskedStrip % 8)));
    pin_write(AddrMask + 64 * MaskedLayer + MaskedStrip / 8, data);
    data.delete();
    for (int layer = 0; layer < NUM_LAYERS; layer++) data.push_back(8'(z_value(layer)));
    pin_write(AddrZ, data);

    // THRESHOLD, CLUSTER_WIDTH, ROAD_WIDTH, MIN_LAYERS, QUAL_LAYERS and QUAL_CHI2
    data.delete();
    data.push_back(8'd2);
    data.push_back(8'd3);
    data.push_back(8'd64);
    data.push_back(8'd2);
    data.push_back(8'(NUM_LAYERS));
    data.push_back(8'd40);
    pin_write(AddrThreshold, data);
    write_full_mask_coefficients();
  endtask

  // Ratio rounded to the nearest integer, halves away from zero
  function automatic longint round_ratio(longint numerator, longint denominator);
    if (numerator >= 0) return (2 * numerator + denominator) / (2 * denominator);
    return -((-2 * numerator + denominator) / (2 * denominator));
  endfunction

  // Write the coefficients of the mask with every layer, from the shadow z positions
  task automatic write_full_mask_coefficients();
    byte_list_t data;
    longint count = NUM_LAYERS;
    longint sum_z = 0;
    longint sum_zz = 0;
    longint det;
    longint coef[3];
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      sum_z += z_value(layer);
      sum_zz += z_value(layer) * z_value(layer);
    end
    det = count * sum_zz - sum_z * sum_z;
    coef[0] = round_ratio(count <<< CoefScale, det);
    coef[1] = round_ratio(-sum_z <<< CoefScale, det);
    coef[2] = round_ratio(sum_zz <<< CoefScale, det);
    foreach (coef[index]) begin
      for (int position = 0; position < CoefBytes; position++) begin
        data.push_back(8'(coef[index] >>> (8 * position)));
      end
    end
    pin_write(AddrCoef + 16 * ((1 << NUM_LAYERS) - 1), data);
  endtask

  // Read a range of counters and log them for the model
  task automatic log_counter_range(int first, int count);
    byte_list_t data;
    int value;
    pin_read(AddrCounters + 2 * first, 2 * count, data);
    if (data.size() != 2 * count) return;
    for (int index = first; index < first + count; index++) begin
      value = int'({data[2*(index-first)+1], data[2*(index-first)]});
      $fdisplay(log_fd, "N %0h %0h", index, value);
      if (index >= FirstUpsetCounter && index <= LastUpsetCounter && value != 0) begin
        tb_error($sformatf("counter %0d is %0d without upsets", index, value));
      end
    end
  endtask

  // Read the counters and PAIRS_AT_LAST_STRIP
  task automatic log_counters();
    log_counter_range(0, ReadCounters);
    log_counter_range(CntPairsAtLastStrip, 1);
    $display("tb: %0d counters read through the pins", ReadCounters + 1);
  endtask

  // Wait for the front end to drain and the last frames to leave
  task automatic finish_traffic();
    int deadline = int'(cycle_count) + XingCycles * 400;
    while (u_frontend.pending() > 0) begin
      @(negedge clk);
      if (int'(cycle_count) > deadline) begin
        tb_error($sformatf("front end still holds %0d clusters", u_frontend.pending()));
        break;
      end
    end
    wait_xing(last_tag_xing + MaxJitter + FrameDelay + 3);
  endtask

  initial begin
    byte_list_t data;
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log=FILE missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 1000;
    void'($urandom(seed));
    $display("tb: port-only test, seed %0d, %0d crossings after the apply, %0d layers", seed,
             crossings, NUM_LAYERS);
    crc16_self_test();
    for (int layer = 0; layer < NUM_LAYERS; layer++) z_pos[layer] = 0;
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open log %s", log_path);
    $fdisplay(log_fd, "C fit");

    // Hold reset from the random start
    repeat (8) @(negedge clk);
    rst = 1'b0;
    $fdisplay(log_fd, "R");
    $display("tb: reset released");

    // Start traffic with the first live crossing
    wait_xing(InitXings);
    traffic_on = 1;
    fork
      run_traffic();
    join_none

    // Send a calibration pulse and an orbit mark with one flipped bit
    u_fcmd.send(InitXings + 4, 3, CodeCal);
    u_fcmd.send(InitXings + 6, 5, CodeOrbit, 8'h10);

    // Write the shadow under traffic and make it live
    write_shadow();
    apply_xing = current_xing() + 2;
    u_fcmd.send(apply_xing, 4, CodeApply);
    $display("tb: apply sent in crossing %0d", apply_xing);
    wait_xing(apply_xing + CommandDelay + crossings);
    traffic_on = 0;
    finish_traffic();

    // Read the live cuts, STATUS, EPOCH and the counters
    pin_read(AddrLive + AddrThreshold, 6, data);
    pin_read(AddrStatus, 2, data);
    log_counters();

    $fclose(log_fd);
    log_fd = 0;
    $display("tb: %0d crossings with traffic, %0d tracks, %0d clusters", traffic_xings,
             tracks_sent, clusters_sent);
    $display("tb: %0d data frames, %0d idle, %0d segments, %0d alignment frames",
             u_receiver.data_frames, u_receiver.idle_frames, u_receiver.segments_seen,
             u_receiver.align_frames);
    $display("tb: %0d calibration pulses, %0d I2C bytes written, %0d read", pulses_seen,
             u_i2c.bytes_written, u_i2c.bytes_read);
    if (u_receiver.data_frames == 0) tb_error("no data frame received");
    // End in one branch only, because Verilator runs on past $finish to the end of the block
    if (error_count == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", error_count);
      $fflush();
      $fatal(1, "test failed");
    end
  end

endmodule
