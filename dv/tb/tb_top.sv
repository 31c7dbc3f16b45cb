// Medway-SF top-level testbench

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

module tb_top #(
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
  import msf_ecc_pkg::*;

  localparam integer STRIP_W = $clog2(NUM_STRIPS);
  localparam integer OFFSET_W = STRIP_W + 4;
  localparam integer NUM_MASKS = 1 << NUM_LAYERS;
  localparam integer MASK_WORDS = NUM_STRIPS / 64;
  localparam integer MaskCodeW = MaskDataW + MaskCheckW;
  localparam integer OffsetCodeW = OFFSET_W + OffsetCheckW;
  localparam integer CoefCodeW = CoefDataW + CoefCheckW;
  localparam integer BANK_BYTES = 16384;
  localparam integer NUM_COUNTERS = 20;
  localparam integer MAX_DUPLICATES = (HB_SLOTS < 10) ? HB_SLOTS : 10;

  // Configuration addresses
  localparam integer AddrMask = 'h0000;
  localparam integer AddrOffset = 'h0200;
  localparam integer AddrZ = 'h0600;
  localparam integer AddrThreshold = 'h0610;
  localparam integer AddrClusterWidth = 'h0611;
  localparam integer AddrRoadWidth = 'h0612;
  localparam integer AddrMinLayers = 'h0613;
  localparam integer AddrQualLayers = 'h0614;
  localparam integer AddrQualChi2 = 'h0615;
  localparam integer AddrCoef = 'h1000;
  localparam integer AddrOrbitLength = 'h04;
  localparam integer AddrBcrValue = 'h06;
  localparam integer AddrCalDelay = 'h08;
  localparam integer AddrWatchdog = 'h09;

  // I2C target address on the strap pins
  localparam bit [6:0] I2cAddress = 7'h2A;

  // Fast command codes
  localparam integer CodeBcr = 1;
  localparam integer CodeOrbit = 2;
  localparam integer CodeApply = 3;
  localparam integer CodeCal = 4;
  localparam integer CodeResync = 5;
  localparam integer CommandDelay = 2;

  // Counter indices
  localparam integer CntLate = 0;
  localparam integer CntOutOfWindow = 1;
  localparam integer CntQueueDrops = 2;
  localparam integer CntHitbufOverflows = 3;
  localparam integer CntForcedCloses = 4;
  localparam integer CntQueueParity = 6;
  localparam integer CntPipeParity = 7;
  localparam integer CntCellParity = 8;
  localparam integer CntEccCorrected = 10;
  localparam integer CntEccUncorrectable = 11;
  localparam integer CntApplies = 12;
  localparam integer CntAppliesRefused = 13;
  localparam integer CntResyncs = 14;
  localparam integer CntWatchdogResyncs = 15;
  localparam integer CntFcmdCorrected = 16;
  localparam integer CntFcmdDropped = 17;
  localparam integer CntOrbits = 18;
  localparam integer CntOrbitErrors = 19;
  localparam integer CntPairsAtLastStrip = 32;

  // Stimulus timing
  localparam integer FirstLiveXing = InitXings;
  localparam integer FirstTrafficXing = InitXings + 1;
  localparam integer MaxJitter = 6;
  localparam integer WindowCycles = 63;

  // Clock, design and models
  `include "msf_tb_bench.svh"

  // Upset injector
  msf_upset #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS(NUM_BINS)
  ) u_upset (
      .clk(clk),
      .rst(rst),
      .cycle_count(cycle_count)
  );

  // Report the first changes of the loss counters
  int counter_seen[NUM_COUNTERS];
  int counter_reports[NUM_COUNTERS];

  always @(negedge clk) begin
    int value;
    if (!rst && cycle_count % XingCycles == 0) begin
      for (int index = 0; index <= CntForcedCloses; index++) begin
        value = counter(index);
        if (value != counter_seen[index] && counter_reports[index] < 5) begin
          $display("tb: crossing %0d counter %0d now %0d", current_xing(), index, value);
          counter_reports[index]++;
        end
        counter_seen[index] = value;
      end
    end
  end

  // Count vote cycles taken by the sweep
  int vote_stall_cycles = 0;

  always @(posedge clk) begin
    if (!rst && cycle_count >= XingCycles * FirstLiveXing && dut.u_voter.vote_stall)
      vote_stall_cycles++;
  end

  // Test settings
  string test_name;
  string config_path;
  string log_path;
  int seed;
  int crossings;

  // Configuration image
  bit [7:0] bank_byte[2][BANK_BYTES];
  bit [7:0] global_byte[256];
  bit global_listed[256];
  int orbit_length;
  int bcr_value;
  int cal_delay;
  int watchdog_margin;

  // Geometry read back from the image
  int z_pos[NUM_LAYERS];
  int offset_table[NUM_LAYERS][NUM_SLOPES];
  int max_abs_z;

  // Stimulus bookkeeping
  int last_tag_xing;
  int tracks_sent;
  int clusters_sent;
  bit first_cycle_hit;

  // Read the configuration file
  task automatic read_config();
    int fd;
    int fields;
    int line_number = 0;
    string line;
    string kind;
    int first;
    int second;
    int third;

    fd = $fopen(config_path, "r");
    if (fd == 0) $fatal(1, "cannot open configuration %s", config_path);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() <= 1) continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "B") fields = $sscanf(line, "%s %h %h %h", kind, first, second, third);
      else fields = $sscanf(line, "%s %h %h", kind, first, second);
      if (kind == "B" && fields == 4 && first < 2 && second < BANK_BYTES && third < 256) begin
        bank_byte[first][second] = 8'(third);
      end else if (kind == "G" && fields == 3 && first >= 'h8000 && first < 'h8100 && second < 256) begin
        global_byte[first-'h8000]   = 8'(second);
        global_listed[first-'h8000] = 1;
      end else begin
        $fatal(1, "configuration line %0d not understood: %s", line_number, line);
      end
    end
    $fclose(fd);

    // Derive the geometry of physical bank 0
    max_abs_z = 0;
    /*verilator unroll_disable*/
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      z_pos[layer] = int'($signed(bank_byte[0][AddrZ+layer]));
      if (z_pos[layer] > max_abs_z) max_abs_z = z_pos[layer];
      if (-z_pos[layer] > max_abs_z) max_abs_z = -z_pos[layer];
      for (int slope = 0; slope < NUM_SLOPES; slope++) begin
        offset_table[layer][slope] = offset_value(0, layer, slope);
      end
    end
    orbit_length = DefaultOrbit;
    if (global_listed[AddrOrbitLength] || global_listed[AddrOrbitLength+1]) begin
      orbit_length = int'({global_byte[AddrOrbitLength+1][3:0], global_byte[AddrOrbitLength]});
    end
    bcr_value = int'({global_byte[AddrBcrValue+1][3:0], global_byte[AddrBcrValue]});
    cal_delay = int'(global_byte[AddrCalDelay]);
    watchdog_margin = int'(global_byte[AddrWatchdog]);
    $display("tb: configuration %s read, orbit length %0d", config_path, orbit_length);
  endtask

  function automatic int offset_value(int bank, int layer, int slope);
    bit [15:0] raw;
    raw = {
      bank_byte[bank][AddrOffset+2*(64*layer+slope)+1],
      bank_byte[bank][AddrOffset+2*(64*layer+slope)]
    };
    return int'($signed(raw[OFFSET_W-1:0]));
  endfunction

  // Deposit all three copies of a voted register, because the vote would
  // otherwise write back the old value
`define MSF_DEPOSIT_VOTED(REG, SEL, VALUE) \
  begin \
    REG.u_copy_a.value_reg SEL = VALUE; \
    REG.u_copy_b.value_reg SEL = VALUE; \
    REG.u_copy_c.value_reg SEL = VALUE; \
  end

  // Deposit the global registers that the test sets
  task automatic load_globals();
    if (orbit_length != DefaultOrbit) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_orbit_length, , 12'(orbit_length))
      $display("tb: orbit length %0d deposited in crossing %0d phase %0d", orbit_length,
               cycle_count / XingCycles, cycle_count % XingCycles);
    end
    if (bcr_value != 0) `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_bcr_value, , 12'(bcr_value))
    if (cal_delay != 0) `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_cal_delay, , 8'(cal_delay))
    if (watchdog_margin != 0) `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_watchdog, , 8'(watchdog_margin))
    if (bcr_value != 0 || cal_delay != 0 || watchdog_margin != 0) begin
      $display("tb: BCR_VALUE %0d, CAL_DELAY %0d, WATCHDOG %0d deposited", bcr_value, cal_delay,
               watchdog_margin);
    end
    u_receiver.orbit_length = orbit_length;
    u_receiver.bcr_value = bcr_value;
  endtask

  // Strip mask bits of one table word from the image. Word w of a layer holds
  // strips 64w to 64w + 63, the even ones in one table and the odd ones in the
  // other.
  function automatic bit [31:0] mask_data(int bank, int layer, int word, int odd);
    bit [31:0] data;
    int strip;

    // Keep the bit loop rolled, because this function is expanded at every deposit
    /*verilator unroll_disable*/
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      strip = 64 * word + 2 * bit_index + odd;
      data[bit_index] = bank_byte[bank][AddrMask+64*layer+strip/8][strip%8];
    end
    return data;
  endfunction

  // Coefficient set of one layer mask from the image
  function automatic bit [119:0] coef_data(int bank, int mask);
    bit [119:0] data;
    for (int byte_index = 0; byte_index < 15; byte_index++) begin
      data[8*byte_index+:8] = bank_byte[bank][AddrCoef+16*mask+byte_index];
    end
    return data;
  endfunction

  // Deposit one word of the even-strip and odd-strip mask tables
  task automatic deposit_mask_words(int bank, int layer, int word);
    int index = (bank * NUM_LAYERS + layer) * MASK_WORDS + word;
    dut.u_config.u_tables.mask_even_mem[index] = MaskCodeW'(
        encode(MaxDataW'(mask_data(bank, layer, word, 0)), MaskDataW, MaskCheckW));
    dut.u_config.u_tables.mask_odd_mem[index] = MaskCodeW'(
        encode(MaxDataW'(mask_data(bank, layer, word, 1)), MaskDataW, MaskCheckW));
  endtask

  // Deposit both banks into the configuration arrays
  task automatic load_tables();
    // Keep the bank and layer loops rolled, because each reset of a test
    // expands this task again
    /*verilator unroll_disable*/
    for (int bank = 0; bank < 2; bank++) begin
      /*verilator unroll_disable*/
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin

        // Deposit strip masks
        for (int word = 0; word < MASK_WORDS; word++) begin
          deposit_mask_words(bank, layer, word);
        end

        // Deposit offsets
        /*verilator unroll_disable*/
        for (int slope = 0; slope < NUM_SLOPES; slope++) begin
          dut.u_config.u_tables.offset_mem[(bank*NUM_LAYERS+layer)*NUM_SLOPES+slope] =
              OffsetCodeW'(encode(MaxDataW'(OFFSET_W'(offset_value(bank, layer, slope))), OFFSET_W,
                                  OffsetCheckW));
        end

        // Deposit z positions
        `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_z_pos, [(bank*NUM_LAYERS+layer)*8+:8], bank_byte[bank][AddrZ+layer])
      end

      // Deposit cuts
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_threshold, [4*bank+:4], bank_byte[bank][AddrThreshold][3:0])
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_cluster_width, [4*bank+:4], bank_byte[bank][AddrClusterWidth][3:0])
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_road_width, [8*bank+:8], bank_byte[bank][AddrRoadWidth])
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_min_layers, [4*bank+:4], bank_byte[bank][AddrMinLayers][3:0])
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_qual_layers, [4*bank+:4], bank_byte[bank][AddrQualLayers][3:0])
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_qual_chi2, [8*bank+:8], bank_byte[bank][AddrQualChi2])

      // Deposit coefficients
      for (int mask = 0; mask < NUM_MASKS; mask++) begin
        dut.u_config.u_coef.u_coef_ram.mem[bank*NUM_MASKS+mask] = CoefCodeW'(
            encode(MaxDataW'(coef_data(bank, mask)), CoefDataW, CoefCheckW));
      end
    end
    $display("tb: tables deposited in crossing %0d phase %0d", cycle_count / XingCycles,
             cycle_count % XingCycles);
  endtask

  // Deposit one bank byte and refresh the backdoor word that holds it
  task automatic deposit_byte(int bank, int offset, int value);
    int layer;
    int item;

    bank_byte[bank][offset] = 8'(value);
    $fdisplay(log_fd, "U %0d %0d %0h %0h", current_xing(), bank, offset, value & 'hFF);

    if (offset < AddrOffset) begin
      layer = offset / 64;
      if (layer >= NUM_LAYERS || offset % 64 >= NUM_STRIPS / 8) return;
      deposit_mask_words(bank, layer, (offset % 64) / 8);
    end else if (offset < AddrZ) begin
      item = (offset - AddrOffset) / 2;
      layer = item / 64;
      if (layer >= NUM_LAYERS || item % 64 >= NUM_SLOPES) return;
      dut.u_config.u_tables.offset_mem[(bank*NUM_LAYERS+layer)*NUM_SLOPES+item%64] =
          OffsetCodeW'(encode(MaxDataW'(OFFSET_W'(offset_value(bank, layer, item % 64))), OFFSET_W,
                              OffsetCheckW));
    end else if (offset < AddrZ + NUM_LAYERS) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_z_pos, [(bank*NUM_LAYERS+offset-AddrZ)*8+:8], 8'(value))
    end else if (offset == AddrThreshold) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_threshold, [4*bank+:4], 4'(value))
    end else if (offset == AddrClusterWidth) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_cluster_width, [4*bank+:4], 4'(value))
    end else if (offset == AddrRoadWidth) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_road_width, [8*bank+:8], 8'(value))
    end else if (offset == AddrMinLayers) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_min_layers, [4*bank+:4], 4'(value))
    end else if (offset == AddrQualLayers) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_qual_layers, [4*bank+:4], 4'(value))
    end else if (offset == AddrQualChi2) begin
      `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_qual_chi2, [8*bank+:8], 8'(value))
    end else if (offset >= AddrCoef && offset < AddrCoef + 16 * NUM_MASKS && offset % 16 < 15) begin
      dut.u_config.u_coef.u_coef_ram.mem[bank*NUM_MASKS+(offset-AddrCoef)/16] = CoefCodeW'(
          encode(MaxDataW'(coef_data(bank, (offset - AddrCoef) / 16)), CoefDataW, CoefCheckW));
    end
  endtask

  // Deposit one offset of a bank
  task automatic deposit_offset(int bank, int layer, int slope, int value);
    int address = AddrOffset + 2 * (64 * layer + slope);
    deposit_byte(bank, address, value & 'hFF);
    deposit_byte(bank, address + 1, (value >> 8) & 'hFF);
  endtask

  // Pair that a crossing carries, after the crossing resets that the test has sent
  function automatic int bcid_of(int xing);
    return u_receiver.expected_bcid(xing);
  endfunction

  function automatic int bcr_of(int xing);
    return u_receiver.expected_bcr(xing);
  endfunction

  function automatic int poisson(real mean);
    real limit = $exp(-mean);
    real product = 1.0;
    int  count = -1;
    do begin
      count++;
      product = product * (real'($urandom % 1000000) + 0.5) / 1000000.0;
    end while (product > limit);
    return count;
  endfunction

  // Release cycle of a cluster, with the whole cluster inside the window when clamped
  // Cycles kept free before the window closes for the port to drain
  int release_margin = 8;

  function automatic int release_cycle(int xing, int lateness, int width, bit clamp);
    int cycle = XingCycles * (xing + lateness) + random_range(0, XingCycles - 1);
    int latest = XingCycles * xing + WindowCycles - width - release_margin;
    if (clamp && cycle > latest) cycle = latest;
    if (cycle < int'(cycle_count) + 1) cycle = int'(cycle_count) + 1;
    return cycle;
  endfunction

  // Clusters and truth of a part that a run leaves out are dropped here. The part still makes its
  // random draws, so the parts that do run keep the traffic they have in the whole test.
  bit stimulus_muted = 0;

  // Queue one cluster of a crossing
  function automatic void send_cluster(int xing, int layer, int first_strip, int last_strip,
                                       int release_at);
    if (stimulus_muted) return;
    if (first_strip < 0) first_strip = 0;
    if (last_strip > NUM_STRIPS - 1) last_strip = NUM_STRIPS - 1;
    if (last_strip < first_strip) return;
    u_frontend.push_cluster(layer, first_strip, last_strip, bcid_of(xing), bcr_of(xing), release_at,
                            XingCycles * xing + WindowCycles - 1);
    clusters_sent++;
    if (xing > last_tag_xing) last_tag_xing = xing;
  endfunction

  // Strips of a cluster around a position in 1/8 strips
  function automatic void cluster_strips(real position, int width, output int first_strip,
                                         output int last_strip);
    int centre = int'($floor(position / 8.0 + 0.5));
    case (width)
      1: begin
        first_strip = centre;
        last_strip  = centre;
      end
      2: begin
        first_strip = (position / 8.0 >= real'(centre)) ? centre : centre - 1;
        last_strip  = first_strip + 1;
      end
      default: begin
        first_strip = centre - 1;
        last_strip  = centre + 1;
      end
    endcase
  endfunction

  // Queue a random cluster on one layer
  function automatic void send_noise(int xing, int layer, int max_lateness, bit clamp);
    int width = random_range(1, 3);
    int first_strip = random_range(0, NUM_STRIPS - width);
    send_cluster(xing, layer, first_strip, first_strip + width - 1, release_cycle(
                 xing, random_range(0, max_lateness), width, clamp));
  endfunction

  // Queue a straight track and log its truth
  function automatic void send_track(int xing, int max_dropped, int late_per_mille, bit clamp,
                                     int fixed_width = 0);
    real slope = (real'($urandom % 1000001) / 1000000.0) * 16.0 - 8.0;
    int  margin = 8 * max_abs_z + 24;
    real intercept = real'(random_range(margin, 8 * NUM_STRIPS - margin));
    int  mask = NUM_MASKS - 1;
    int  dropped = random_range(0, max_dropped);
    int  width;
    int  lateness;
    int  first_strip;
    int  last_strip;

    // Drop layers at random
    for (int i = 0; i < dropped; i++) mask &= ~(1 << random_range(0, NUM_LAYERS - 1));

    if (!stimulus_muted) begin
      $fdisplay(log_fd, "T %0d %.4f %.6f %0h", xing, intercept, slope, mask);
      tracks_sent++;
    end
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (!mask[layer]) continue;
      width = (fixed_width > 0) ? fixed_width : random_range(1, 3);
      cluster_strips(intercept + slope * real'(z_pos[layer]), width, first_strip, last_strip);
      lateness = chance(late_per_mille) ? random_range(MaxJitter + 1, MaxJitter + 2) :
          random_range(0, MaxJitter);
      send_cluster(xing, layer, first_strip, last_strip, release_cycle(
                   xing, lateness, width, clamp && lateness <= MaxJitter));
    end
  endfunction

  // Queue noise clusters at 5 percent per layer
  function automatic void send_layer_noise(int xing, bit clamp);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (chance(50)) send_noise(xing, layer, MaxJitter, clamp);
    end
  endfunction

  // Queue one crossing of mixed traffic
  function automatic void random_crossing(int xing, bit clamp, int late_per_mille);
    int roll = random_range(0, 9);
    int tracks = (roll < 5) ? 0 : (roll < 9) ? 1 : 2;
    for (int i = 0; i < tracks; i++) send_track(xing, NUM_LAYERS / 4, late_per_mille, clamp);
    send_layer_noise(xing, clamp);
  endfunction

  // Queue a track through one Hough cell with its centre slope
  function automatic void send_cell_track(int xing, int slope_bin, int bin, int bin_offset,
                                          int release_at, int copies);
    int position;
    int mask = 0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      position = offset_table[layer][slope_bin] + 32 * bin + bin_offset;
      position = position - (((position % 4) + 4) % 4);
      if (position < 8 || position > 8 * (NUM_STRIPS - 2)) continue;
      mask |= 1 << layer;
      for (int copy = 0; copy < copies; copy++) begin
        if (position % 8 == 0) send_cluster(xing, layer, position / 8, position / 8, release_at);
        else send_cluster(xing, layer, (position - 4) / 8, (position + 4) / 8, release_at);
      end
    end
    $fdisplay(log_fd, "T %0d %0d %.6f %0h", xing, 32 * bin + bin_offset, slope_centre(slope_bin),
              mask);
    tracks_sent++;
  endfunction

  // Slope at the centre of a slope bin, in 1/8 strips per z unit
  function automatic real slope_centre(int slope_bin);
    return -8.0 + (real'(slope_bin) + 0.5) * 16.0 / real'(NUM_SLOPES);
  endfunction

  // Strip at the centre line of a cell on one layer
  function automatic int cell_strip(int layer, int slope_bin, int bin);
    return (offset_table[layer][slope_bin] + 32 * bin + 16) / 8;
  endfunction

  // Pick an intercept bin that keeps a cell track inside the chamber
  function automatic int inner_bin(int slope_bin);
    int low = 0;
    int high = NUM_BINS - 1;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      while (low < NUM_BINS - 1 && offset_table[layer][slope_bin] + 32 * low < 16) low++;
      while (high > 0 && offset_table[layer][slope_bin] + 32 * high + 32 > 8 * (NUM_STRIPS - 2))
      high--;
    end
    return random_range(low, (high > low) ? high : low);
  endfunction

  // Test: tracks, noise and jitter
  task automatic test_random();
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      random_crossing(xing, 0, 10);
    end
  endtask

  // Queue a cluster on each layer of a port late in the window of a crossing, so that its close
  // marker is written behind them and waits in the queue
  function automatic void hold_marker(int xing, int port);
    int strip;
    for (int layer = 2 * port; layer < 2 * port + 2; layer++) begin
      strip = random_range(0, NUM_STRIPS - 1);
      send_cluster(xing, layer, strip, strip, XingCycles * xing + WindowCycles - release_margin - 6);
    end
  endfunction

  // Drop the close marker of a crossing, moving on a few crossings when it is not caught
  task automatic drop_marker_near(inout int xing, input int port, input int step, output bit dropped);
    dropped = 0;
    for (int attempt = 0; attempt < 10 && !dropped; attempt++) begin
      if (attempt > 0) xing = (xing + step > current_xing() + 1) ? xing + step : current_xing() + 1;
      wait_cycle(XingCycles * xing + 20);
      hold_marker(xing, port);
      u_upset.drop_marker(xing, port, dropped);
    end
  endtask

  // Drop one close marker alone, then two of one port four crossings apart
  task automatic drop_markers();
    int xing = FirstTrafficXing + 40;
    int port = random_range(0, NUM_PORTS - 1);
    bit dropped;
    u_upset.begin_mode("marker_upsets");
    drop_marker_near(xing, port, 3, dropped);
    if (!dropped) tb_error("no single close marker was dropped");

    xing += 40;
    port = random_range(0, NUM_PORTS - 1);
    for (int attempt = 0; attempt < 10; attempt++) begin
      drop_marker_near(xing, port, 12, dropped);
      if (!dropped) break;
      xing += 4;
      if (XingCycles * xing + WindowCycles - release_margin - 6 > int'(cycle_count)) begin
        wait_cycle(XingCycles * xing + 20);
        hold_marker(xing, port);
        u_upset.drop_marker(xing, port, dropped);
        if (dropped) break;
      end
      xing += 12;
    end
  endtask

  // Test: close markers dropped for bad parity during random traffic
  task automatic test_marker_upsets();
    fork
      test_random();
      drop_markers();
    join
  endtask

  // Test: back-to-back hits on one cell
  task automatic test_same_cell();
    int slope_bin;
    int release_at;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 4 == 0) begin
        slope_bin  = random_range(0, NUM_SLOPES - 1);
        release_at = XingCycles * (xing + random_range(0, MaxJitter - 1));
        send_cell_track(xing, slope_bin, inner_bin(slope_bin), random_range(4, 24), release_at,
                        random_range(1, 2));
      end else if (xing % 4 == 2) begin
        random_crossing(xing, 1, 0);
      end
    end
  endtask

  // Test: late edge, one past it and hits outside the window
  task automatic test_lateness();
    int port;

    // Send hits of the initialization crossings into the first live one
    for (int tag = FirstLiveXing - MaxJitter; tag < FirstLiveXing; tag++) begin
      send_cluster(tag, (tag % NUM_LAYERS), 2 * tag, 2 * tag, XingCycles * FirstLiveXing + 1);
    end

    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 2 == 0) send_track(xing, 0, 0, 1);

      // Send one hit at lateness 6 and one at lateness 7
      if (xing % 3 == 0) begin
        port = random_range(0, NUM_PORTS - 1);
        send_cluster(xing, 2 * port, 40, 40, XingCycles * (xing + MaxJitter));
        send_cluster(xing, 2 * ((port + 1) % NUM_PORTS) + 1, 60, 60,
                     XingCycles * (xing + MaxJitter + 1));
      end

      // Send hits of old and future crossings
      if (xing % 5 == 0) begin
        send_cluster(random_range(1, FirstLiveXing - MaxJitter - 3), random_range(0, NUM_LAYERS - 1
                     ), 100, 100, XingCycles * xing + random_range(0, 8));
        send_cluster(xing + random_range(1, 5), random_range(0, NUM_LAYERS - 1), 120, 120,
                     XingCycles * xing + random_range(0, 8));
      end
    end
  endtask

  // Test: duplicate clusters beyond the count limit
  task automatic test_saturation();
    int strip;
    int slope_bin;
    int bin;
    int release_at;
    int layer;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 3 != 0) continue;
      slope_bin = random_range(0, NUM_SLOPES - 1);
      bin = inner_bin(slope_bin);
      release_at = XingCycles * (xing + random_range(0, 2));
      if (xing % 2 == 0) begin
        send_cell_track(xing, slope_bin, bin, 16, release_at, 1);
        layer = random_range(0, NUM_LAYERS - 1);
      end else begin
        layer = random_range(0, NUM_LAYERS - 2);
        strip = cell_strip(layer + 1, slope_bin, bin);
        send_cluster(xing, layer + 1, strip, strip, release_at);
      end

      // Repeat one cluster until the count saturates
      strip = cell_strip(layer, slope_bin, bin);
      for (int copy = 0; copy < MAX_DUPLICATES - 1; copy++) begin
        send_cluster(xing, layer, strip, strip, release_at);
      end
    end
  endtask

  // Test: short orbit with late hits across the wrap
  task automatic test_orbit_wrap();
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (bcid_of(xing) >= orbit_length - 3) begin
        send_track(xing, 0, 300, 0);
        send_layer_noise(xing, 0);
      end else begin
        random_crossing(xing, 0, 20);
      end
    end
  endtask

  // Test: dense burst at the end of the window
  task automatic test_burst();
    int slope_bin;
    int bin;
    int strip_base = 0;
    int release_at;
    int layer;
    int strip;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 5 != 0) begin
        if (xing % 5 == 2) send_track(xing, 0, 0, 1);
        continue;
      end

      // Send eighteen single-strip clusters of this crossing in its last nine cycles
      release_at = XingCycles * (xing + MaxJitter);
      slope_bin = random_range(0, NUM_SLOPES - 1);
      bin = inner_bin(slope_bin);
      $fdisplay(log_fd, "T %0d %0d %.6f %0h", xing, 32 * bin + 16, slope_centre(slope_bin),
                NUM_MASKS - 1);
      tracks_sent++;
      for (int cluster = 0; cluster < 18; cluster++) begin
        layer = cluster % NUM_LAYERS;
        strip = (cluster < NUM_LAYERS) ?
            cell_strip(layer, slope_bin, bin) : (strip_base + 4 * cluster) % NUM_STRIPS;
        send_cluster(xing, layer, strip, strip, release_at);
      end
      strip_base = (strip_base + 97) % NUM_STRIPS;
    end
  endtask

  // Test: flood one port, then check recovery on every port
  task automatic test_flood();
    int flood_end = FirstTrafficXing + crossings / 2;
    int recovered = flood_end + 30;
    int snapshot_queue;
    int snapshot_forced;
    int strip = 0;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      random_crossing(xing, 1, 0);

      // Keep every port saturated until the flood ends
      // One port alone no longer forces a close, because the merge closes a crossing as soon
      // as every port has drained it, so all ports together must bring more clusters of one
      // crossing than the merge can issue by its vote deadline.
      if (xing < flood_end) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int cycle = 0; cycle < XingCycles; cycle++) begin
            if (u_frontend.layer_queue[2*port].size() + u_frontend.layer_queue[2*port+1].size()
                > 24) break;
            send_cluster(xing, 2 * port + strip % 2, strip % NUM_STRIPS, strip % NUM_STRIPS,
                         XingCycles * xing + cycle);
            strip += 3;
          end
        end
      end

      // Start the recovery checks
      if (xing == recovered) begin
        snapshot_queue = counter(CntQueueDrops);
        snapshot_forced = counter(CntForcedCloses);
        u_receiver.queue_clean_from = recovered;
        for (int port = 0; port < NUM_PORTS; port++) u_frontend.longest_stall[port] = 0;
        $display("tb: flood over, recovery checks from crossing %0d", recovered);
      end
    end

    finish_traffic();
    if (counter(CntQueueDrops) == 0) tb_error("flood dropped no cluster");
    if (counter(CntForcedCloses) == 0) tb_error("flood forced no close");
    if (counter(CntQueueDrops) != snapshot_queue) tb_error("clusters dropped after recovery");
    if (counter(CntForcedCloses) != snapshot_forced) tb_error("forced close after recovery");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (u_frontend.longest_stall[port] > XingCycles) begin
        tb_error($sformatf(
                 "port %0d stalled %0d cycles after recovery", port, u_frontend.longest_stall[port]
                 ));
      end
    end
  endtask

  // Test: fits near both edges of an intercept bin
  task automatic test_bin_edge();
    int slope_bin;
    int bin_offset;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 2 == 1) continue;
      slope_bin  = random_range(0, NUM_SLOPES - 1);
      bin_offset = (xing % 4 == 0) ? random_range(0, 3) : random_range(28, 31);
      send_cell_track(xing, slope_bin, inner_bin(slope_bin), bin_offset,
                      XingCycles * (xing + random_range(0, 3)) + random_range(0, 8), 1);
    end
  endtask

  // Test: Poisson occupancy with no loss
  task automatic test_loss();
    int count;
    int strips_sent = 0;
    int transfers_made = 0;
    int pairs_sent = 0;
    bit writes_done = 0;
    real mean = 6.0;

    // Take a lower occupancy only when asked, to find where a build stops losing hits
    void'($value$plusargs("loss_mean=%f", mean));
    $display("tb: Poisson mean %.2f clusters per crossing", mean);

    // Keep shadow table writes going over I2C for the whole run
    fork
      begin
        loss_shadow_writes(FirstTrafficXing + crossings);
        writes_done = 1;
      end
    join_none

    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      // Draw a Poisson cluster count and let a track supply some of them
      count = poisson(mean);
      if (count >= NUM_LAYERS && chance(500)) begin
        send_track(xing, 0, 0, 1);
        count -= NUM_LAYERS;
      end
      for (int i = 0; i < count; i++)
      send_noise(xing, random_range(0, NUM_LAYERS - 1), MaxJitter, 1);
      if (xing % 10000 == 0) $display("tb: crossing %0d", xing);
    end
    wait (writes_done);
    finish_traffic();

    // Fail on any hit held back, sent late or dropped
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (u_frontend.longest_stall[port] != 0)
        tb_error($sformatf("port %0d held for %0d cycles", port, u_frontend.longest_stall[port]));
    end
    u_frontend.report();
    for (int port = 0; port < NUM_PORTS; port++) begin
      strips_sent += u_frontend.strips_sent[port];
      transfers_made += u_frontend.transfers[port];
      pairs_sent += u_frontend.pairs_sent[port];
    end
    $display("tb: loss at mean %.2f: %0d strips in %0d transfers, %0d of them pairs", mean,
             strips_sent, transfers_made, pairs_sent);
    $display("tb: loss at mean %.2f: %0d strips sent, %0d late by port bandwidth, %0d sent late",
             mean, strips_sent, u_frontend.unmet_strips, u_frontend.late_strips);
    $display("tb: loss at mean %.2f: %0d late and %0d out-of-window hits dropped by the block",
             mean, counter(CntLate), counter(CntOutOfWindow));
    if (u_frontend.late_strips != 0 || u_frontend.unmet_clusters != 0) begin
      tb_error($sformatf("front end missed its window: %0d strips, %0d clusters",
                         u_frontend.late_strips, u_frontend.unmet_clusters));
    end
    $display("tb: %0d cycles with vote_stall", vote_stall_cycles);
    if (vote_stall_cycles != 0) tb_error($sformatf("sweep took %0d vote cycles", vote_stall_cycles));
    expect_zero(CntLate, "LATE_HITS");
    expect_zero(CntOutOfWindow, "OUT_OF_WINDOW_HITS");
    expect_zero(CntQueueDrops, "QUEUE_DROPS");
    expect_zero(CntHitbufOverflows, "HITBUF_OVERFLOWS");
    expect_zero(CntForcedCloses, "FORCED_CLOSES");
    expect_zero(CntQueueParity, "QUEUE_PARITY_DROPS");
    expect_zero(CntPipeParity, "PIPE_PARITY_DROPS");
    expect_zero(CntCellParity, "CELL_PARITY_ERRORS");
  endtask

  // Test: efficiency at 5 percent noise
  task automatic test_efficiency();
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 2 == 0) send_track(xing, (NUM_LAYERS == 8) ? 2 : 1, 0, 1);
      send_layer_noise(xing, 1);
      if (xing % 10000 == 0) $display("tb: crossing %0d", xing);
    end
  endtask

  // Test: epoch switch, refused apply and partial updates
  task automatic test_epoch();
    int shadow = 1;
    int threshold = int'(bank_byte[0][AddrThreshold]);
    int road_width = int'(bank_byte[0][AddrRoadWidth]);
    int slope_base;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);

      // Keep the occupancy below the loss target, because queue drops would hide frames
      if (xing % 4 != 3) send_track(xing, NUM_LAYERS / 4, 0, 1);
      if (xing % 3 == 0) send_layer_noise(xing, 1);

      case (xing)
        // Load threshold, road width and offsets of layer 1
        100: begin
          deposit_byte(shadow, AddrThreshold, threshold + 1);
          deposit_byte(shadow, AddrRoadWidth, road_width / 2);
          slope_base = NUM_SLOPES / 2 - 3;
          for (int slope = slope_base; slope < slope_base + 6; slope++) begin
            deposit_offset(shadow, 1, slope, offset_value(shadow, 1, slope) + 24);
          end
          $display("tb: first update in bank %0d", shadow);
        end

        // Restore the threshold and move offsets of layer 2
        200: begin
          deposit_byte(shadow, AddrThreshold, threshold);
          slope_base = NUM_SLOPES / 4;
          for (int slope = slope_base; slope < slope_base + 6; slope++) begin
            deposit_offset(shadow, 2, slope, offset_value(shadow, 2, slope) - 24);
          end
          $display("tb: second update in bank %0d", shadow);
        end

        // Load the first partial update
        300: begin
          deposit_byte(shadow, AddrRoadWidth, road_width - 8);
          $display("tb: partial update of the road width in bank %0d", shadow);
        end

        // Move roads of the last layer out of reach in the second partial update
        400: begin
          slope_base = NUM_SLOPES / 4;
          for (int slope = slope_base; slope < slope_base + NUM_SLOPES / 2; slope++) begin
            deposit_offset(shadow, NUM_LAYERS - 1, slope,
                           offset_value(shadow, NUM_LAYERS - 1, slope) + 64);
          end
          $display("tb: partial update of offsets in bank %0d", shadow);
        end

        // Accepted applies swap the shadow bank
        110, 210, 310, 410: begin
          send_command(xing, random_range(0, 8), CodeApply);
          shadow = 1 - shadow;
          $display("tb: apply in crossing %0d", xing);
        end

        // Refused apply during the drain of the apply in crossing 210
        216: begin
          send_command(xing, random_range(0, 8), CodeApply);
          $display("tb: apply in crossing %0d, in the drain", xing);
        end
        default: ;
      endcase
    end
    finish_traffic();
    if (counter(CntApplies) != 4 || counter(CntAppliesRefused) != 1) begin
      tb_error($sformatf("APPLIES %0d and APPLIES_REFUSED %0d, expected 4 and 1",
                         counter(CntApplies), counter(CntAppliesRefused)));
    end
  endtask

  // Crossings in which the test has sent a fast command
  bit command_sent[int];

  // Send a fast command and announce to the receiver the crossing reset or resync it makes.
  // A crossing reset or resync acts when it is the first command of its crossing after
  // initialization and has at most one flipped bit.
  function automatic void send_command(int xing, int phase, int code, int flip = 0);
    bit acts = xing >= FirstLiveXing && !command_sent.exists(xing) && $countones(8'(flip)) <= 1;
    u_fcmd.send(xing, phase, code, flip);
    command_sent[xing] = 1;
    if (acts && code == CodeBcr) u_receiver.bcr_loads.push_back(xing + CommandDelay);
    if (acts && code == CodeResync) u_receiver.resyncs.push_back(xing + CommandDelay);
  endfunction

  // Pick a codeword bit other than the one given
  function automatic int other_bit(int bit_index);
    return (bit_index + random_range(1, 7)) % 8;
  endfunction

  // Answer each calibration pulse with a track through a fixed cell of the pulsed crossing
  bit answer_calibration = 0;
  int calibration_answers = 0;

  always @(posedge clk) begin
    int xing;
    if (!rst && cal_pulse) begin
      xing = int'(cycle_count) / XingCycles;
      $fdisplay(log_fd, "P %0d %0d", xing, cycle_count % XingCycles);
      if (answer_calibration) begin
        send_cell_track(xing, NUM_SLOPES / 2 - 2 + calibration_answers % 5, NUM_BINS / 2, 12,
                        int'(cycle_count) + 1, 1);
        calibration_answers++;
      end
    end
  end

  // Lose the fit result of one crossing in the framer
  // The result is cleared from the framer's voted entry-valid register after it arrives and
  // before the frame is built, so the block itself finds a frame slot without a fit result.
  // Forcing the fitter's output instead would break the fitter's own result assertion.
  localparam integer FitXings = 13;
  localparam integer FitLostPhase = 6;
  localparam integer FitEntries = 4;
  int withhold_xing = -1;
  bit fit_withheld = 0;

  always @(negedge clk) begin
    int entry;
    if (!rst && withhold_xing >= 0 && !fit_withheld &&
        int'(cycle_count) == XingCycles * (withhold_xing + FitXings) + FitLostPhase) begin
      entry = withhold_xing % FitEntries;
      if (!dut.u_framer.u_fit_valid.q[entry]) begin
        tb_error($sformatf("fit result of crossing %0d not in the framer in phase %0d", withhold_xing,
                           FitLostPhase));
      end
      `MSF_DEPOSIT_VOTED(dut.u_framer.u_fit_valid, [entry], 1'b0)
      fit_withheld = 1;
      $fdisplay(log_fd, "W %0d", withhold_xing);
      $display("tb: fit result of crossing %0d cleared in the framer in crossing %0d phase %0d",
               withhold_xing, current_xing(), cycle_count % XingCycles);
    end
  end

  // Send commands during initialization and in its last and first cycles, all ignored but the last
  task automatic commands_around_initialization();
    send_command(10, 4, CodeOrbit);
    send_command(40, 0, CodeBcr);
    send_command(FirstLiveXing - 1, XingCycles - 1, CodeResync);
    send_command(FirstLiveXing, 0, CodeOrbit);
  endtask

  // Test: every command with bit errors, unassigned codes and two commands in one crossing
  task automatic test_fcmd();
    int xing = 70;
    int bit_index;
    int double_codes[4] = '{CodeBcr, CodeApply, CodeCal, CodeResync};

    // Send orbit marks clean, with every single-bit error and with every double-bit error
    send_command(xing, random_range(0, 8), CodeOrbit);
    xing += 2;
    for (int first = 0; first < 8; first++) begin
      send_command(xing, random_range(0, 8), CodeOrbit, 1 << first);
      xing += 2;
    end
    for (int first = 0; first < 8; first++) begin
      for (int second = first + 1; second < 8; second++) begin
        send_command(xing, random_range(0, 8), CodeOrbit, (1 << first) | (1 << second));
        xing += 2;
      end
    end

    // Send crossing resets, calibrations, applies and resyncs clean, corrected and dropped
    bit_index = random_range(0, 7);
    send_command(150, random_range(0, 8), CodeBcr);
    send_command(156, random_range(0, 8), CodeBcr, 1 << bit_index);
    send_command(162, random_range(0, 8), CodeBcr, (1 << bit_index) | (1 << other_bit(bit_index)));
    bit_index = random_range(0, 7);
    send_command(170, random_range(0, 8), CodeCal);
    send_command(171, random_range(0, 8), CodeCal);
    send_command(180, random_range(0, 8), CodeCal, 1 << bit_index);
    send_command(186, random_range(0, 8), CodeCal, (1 << bit_index) | (1 << other_bit(bit_index)));
    bit_index = random_range(0, 7);
    send_command(200, random_range(0, 8), CodeApply);
    send_command(206, random_range(0, 8), CodeApply, 1 << bit_index);
    send_command(212, random_range(0, 8), CodeApply, (1 << bit_index) | (1 << other_bit(bit_index)));
    send_command(300, random_range(0, 8), CodeApply, 1 << random_range(0, 7));
    bit_index = random_range(0, 7);
    send_command(400, random_range(0, 8), CodeResync);
    send_command(440, random_range(0, 8), CodeResync, 1 << bit_index);
    send_command(480, random_range(0, 8), CodeResync, (1 << bit_index) | (1 << other_bit(bit_index)));

    // Send every unassigned code clean and with a single-bit error
    xing = 500;
    for (int code = 0; code < 16; code++) begin
      if (code >= CodeBcr && code <= CodeResync) continue;
      send_command(xing, random_range(0, 8), code);
      send_command(xing + 2, random_range(0, 8), code, 1 << random_range(0, 7));
      xing += 4;
    end

    // Send two or three commands in one crossing
    send_command(550, 1, CodeOrbit);
    send_command(550, 5, CodeBcr);
    send_command(554, 0, CodeOrbit, 'h81);
    send_command(554, 3, CodeOrbit);
    send_command(558, 2, 7);
    send_command(558, 8, CodeBcr);
    send_command(562, 4, CodeOrbit, 'h10);
    send_command(562, 8, CodeOrbit, 'h0C);
    send_command(566, 0, CodeOrbit);
    send_command(566, 4, CodeOrbit);
    send_command(566, 8, CodeOrbit);
    send_command(570, 8, CodeOrbit);
    send_command(571, 0, CodeOrbit);

    // Send every double-bit error of the other commands, one a crossing
    xing = 580;
    foreach (double_codes[index]) begin
      for (int first = 0; first < 8; first++) begin
        for (int second = first + 1; second < 8; second++) begin
          send_command(xing, random_range(0, 8), double_codes[index], (1 << first) | (1 << second));
          xing++;
        end
      end
    end
    $display("tb: %0d fast commands queued", command_sent.size());

    for (int tag = FirstTrafficXing; tag < FirstTrafficXing + crossings; tag++) begin
      wait_xing(tag);
      random_crossing(tag, 0, 10);
      if (tag % 100 == 0) $display("tb: crossing %0d, %0d commands sent", tag, u_fcmd.sent);
    end
  endtask

  // Test: crossing resets that move the BCID back while late hits arrive
  task automatic test_bcr_move();
    int loads = 0;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);

      // Load the BCID every four crossings, so that BCIDs repeat inside the history, and
      // wrap the BCR count twice
      if ((xing >= 99 && xing < 99 + 4 * 20 && (xing - 99) % 4 == 0) ||
          (xing >= 220 && xing % 23 == 0)) begin
        send_command(xing, random_range(0, 8), CodeBcr);
        loads++;
        $display("tb: crossing reset in crossing %0d, BCR count %0d from crossing %0d", xing,
                 bcr_of(xing + CommandDelay), xing + CommandDelay);
      end

      // Send traffic with late hits and one hit at lateness 6 and 7 around each load
      random_crossing(xing, 0, 40);
      if (xing % 2 == 0) begin
        send_cluster(xing, random_range(0, NUM_LAYERS - 1), 30, 30, XingCycles * (xing + MaxJitter)
                     + random_range(0, 8));
        send_cluster(xing, random_range(0, NUM_LAYERS - 1), 50, 50,
                     XingCycles * (xing + MaxJitter + 1) + random_range(0, 8));
      end
    end
    $display("tb: %0d crossing resets sent", loads);
  endtask

  // Test: orbit marks at and off the orbit start with a short orbit
  task automatic test_orbit();
    int marks = 0;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing == 150 || xing == 263 || xing == 391) begin
        send_command(xing, random_range(0, 8), CodeBcr);
        $display("tb: crossing reset in crossing %0d", xing);
      end else if (bcid_of(xing + CommandDelay) == 0 || (xing % 29 == 0)) begin
        send_command(xing, random_range(0, 8), CodeOrbit);
        marks++;
      end
      if (bcid_of(xing) >= orbit_length - 3 || bcid_of(xing) == 0) send_track(xing, 0, 300, 0);
      else random_crossing(xing, 0, 20);
    end
    $display("tb: %0d orbit marks sent", marks);
  endtask

  // Queue hits of crossings before a resync that arrive after it, one in its first cycle
  function automatic void send_discarded_hits(int resync);
    for (int tag = resync - MaxJitter; tag < resync; tag++) begin
      send_cluster(tag, random_range(0, NUM_LAYERS - 1), 2 * (tag % 200), 2 * (tag % 200),
                   XingCycles * resync + random_range(0, XingCycles * (tag + MaxJitter - resync)));
    end
    send_cluster(resync - 1, 0, 77, 77, XingCycles * resync);
    send_cluster(resync, 1, 99, 99, XingCycles * resync);
  endfunction

  // Test: resyncs in mid-traffic with late hits of discarded crossings
  task automatic test_resync();
    answer_calibration = 1;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      case (xing)
        // Leave a calibration pulse pending across the resync
        146: send_command(xing, random_range(0, 8), CodeCal);
        150, 300, 305, 500: begin
          send_command(xing, random_range(0, 8), CodeResync);
          $display("tb: resync in crossing %0d acts in crossing %0d", xing, xing + CommandDelay);
        end
        default: ;
      endcase
      if (xing == 152 || xing == 302 || xing == 307 || xing == 502) send_discarded_hits(xing);
      random_crossing(xing, 0, 20);
    end
  endtask

  // Test: end-of-window bursts with the watchdog on must not resync
  task automatic test_watchdog_burst();
    test_burst();
    finish_traffic();
    if (counter(CntWatchdogResyncs) != 0) begin
      tb_error($sformatf("watchdog resynced %0d times", counter(CntWatchdogResyncs)));
    end
  endtask

  // Test: a fit result lost before its frame is a stall, and the watchdog resyncs once
  task automatic test_watchdog_stall();
    int stalled = 150;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing == stalled) begin
        withhold_xing = stalled;
        u_receiver.resyncs.push_back(stalled + FrameDelay + 2);
        $display("tb: fit result of crossing %0d to be lost, resync expected in crossing %0d",
                 stalled, stalled + FrameDelay + 2);
      end
      if (xing % 2 == 0 || xing == stalled) send_track(xing, NUM_LAYERS / 4, 0, 1);
      send_layer_noise(xing, 1);
      if (xing == stalled + FrameDelay + 3) begin
        $display("tb: crossing %0d, WATCHDOG_RESYNCS %0d, RESYNCS %0d", xing,
                 counter(CntWatchdogResyncs), counter(CntResyncs));
      end
    end
    finish_traffic();
    if (!fit_withheld) tb_error($sformatf("fit result of crossing %0d never cleared", stalled));
    if (counter(CntWatchdogResyncs) != 1 || counter(CntResyncs) != 0) begin
      tb_error($sformatf("WATCHDOG_RESYNCS %0d and RESYNCS %0d, expected 1 and 0",
                         counter(CntWatchdogResyncs), counter(CntResyncs)));
    end
  endtask

  // Hold back the closes of the merge from one crossing on
  // Forcing the merge's close decision low keeps its closed-through number,
  // pending markers and outputs as a merge that stops closing would leave them,
  // so only the merge checker's deadline check fails, and the run waives it for
  // the held crossing with +merge_deadline_held. The force ends in phase 0 of
  // the resync crossing.
  localparam integer CloseWatchdogXings = 11;
  localparam integer MarkerWriteCycle = 63;
  int hold_close_xing = -1;
  int hold_resync_xing = -1;
  bit close_held = 0;
  bit close_released = 0;

  always @(negedge clk) begin
    int hold_start;
    if (!rst && hold_close_xing >= 0 && !close_held) begin
      hold_start = XingCycles * (hold_close_xing - 1) + MarkerWriteCycle;
      if (int'(cycle_count) >= hold_start && dut.u_merge.closed_through == 8'(hold_close_xing - 1))
      begin
        force dut.u_merge.close_now = 1'b0;
        close_held = 1;
        $fdisplay(log_fd, "O %0d", hold_close_xing);
        $display("tb: closes held back from crossing %0d in crossing %0d phase %0d", hold_close_xing,
                 current_xing(), cycle_count % XingCycles);
      end else if (int'(cycle_count) >= XingCycles * hold_close_xing + MarkerWriteCycle) begin
        tb_error($sformatf("crossing %0d not closed before the markers of %0d", hold_close_xing - 1,
                           hold_close_xing));
        hold_close_xing = -1;
      end
    end
    if (close_held && !close_released && int'(cycle_count) == XingCycles * hold_resync_xing) begin
      release dut.u_merge.close_now;
      close_released = 1;
      $display("tb: closes released in crossing %0d, closed through %0d", current_xing(),
               dut.u_merge.closed_through);
      if (dut.u_merge.closed_through != 8'(hold_resync_xing - 1)) begin
        tb_error($sformatf("closed through %0d after the resync of %0d", dut.u_merge.closed_through,
                           hold_resync_xing));
      end
    end
  end

  // Queue more well-separated cell tracks than a frame holds, so that the crossing would
  // overflow its candidates if it closed. Each track takes every second layer and the tracks
  // are spread over the window, because a full burst would hold back the closes of the
  // crossings before it.
  function automatic void send_overflow_tracks(int xing);
    int tracks = NUM_SEGMENTS + 2;
    int slope_bin;
    int bin;
    int position;
    for (int track = 0; track < tracks; track++) begin
      slope_bin = 1 + track * (NUM_SLOPES / tracks);
      bin = inner_bin(slope_bin);
      for (int layer = track % 2; layer < NUM_LAYERS; layer += 2) begin
        position = offset_table[layer][slope_bin] + 32 * bin + 16;
        position = position - (((position % 8) + 8) % 8);
        send_cluster(xing, layer, position / 8, position / 8,
                     XingCycles * xing + 6 * track + random_range(0, 5));
      end
    end
  endfunction

  // Test: a crossing without a close by its deadline plus the margin is a stall, and the
  // watchdog resyncs once. With a margin of 4 or more the frame of the held crossing leaves
  // before the resync, and from a margin of 5 on the slot check places the resync.
  task automatic test_watchdog_close();
    int held = 150;
    int resync = held + CloseWatchdogXings + watchdog_margin;
    int waived = -1;
    if (watchdog_margin == 0) tb_error("watchdog_close needs WATCHDOG above zero");
    if (!$value$plusargs("merge_deadline_held=%d", waived) || waived != held) begin
      tb_error($sformatf("watchdog_close needs +merge_deadline_held=%0d", held));
    end
    if (resync > held + FrameDelay + 2) resync = held + FrameDelay + 2;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing == held - 1) begin
        hold_close_xing  = held;
        hold_resync_xing = resync;
        u_receiver.resyncs.push_back(resync);
        $display("tb: closes to be held from crossing %0d, resync expected in crossing %0d", held,
                 resync);
      end

      // Send nothing for the crossings that wait behind the held close
      if (xing > held && xing < resync) continue;
      if (resync > held + FrameDelay && xing >= held - 3 && xing <= held) begin
        if (xing == held) send_overflow_tracks(xing);
      end else if (xing % 2 == 0 || xing == held) begin
        send_track(xing, NUM_LAYERS / 4, 0, 1);
      end
      send_layer_noise(xing, 1);
      if (xing == resync + 1) begin
        $display("tb: crossing %0d, WATCHDOG_RESYNCS %0d, RESYNCS %0d", xing,
                 counter(CntWatchdogResyncs), counter(CntResyncs));
      end
    end
    finish_traffic();
    if (!close_released) tb_error($sformatf("closes from crossing %0d never held and released", held));
    if (counter(CntWatchdogResyncs) != 1 || counter(CntResyncs) != 0) begin
      tb_error($sformatf("WATCHDOG_RESYNCS %0d and RESYNCS %0d, expected 1 and 0",
                         counter(CntWatchdogResyncs), counter(CntResyncs)));
    end
    expect_zero(CntForcedCloses, "FORCED_CLOSES");
    expect_zero(CntQueueDrops, "QUEUE_DROPS");
  endtask

  // Test: calibration pulses answered by the front end, one dropped while pending
  task automatic test_calibration();
    answer_calibration = 1;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing >= 70 && xing < 400 && xing % 12 == 10) send_command(xing, random_range(0, 8), CodeCal);
      if (xing >= 70 && xing < 400 && xing % 48 == 11) send_command(xing, random_range(0, 8), CodeCal);
      if (xing % 3 == 0) send_track(xing, NUM_LAYERS / 4, 0, 1);
      send_layer_noise(xing, 1);
    end
  endtask

  // Test: an apply, a resync in its drain, then an apply that must be accepted
  task automatic test_epoch_resync();
    int shadow = 1;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (xing % 4 != 3) send_track(xing, NUM_LAYERS / 4, 0, 1);
      if (xing % 3 == 0) send_layer_noise(xing, 1);
      case (xing)
        100: deposit_byte(shadow, AddrRoadWidth, int'(bank_byte[shadow][AddrRoadWidth]) / 2);
        120, 187, 300: begin
          send_command(xing, random_range(0, 8), CodeApply);
          shadow = 1 - shadow;
          $display("tb: apply in crossing %0d", xing);
        end
        125: begin
          send_command(xing, random_range(0, 8), CodeResync);
          $display("tb: resync in crossing %0d, in the drain of the apply", xing);
        end
        195: send_command(xing, random_range(0, 8), CodeApply);
        270: deposit_byte(shadow, AddrRoadWidth, int'(bank_byte[shadow][AddrRoadWidth]) + 8);
        default: ;
      endcase
    end
    finish_traffic();
    if (counter(CntApplies) != 3 || counter(CntAppliesRefused) != 1) begin
      tb_error($sformatf("APPLIES %0d and APPLIES_REFUSED %0d, expected 3 and 1",
                         counter(CntApplies), counter(CntAppliesRefused)));
    end
  endtask

  // Register access through the I2C pins

  typedef bit [7:0] byte_list_t[$];

  // Physical bank that crossings read, as the test expects it
  int live_bank = 0;
  int pin_bytes_checked = 0;
  bit pin_traffic_on = 0;
  bit counters_by_pins = 0;
  int i2c_timeouts_made = 0;

  localparam integer AddrLive = 'h4000;
  localparam integer AddrId = 'h8000;
  localparam integer AddrBuild = 'h8002;
  localparam integer AddrOrbitPin = 'h8004;
  localparam integer AddrBcrPin = 'h8006;
  localparam integer AddrCalPin = 'h8008;
  localparam integer AddrWatchdogPin = 'h8009;
  localparam integer AddrScrub = 'h800A;
  localparam integer AddrStatus = 'h8010;
  localparam integer AddrEpoch = 'h8011;
  localparam integer AddrCounters = 'h8100;
  localparam integer NumPinCounters = 32;
  localparam integer CntI2cTimeouts = 31;
  localparam integer StatusLive = 'h01;
  localparam integer StatusOrbitRefused = 'h10;
  localparam integer StatusApplyRefused = 'h20;
  localparam integer CoefCommitByte = 14;
  localparam integer CopyXings = 60;

  function automatic byte_list_t value_bytes(longint value, int size);
    byte_list_t data;
    for (int index = 0; index < size; index++) data.push_back(8'(value >> (8 * index)));
    return data;
  endfunction

  function automatic byte_list_t repeat_byte(int value, int size);
    byte_list_t data;
    for (int index = 0; index < size; index++) data.push_back(8'(value));
    return data;
  endfunction

  // Write bytes and fail on a missing acknowledge
  task automatic pin_write(int address, byte_list_t data);
    bit ok;
    u_i2c.write(address, data, ok);
    if (!ok) tb_error($sformatf("write of %0d bytes at %04h not acknowledged", data.size(), address));
  endtask

  // Write random shadow offsets, mask bytes and coefficient entries until a crossing
  task automatic loss_shadow_writes(int last_xing);
    int writes = 0;
    int bytes = 0;
    byte_list_t data;
    int address;
    u_i2c.set_speed(1000);
    while (current_xing() < last_xing) begin
      data.delete();
      case (writes % 3)
        0: begin
          address = AddrOffset + 2 * (64 * random_range(0, NUM_LAYERS - 1) +
                                      random_range(0, NUM_SLOPES - 1));
          data = value_bytes($urandom, 2);
        end
        1: begin
          address = AddrMask + 64 * random_range(0, NUM_LAYERS - 1) +
              random_range(0, NUM_STRIPS / 8 - 1);
          data = value_bytes($urandom, 1);
        end
        default: begin
          address = AddrCoef + 16 * random_range(0, NUM_MASKS - 1);
          data = value_bytes({$urandom, $urandom}, 8);
          data = {data, value_bytes({$urandom, $urandom}, 7)};
        end
      endcase
      pin_write(address, data);
      writes++;
      bytes += data.size();
    end
    $display("tb: %0d shadow writes of %0d bytes over I2C", writes, bytes);
    if (writes == 0) tb_error("no shadow write during the run");
  endtask

  // Compare bytes read with the expected bytes
  function automatic void compare_bytes(int address, byte_list_t expected, byte_list_t seen,
                                        string what);
    int wrong = 0;
    if (seen.size() != expected.size()) begin
      tb_error($sformatf("%s: %0d bytes read at %04h, expected %0d", what, seen.size(), address,
                         expected.size()));
      return;
    end
    foreach (expected[index]) begin
      if (seen[index] != expected[index]) begin
        if (wrong < 4) begin
          tb_error($sformatf("%s: %04h read %02h, expected %02h", what, (address + index) & 'hFFFF,
                             seen[index], expected[index]));
        end
        wrong++;
      end
    end
    if (wrong > 4) tb_error($sformatf("%s: %0d more bytes differ", what, wrong - 4));
    pin_bytes_checked += expected.size();
  endfunction

  // Read bytes from an address and compare them
  task automatic pin_expect(int address, byte_list_t expected, string what);
    byte_list_t seen;
    bit ok;
    u_i2c.read(address, expected.size(), seen, ok);
    if (!ok) tb_error($sformatf("%s: read at %04h not acknowledged", what, address));
    else compare_bytes(address, expected, seen, what);
  endtask

  // Read bytes from the current address and compare them
  task automatic pin_expect_current(byte_list_t expected, string what);
    byte_list_t seen;
    bit ok;
    int address = u_i2c.current_address;
    u_i2c.read_current(expected.size(), seen, ok);
    if (!ok) tb_error($sformatf("%s: read at the current address not acknowledged", what));
    else compare_bytes(address, expected, seen, what);
  endtask

  // Byte that a bank read returns, from the test's own image of a physical bank
  function automatic bit [7:0] bank_read_value(int physical, int offset);
    int item;
    if (offset < AddrOffset) begin
      if (offset / 64 >= NUM_LAYERS || offset % 64 >= NUM_STRIPS / 8) return 8'h00;
      return bank_byte[physical][offset];
    end
    if (offset < AddrZ) begin
      item = (offset - AddrOffset) / 2;
      if (item / 64 >= NUM_LAYERS || item % 64 >= NUM_SLOPES) return 8'h00;
      if (offset % 2 == 0) return bank_byte[physical][offset];
      return bank_byte[physical][offset] & 8'((1 << (OFFSET_W - 8)) - 1);
    end
    if (offset < AddrThreshold) begin
      return (offset - AddrZ < NUM_LAYERS) ? bank_byte[physical][offset] : 8'h00;
    end
    case (offset)
      AddrThreshold, AddrClusterWidth, AddrMinLayers, AddrQualLayers:
      return bank_byte[physical][offset] & 8'h0F;
      AddrRoadWidth, AddrQualChi2: return bank_byte[physical][offset];
      default: ;
    endcase
    if (offset >= AddrCoef && offset < AddrCoef + 16 * NUM_MASKS && offset % 16 < 15) begin
      return bank_byte[physical][offset];
    end
    return 8'h00;
  endfunction

  function automatic byte_list_t bank_read_values(int physical, int offset, int size);
    byte_list_t data;
    for (int index = 0; index < size; index++) data.push_back(bank_read_value(physical, offset + index));
    return data;
  endfunction

  // COEF bytes collected ahead of the committing byte
  bit [7:0] coef_collected[CoefCommitByte];

  // Record a committed shadow write in the test's image
  function automatic void image_write(int offset, int value);
    int position;
    if (offset >= AddrCoef) begin
      position = (offset - AddrCoef) % 16;
      if (position < CoefCommitByte) begin
        coef_collected[position] = 8'(value);
      end else if (position == CoefCommitByte) begin
        for (int index = 0; index < CoefCommitByte; index++) begin
          bank_byte[1-live_bank][offset-position+index] = coef_collected[index];
        end
        bank_byte[1-live_bank][offset] = 8'(value);
      end
    end else begin
      bank_byte[1-live_bank][offset] = 8'(value);
    end
  endfunction

  // Write shadow bytes and keep the image
  task automatic shadow_write(int offset, byte_list_t data);
    pin_write(offset, data);
    foreach (data[index]) image_write(offset + index, data[index]);
  endtask

  // Read shadow or live bytes and compare them with the image
  task automatic shadow_expect(int offset, int size, string what);
    pin_expect(offset, bank_read_values(1 - live_bank, offset, size), {what, " in the shadow"});
  endtask

  task automatic live_expect(int offset, int size, string what);
    pin_expect(AddrLive + offset, bank_read_values(live_bank, offset, size), {what, " in the live bank"});
  endtask

  // Send an apply by fast command and follow the bank switch and copy in the image
  task automatic pin_apply(int xing, bit accepted, int phase = -1);
    send_command(xing, (phase < 0) ? random_range(0, 8) : phase, CodeApply);
    $display("tb: apply sent in crossing %0d, %s", xing, accepted ? "to be accepted" : "to be refused");
    if (!accepted) return;
    fork
      begin
        wait_xing(xing + CommandDelay);
        live_bank = 1 - live_bank;
        wait_xing(xing + CommandDelay + FrameDelay + CopyXings);
        for (int offset = 0; offset < BANK_BYTES; offset++) begin
          bank_byte[1-live_bank][offset] = bank_byte[live_bank][offset];
        end
        $display("tb: bank %0d live from crossing %0d, copy done", live_bank, xing + CommandDelay);
      end
    join_none
  endtask

  // Send traffic in every given crossing until the flag drops or a later start replaces it
  int traffic_generation = 0;

  task automatic pin_traffic(int every, int generation);
    int xing = current_xing() + 2;
    while (pin_traffic_on && generation == traffic_generation) begin
      wait_xing(xing);
      if (xing % every == 0) random_crossing(xing, 0, 10);
      xing++;
    end
  endtask

  task automatic start_pin_traffic(int every);
    pin_traffic_on = 1;
    traffic_generation++;
    fork
      pin_traffic(every, traffic_generation);
    join_none
  endtask

  // Read counters through the pins, log them for the model and log the others as they stand
  task automatic log_counters_by_pins(int first = 0, int count = NumPinCounters);
    byte_list_t seen;
    bit ok;
    int value;
    u_i2c.read(AddrCounters + 2 * first, 2 * count, seen, ok);
    if (!ok || seen.size() != 2 * count) begin
      tb_error("counter read through the pins not acknowledged");
      return;
    end
    counters_by_pins = 1;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (index >= first && index < first + count) begin
        value = int'({seen[2*(index-first)+1], seen[2*(index-first)]});
      end else begin
        value = counter(index);
      end
      $fdisplay(log_fd, "N %0h %0h", index, value);
    end
    $fdisplay(log_fd, "N %0h %0h", CntPairsAtLastStrip, counter(CntPairsAtLastStrip));

    // Expect no vote correction and no timeout beyond those the test made
    for (int index = (first > NUM_COUNTERS) ? first : NUM_COUNTERS; index < first + count; index++) begin
      value = int'({seen[2*(index-first)+1], seen[2*(index-first)]});
      if (index == CntI2cTimeouts) begin
        if (value != i2c_timeouts_made) begin
          tb_error($sformatf("I2C_TIMEOUTS %0d, expected %0d", value, i2c_timeouts_made));
        end
      end else if (value != 0) begin
        tb_error($sformatf("counter %0h is %0d, expected 0 without upsets", index, value));
      end
    end
    $display("tb: %0d counters read through the pins", count);
  endtask

  // Check the target's address acknowledge
  task automatic expect_probe(bit [6:0] address, bit read_bit, bit ack_expected, string what);
    bit ack;
    u_i2c.probe(address, read_bit, ack);
    if (ack != ack_expected) begin
      tb_error($sformatf("%s: address %02h %s", what, address, ack ? "acknowledged" : "not acknowledged"));
    end
  endtask

  // Check the global registers against their reset values
  task automatic expect_global_resets(string what);
    byte_list_t expected;
    expected = value_bytes(16'h5346, 2);
    expected.push_back((NUM_LAYERS == 8) ? 8'h00 : 8'h01);
    expected.push_back(8'h00);
    expected = {expected, value_bytes(DefaultOrbit, 2), value_bytes(0, 2), 8'h00, 8'h00, 8'h01};
    expected = {expected, repeat_byte(0, 5), 8'h00, 8'h00};
    pin_expect(AddrId, expected, what);
  endtask

  // Stall a read while the target drives a zero, and bring the target's timer near its limit
  // The timer is deposited 10 us short of the 1 ms timeout, because waiting out the full
  // timeout costs over a minute of simulation. The I2C unit test runs the full length.
  localparam integer TimeoutCycles = 360000;
  localparam integer TimeoutLeft = 3600;

  task automatic stalled_read_timeout();
    byte_list_t seen;
    bit ok;
    bit done = 0;
    int deposit_cycle;
    u_i2c.log_records = 0;
    u_i2c.stall_after_byte = 3;
    u_i2c.stall_ns = 20000.0;
    fork
      begin
        u_i2c.read(AddrId, 1, seen, ok);
        done = 1;
      end
    join_none
    wait (u_i2c.stalled);

    // Shorten the wait while SDA is held low
    wait_cycle(int'(cycle_count) + 720);
    if (!i2c_sda_oe) tb_error("target does not drive bit 7 of ID, a zero, in the stall");
    deposit_cycle = int'(cycle_count);
    `MSF_DEPOSIT_VOTED(dut.u_i2c_target.u_timer, , 19'(TimeoutCycles - TimeoutLeft))
    $display("tb: I2C timer deposited %0d cycles short of the timeout in crossing %0d", TimeoutLeft,
             current_xing());

    // Expect SDA released at the timeout with SCL still low
    wait_cycle(deposit_cycle + TimeoutLeft - 10);
    if (!i2c_sda_oe) tb_error("target released SDA before the timeout");
    wait_cycle(deposit_cycle + TimeoutLeft + 10);
    if (i2c_sda_oe) tb_error("target still drives SDA after the timeout");
    i2c_timeouts_made++;

    // Expect the rest of the stalled read ignored
    wait (done);
    if (!ok || seen.size() != 1 || seen[0] != 8'hFF) begin
      tb_error($sformatf("read after the timeout returned %0d bytes, first %02h, expected FF",
                         seen.size(), (seen.size() > 0) ? seen[0] : 8'h00));
    end
    u_i2c.stall_after_byte = -1;
    u_i2c.stall_ns = 0.0;
    u_i2c.log_records = 1;
  endtask

  // Test: every register class through the pins, mostly at 1 MHz
  task automatic test_regs();
    int slope_base = NUM_SLOPES / 2 - 2;
    int coef_entry = NUM_MASKS - 3;
    int partial_entry = NUM_MASKS / 2 + 1;
    int offset_address = AddrOffset + 2 * (64 * 1 + slope_base);
    int mask_address = AddrMask + 64 * (NUM_LAYERS - 1) + NUM_STRIPS / 8 - 2;
    int z_address = AddrZ + NUM_LAYERS - 1;
    int coef_address = AddrCoef + 16 * coef_entry;
    int apply_xing;
    byte_list_t data;
    byte_list_t old;
    bit acked;

    // Check a wrong target address
    expect_probe(I2cAddress ^ 7'h01, 0, 0, "wrong target address");

    // Write every global byte from ORBIT_LENGTH on, with a refused orbit length of 15, a
    // 12-bit BCR_VALUE, one-bit SCRUB and read-only and unused bytes
    pin_write(AddrOrbitPin, {value_bytes(15, 2), value_bytes('hFA34, 2), 8'h5A, 8'h03, 8'hFE,
                             repeat_byte('hAA, 9)});

    // Stage orbit and BCR low bytes over separate transactions, the orbit length refused
    pin_write(AddrOrbitPin, value_bytes(5, 1));
    pin_write(AddrOrbitPin + 1, value_bytes(0, 1));
    pin_write(AddrBcrPin, value_bytes('hFF, 1));
    pin_expect(AddrOrbitPin, {value_bytes(DefaultOrbit, 2), value_bytes('h0A34, 2), 8'h5A, 8'h03,
                              8'h00, repeat_byte(0, 5), 8'(StatusOrbitRefused), 8'h00},
               "globals after refused orbit lengths and a staged BCR_VALUE");
    pin_write(AddrBcrPin + 1, value_bytes('hFF, 1));

    // Discard writes to read-only counters and unused addresses
    pin_write(AddrCounters + 2 * NumPinCounters - 1, repeat_byte('hFF, 3));
    pin_expect('hC000, repeat_byte(0, 1), "unused high address");

    // Leave a coefficient entry uncommitted without its byte 14
    shadow_write(AddrCoef + 16 * partial_entry, value_bytes($urandom, 2));
    shadow_expect(AddrCoef + 16 * partial_entry, 2, "coefficient entry without byte 14");

    // Write a sample of every table to the shadow, with unused bytes at the table ends
    shadow_write(mask_address, value_bytes($urandom, 4));
    data = {value_bytes(offset_value(1 - live_bank, 1, slope_base) + 8, 2),
            value_bytes(offset_value(1 - live_bank, 1, slope_base + 1) - 8, 2)};
    data[1] = data[1] | 8'hE0;
    shadow_write(offset_address, data);
    shadow_write(z_address, {bank_byte[1-live_bank][z_address] + 8'h01, 8'h55});
    shadow_write(AddrThreshold, {8'hF0 | bank_byte[1-live_bank][AddrThreshold],
                                 8'h20 | bank_byte[1-live_bank][AddrClusterWidth],
                                 bank_byte[1-live_bank][AddrRoadWidth] - 8'd8,
                                 8'hA0 | bank_byte[1-live_bank][AddrMinLayers],
                                 bank_byte[1-live_bank][AddrQualLayers] - 8'd1, 8'd60, 8'h77, 8'h77});
    data.delete();
    for (int index = 0; index < 16; index++) data.push_back(8'($urandom));
    shadow_write(coef_address, data);

    // Capture a multi-byte read at its lowest byte
    old = bank_read_values(1 - live_bank, offset_address, 2);
    pin_expect(offset_address, {old[0]}, "offset low byte");
    shadow_write(offset_address, value_bytes(offset_value(1 - live_bank, 1, slope_base) + 'h100, 2));
    pin_expect(offset_address + 1, {old[1]}, "offset high byte from the capture");

    // Increment from the shadow into the live range, wrap at the top and read from the
    // current address
    pin_write(AddrLive - 1, repeat_byte('hFF, 2));
    pin_expect(AddrLive - 2, {8'h00, 8'h00, bank_read_values(live_bank, 0, 2)}, "shadow into live");
    pin_expect('hFFFF, {8'h00, bank_read_value(1 - live_bank, 0)}, "wrap to address 0");
    pin_expect_current({bank_read_value(1 - live_bank, 1)}, "read from the current address");

    // Keep the address after a write of one address byte
    u_i2c.write_address_byte('h12, acked);
    if (!acked) tb_error("address byte not acknowledged");
    pin_expect_current(bank_read_values(1 - live_bank, 2, 1), "address after one address byte");

    // Apply under hit traffic and read the sample back from the live range and the copied
    // shadow
    start_pin_traffic(2);
    apply_xing = current_xing() + 2;
    pin_apply(apply_xing, 1);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    pin_traffic_on = 0;
    live_expect(mask_address, 4, "strip mask end");
    live_expect(offset_address, 4, "offsets");
    live_expect(z_address, 2, "last layer position");
    live_expect(AddrThreshold, 8, "cuts");
    live_expect(coef_address, 16, "coefficient entry");
    shadow_expect(coef_address, 16, "coefficient entry copied");
    pin_expect(AddrBcrPin, {value_bytes('h0FFF, 2), 8'h5A, 8'h03, 8'h00, repeat_byte(0, 5),
                            8'(StatusLive), 8'h01}, "globals after the apply");

    // Write at 400 kHz, read from the current address at 100 kHz and 400 kHz and access with
    // glitches at 1 MHz
    u_i2c.set_speed(400);
    pin_write(AddrCalPin, value_bytes('h44, 1));
    u_i2c.set_speed(100);
    pin_expect_current(value_bytes('h03, 1), "WATCHDOG at 100 kHz");
    u_i2c.set_speed(400);
    pin_expect_current(value_bytes('h00, 1), "SCRUB at 400 kHz");
    u_i2c.set_speed(1000);
    u_i2c.glitch_per_mille = 150;
    shadow_write(AddrRoadWidth, value_bytes(bank_byte[1-live_bank][AddrRoadWidth] + 8'd4, 1));
    shadow_expect(AddrRoadWidth, 1, "road width with glitches");
    u_i2c.glitch_per_mille = 0;

    // Return a stalled read to idle by the timeout, then read normally
    stalled_read_timeout();
    pin_expect(AddrCalPin, value_bytes('h44, 1), "CAL_DELAY after the timeout");

    finish_traffic();
    log_counters_by_pins(CntApplies, 2);
    pin_expect(AddrCounters + 2 * CntI2cTimeouts, value_bytes(i2c_timeouts_made, 2), "I2C_TIMEOUTS");
    $display("tb: %0d bytes read back through the pins", pin_bytes_checked);
  endtask

  // Test: upsets in the voted registers of the I2C target while registers are written and read
  // over the pins at 1 MHz, with hit traffic. Every byte read is compared with the image here and
  // with the model, and every write is read back. One byte costs 3,240 cycles, so the traffic is
  // kept to a few transactions.
  localparam integer I2cUpsetSpacing = 200;

  task automatic test_i2c_upsets();
    int slope_base = NUM_SLOPES / 2 + 1;
    int offset_address = AddrOffset + 2 * (64 * (NUM_LAYERS - 2) + slope_base);

    start_pin_traffic(4);
    fork
      u_upset.inject_i2c(I2cUpsetSpacing);
    join_none

    // Write two shadow offsets and CAL_DELAY, then read them back with the next address
    u_i2c.set_speed(1000);
    shadow_write(offset_address, {value_bytes(offset_value(1 - live_bank, NUM_LAYERS - 2, slope_base) + 16, 2),
                                  value_bytes(offset_value(1 - live_bank, NUM_LAYERS - 2, slope_base + 1) - 16, 2)});
    pin_write(AddrCalPin, value_bytes('h21, 1));
    shadow_expect(offset_address, 4, "offsets");
    pin_expect(AddrCalPin, value_bytes('h21, 1), "CAL_DELAY");
    pin_expect_current(value_bytes(0, 1), "WATCHDOG from the current address");

    u_upset.i2c_stop = 1;
    pin_traffic_on = 0;
    finish_traffic();
    if (counter(CntI2cTimeouts) != 0) tb_error($sformatf("I2C_TIMEOUTS %0d", counter(CntI2cTimeouts)));
    $display("tb: %0d bytes read back through the pins", pin_bytes_checked);
  endtask

  // Test: two voter sweeps dropped in consecutive cycles during end-of-window bursts, which
  // build the sweep credit that lets sweeps follow each other
  task automatic test_sweep_upsets();
    fork
      test_burst();
      u_upset.inject("sweep_upsets", 40, XingCycles * (FirstTrafficXing + 2),
                     XingCycles * (FirstTrafficXing + crossings - 8));
    join
  endtask

  // Flip one bit of every word of the live strip masks, offsets and coefficient sets
  // The scrub is turned off first, so every datapath read of the run meets a single error and
  // nothing rewrites the words or counts them.
  task automatic flip_live_tables();
    int index;
    int code_bit;
    `MSF_DEPOSIT_VOTED(dut.u_config.u_registers.u_scrub, , 1'b0)
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int word = 0; word < MASK_WORDS; word++) begin
        index = (live_bank * NUM_LAYERS + layer) * MASK_WORDS + word;
        code_bit = random_range(0, MaskCodeW - 1);
        dut.u_config.u_tables.mask_even_mem[index][code_bit] =
            ~dut.u_config.u_tables.mask_even_mem[index][code_bit];
        code_bit = random_range(0, MaskCodeW - 1);
        dut.u_config.u_tables.mask_odd_mem[index][code_bit] =
            ~dut.u_config.u_tables.mask_odd_mem[index][code_bit];
      end
      for (int slope = 0; slope < NUM_SLOPES; slope++) begin
        index = (live_bank * NUM_LAYERS + layer) * NUM_SLOPES + slope;
        code_bit = random_range(0, OffsetCodeW - 1);
        dut.u_config.u_tables.offset_mem[index][code_bit] =
            ~dut.u_config.u_tables.offset_mem[index][code_bit];
      end
    end
    for (int mask = 0; mask < NUM_MASKS; mask++) begin
      index = live_bank * NUM_MASKS + mask;
      code_bit = random_range(0, CoefCodeW - 1);
      dut.u_config.u_coef.u_coef_ram.mem[index][code_bit] =
          ~dut.u_config.u_coef.u_coef_ram.mem[index][code_bit];
    end
    $display("tb: scrub off, one bit flipped in every live table word in crossing %0d phase %0d",
             current_xing(), cycle_count % XingCycles);
  endtask

  // Count the live table words that still differ in exactly one bit from the code of their image
  task automatic expect_live_table_errors();
    int words = 0;
    int flipped = 0;
    int index;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int word = 0; word < MASK_WORDS; word++) begin
        index = (live_bank * NUM_LAYERS + layer) * MASK_WORDS + word;
        flipped += int'($countones(MaxCodeW'(dut.u_config.u_tables.mask_even_mem[index]) ^ encode(
            MaxDataW'(mask_data(live_bank, layer, word, 0)), MaskDataW, MaskCheckW)) == 1);
        flipped += int'($countones(MaxCodeW'(dut.u_config.u_tables.mask_odd_mem[index]) ^ encode(
            MaxDataW'(mask_data(live_bank, layer, word, 1)), MaskDataW, MaskCheckW)) == 1);
        words += 2;
      end
      for (int slope = 0; slope < NUM_SLOPES; slope++) begin
        index = (live_bank * NUM_LAYERS + layer) * NUM_SLOPES + slope;
        flipped += int'($countones(MaxCodeW'(dut.u_config.u_tables.offset_mem[index]) ^ encode(
            MaxDataW'(OFFSET_W'(offset_value(live_bank, layer, slope))), OFFSET_W,
            OffsetCheckW)) == 1);
        words++;
      end
    end
    for (int mask = 0; mask < NUM_MASKS; mask++) begin
      index = live_bank * NUM_MASKS + mask;
      flipped += int'($countones(MaxCodeW'(dut.u_config.u_coef.u_coef_ram.mem[index]) ^ encode(
          MaxDataW'(coef_data(live_bank, mask)), CoefDataW, CoefCheckW)) == 1);
      words++;
    end
    $display("tb: %0d of %0d live table words hold a single error at the end of the run", flipped,
             words);
    if (flipped != words) tb_error($sformatf("%0d live table words without their single error",
                                             words - flipped));
  endtask

  // Draw the background at a Poisson mean of 3.5 clusters, so that with the track of about 7
  // clusters in every third crossing the run offers 5.85 clusters per crossing, within the loss
  // target's occupancy of 6 at which the interface specification promises no queue drop.
  localparam real TableBackgroundMean = 3.5;

  // Test: tracks and noise read through live tables that hold a single error in every word
  task automatic test_table_errors(bit occupancy_limit);
    int first_cluster = clusters_sent;
    int count;
    flip_live_tables();
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      if (occupancy_limit) begin
        count = poisson(TableBackgroundMean);
        for (int index = 0; index < count; index++) begin
          send_noise(xing, random_range(0, NUM_LAYERS - 1), MaxJitter, 0);
        end
      end else begin
        random_crossing(xing, 0, 0);
      end
      if (xing % 3 == 0) send_track(xing, NUM_LAYERS / 4, 0, 1);
    end
    $display("tb: %0d clusters offered in %0d crossings, %.2f per crossing",
             clusters_sent - first_cluster, crossings,
             real'(clusters_sent - first_cluster) / real'(crossings));
  endtask

  // Check the ports in reset and during initialization in the register and reset tests
  int reset_cycles = 0;
  bit check_reset_ports = 0;

  always @(posedge clk) begin
    bit [LINK_W-1:0] align_zero;
    align_zero = (LINK_W == 32) ? LINK_W'(32'h3CA505C3) : LINK_W'(16'h30A5);
    reset_cycles = rst ? reset_cycles + 1 : 0;
    if (check_reset_ports && rst && reset_cycles > 1) begin
      if (s_hit_ready != 0) tb_error("hit port ready in reset");
      if (m_link_data != align_zero) tb_error($sformatf("link word %h in reset", m_link_data));
    end
    if (check_reset_ports && !rst && int'(cycle_count) < XingCycles * FirstLiveXing &&
        s_hit_ready != 0) begin
      tb_error($sformatf("hit port ready in initialization cycle %0d", cycle_count));
    end
  end

  // Reset the block and restore the image to the configuration file, which initialization and
  // the backdoor load restore in the block
  task automatic pin_reset(int cycles);
    apply_reset(cycles);
    live_bank = 0;
    last_tag_xing = 0;
    foreach (bank_byte[bank, address]) bank_byte[bank][address] = 8'h00;
    read_config();
  endtask

  // Test: reset alone, then the reset values through the pins
  task automatic test_reset_alone();
    pin_write(AddrCalPin, {8'h33, 8'h02});
    pin_expect(AddrCalPin, {8'h33, 8'h02}, "CAL_DELAY and WATCHDOG before reset");
    wait_xing(current_xing() + 10);
    $display("tb: reset alone in crossing %0d phase %0d", current_xing(), cycle_count % XingCycles);
    pin_reset(random_range(1, 12));
    start_sequence();
    expect_global_resets("global registers after a reset alone");
    live_expect(AddrThreshold, 6, "cuts after reset");
    shadow_expect(AddrThreshold, 6, "cuts after reset");
    finish_traffic();
    log_counters_by_pins();
  endtask

  // Start a probe whose start condition falls at the given time from now, in ns
  task automatic probe_at(real delay_ns, bit ack_expected, string what);
    fork
      begin
        #((delay_ns - u_i2c.t_buf) * 1ns);
        expect_probe(I2cAddress, 0, ack_expected, what);
      end
    join_none
  endtask

  // Test: resets in mid-traffic on every port and accesses around initialization
  // Every reset ends with a hit waiting on port 0 and a fast command in its first cycle, and
  // the second one with an I2C start condition in that cycle.
  localparam real ClockNs = 2.778;
  localparam integer ProbeLeadCycles = 400;

  task automatic test_reset_ports();
    int command_xing;
    bit ok;
    byte_list_t seen;
    real ack_ns;
    first_cycle_hit = 1;

    // Reset with hits in flight, a write held before its second data byte and a
    // calibration pending
    start_pin_traffic(1);
    pin_write(AddrCalPin, value_bytes(4, 1));
    u_i2c.stall_after_byte = 3;
    u_i2c.hold_scl = 1;
    fork
      begin
        u_i2c.write(AddrCalPin, {8'h66, 8'h02}, ok);
        if (ok) tb_error("write across a reset acknowledged");
      end
    join_none
    wait (u_i2c.stalled);
    command_xing = current_xing() + 1;
    send_command(command_xing, random_range(0, 8), CodeCal);
    wait_cycle(XingCycles * (command_xing + 1) + random_range(0, 8));
    pin_traffic_on = 0;
    $display("tb: reset with traffic, a held write and a pending calibration in crossing %0d",
             current_xing());
    pin_reset(random_range(1, 12));
    u_i2c.hold_scl = 0;
    u_i2c.stall_after_byte = -1;
    start_sequence_commands();
    wait (!u_i2c.busy);
    pin_expect(AddrCalPin, {8'h00, 8'h00}, "CAL_DELAY and WATCHDOG after reset in a write");

    // Reset while the target drives SDA in a read, and start a probe in the first cycle
    // after reset
    start_pin_traffic(1);
    u_i2c.stall_after_byte = 3;
    u_i2c.hold_scl = 1;
    fork
      u_i2c.read(AddrId, 2, seen, ok);
    join_none
    wait (u_i2c.stalled);
    wait_cycle(int'(cycle_count) + 100);
    if (!i2c_sda_oe) tb_error("target does not drive bit 7 of ID, a zero");
    pin_traffic_on = 0;
    $display("tb: reset while the target drives SDA in crossing %0d", current_xing());
    pin_reset(2);
    u_i2c.hold_scl = 0;
    u_i2c.stall_after_byte = -1;
    wait (!u_i2c.busy);
    @(negedge clk);
    probe_at(real'(ProbeLeadCycles) * ClockNs + 0.5, 0, "address started in the first cycle after reset");
    #((real'(ProbeLeadCycles) * ClockNs - 1.0) * 1ns);
    start_sequence_commands();
    wait (!u_i2c.busy);

    // Place the address acknowledge of a probe started in reset inside initialization
    ack_ns = u_i2c.t_buf + u_i2c.t_hd_sta + u_i2c.byte_time_ns();
    pin_reset(1);
    fork
      expect_probe(I2cAddress, 0, 0, "address acknowledge due in initialization");
    join_none
    #((ack_ns - 0.5 * XingCycles * FirstLiveXing * 2.778) * 1ns);
    $display("tb: reset ends with an address byte on the bus");
    start_sequence_commands();
    wait (!u_i2c.busy);

    // Run normally
    expect_probe(I2cAddress, 0, 1, "address after initialization");
    expect_global_resets("global registers after the resets");
    start_pin_traffic(1);
    pin_write(AddrCalPin, value_bytes(7, 1));
    pin_expect(AddrCalPin, value_bytes(7, 1), "CAL_DELAY in normal operation");
    pin_traffic_on = 0;
    first_cycle_hit = 0;
    finish_traffic();
    log_counters_by_pins();
  endtask

  // Start a crossing sequence with commands in its first cycles and in initialization
  task automatic start_sequence_commands();
    send_command(0, 0, CodeOrbit);
    release_reset();
    send_command(30, random_range(0, 8), CodeApply);
    send_command(FirstLiveXing - 1, XingCycles - 1, CodeCal);
    send_command(FirstLiveXing, 0, CodeOrbit);
    wait_cycle(1);
    load_globals();
    wait_cycle(XingCycles * FirstLiveXing);
    load_tables();
  endtask

  // Test: an apply with six crossings in flight, a second apply in its drain, and a later
  // apply followed by one inside its copy
  task automatic test_epoch_double();
    int apply_xing;
    int refused;
    start_pin_traffic(1);
    shadow_write(AddrRoadWidth, value_bytes(bank_byte[1-live_bank][AddrRoadWidth] - 8'd16, 1));
    shadow_write(AddrOffset + 2 * (64 * 2 + NUM_SLOPES / 2),
                 value_bytes(offset_value(1 - live_bank, 2, NUM_SLOPES / 2) + 16, 2));
    shadow_expect(AddrRoadWidth, 1, "road width");

    apply_xing = current_xing() + 2;
    pin_apply(apply_xing, 1);
    pin_apply(apply_xing + MaxJitter, 0);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    pin_expect(AddrStatus, {8'(StatusLive | StatusApplyRefused), 8'h01}, "STATUS and EPOCH after a refusal");
    pin_expect(AddrStatus, {8'(StatusLive), 8'h01}, "STATUS read a second time");
    live_expect(AddrRoadWidth, 1, "road width");

    // Apply again after the copy in phase 8, which the configuration unit
    // sees in the next crossing, then once more inside its own copy
    apply_xing = current_xing() + 2;
    refused = counter(CntAppliesRefused);
    pin_apply(apply_xing, 1, XingCycles - 1);
    pin_apply(apply_xing + CommandDelay + FrameDelay, 0);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    if (counter(CntAppliesRefused) != refused + 1) begin
      tb_error($sformatf("APPLIES_REFUSED went from %0d to %0d around an apply inside the copy",
                         refused, counter(CntAppliesRefused)));
    end
    pin_expect(AddrStatus, {8'(StatusApplyRefused), 8'h02},
               "STATUS and EPOCH after an apply in the copy");
    live_expect(AddrRoadWidth, 1, "road width");
    pin_traffic_on = 0;
    finish_traffic();
    log_counters_by_pins();
  endtask

  // Test: two partial updates, each applied, the second epoch holding both
  task automatic test_epoch_partial();
    int apply_xing;
    int slope_base = NUM_SLOPES / 4;
    start_pin_traffic(1);

    // Narrow the road in the first update
    shadow_write(AddrRoadWidth, value_bytes(bank_byte[1-live_bank][AddrRoadWidth] - 8'd16, 1));
    apply_xing = current_xing() + 2;
    pin_apply(apply_xing, 1);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    shadow_expect(AddrRoadWidth, 1, "road width copied");

    // Move offsets of layer 2 and mask strips in the second update
    for (int slope = slope_base; slope < slope_base + 4; slope++) begin
      shadow_write(AddrOffset + 2 * (64 * 2 + slope), value_bytes(offset_value(1 - live_bank, 2, slope) - 24, 2));
    end
    shadow_write(AddrMask + 64 * 1 + 8, {8'hFF, 8'h0F});
    apply_xing = current_xing() + 2;
    pin_apply(apply_xing, 1);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    live_expect(AddrRoadWidth, 1, "first update");
    live_expect(AddrOffset + 2 * (64 * 2 + slope_base), 8, "second update offsets");
    live_expect(AddrMask + 64 * 1 + 8, 2, "second update masks");
    pin_expect(AddrEpoch, value_bytes(2, 1), "EPOCH after two applies");
    pin_traffic_on = 0;
    finish_traffic();
    log_counters_by_pins();
  endtask

  // Test: shadow rewrites while segments are found at full rate, one write held in the drain
  task automatic test_epoch_rewrite();
    int apply_xing;
    int land_xing;
    int slope;
    byte_list_t data;
    bit ok;
    start_pin_traffic(1);

    // Rewrite offsets, cuts, a coefficient entry and masks in the shadow
    for (int round = 0; round < 3; round++) begin
      slope = random_range(0, NUM_SLOPES - 4);
      data.delete();
      for (int index = 0; index < 4; index++) begin
        data = {data, value_bytes(offset_value(1 - live_bank, round + 1, slope + index) + random_range(-8, 8), 2)};
      end
      shadow_write(AddrOffset + 2 * (64 * (round + 1) + slope), data);
      shadow_write(AddrThreshold, value_bytes(bank_byte[1-live_bank][AddrThreshold] + ((round % 2) ? -1 : 1), 1));
    end
    data = bank_read_values(1 - live_bank, AddrCoef + 16 * (NUM_MASKS - 1), 16);
    data[0] = data[0] ^ 8'h40;
    shadow_write(AddrCoef + 16 * (NUM_MASKS - 1), data);
    shadow_write(AddrMask + 64 * (NUM_LAYERS - 2) + 3, {8'h81});
    shadow_write(AddrRoadWidth, value_bytes(bank_byte[1-live_bank][AddrRoadWidth] - 8'd8, 1));
    shadow_expect(AddrThreshold, 6, "cuts before the apply");

    // Apply with a write held so that its data byte lands in the drain
    u_i2c.stall_after_byte = 2;
    u_i2c.hold_scl = 1;
    fork
      u_i2c.write(AddrQualChi2, value_bytes(33, 1), ok);
    join_none
    wait (u_i2c.stalled);
    land_xing = (int'(cycle_count) + int'(u_i2c.byte_time_ns() / 2.778)) / XingCycles;
    apply_xing = land_xing - CommandDelay - 5;
    pin_apply(apply_xing, 1);
    u_i2c.hold_scl = 0;
    u_i2c.stall_after_byte = -1;
    wait (!u_i2c.busy);
    if (!ok) tb_error("write held into the drain not acknowledged");
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    image_write(AddrQualChi2, 33);
    $display("tb: write of QUAL_CHI2 expected in crossing %0d, drain of crossings %0d to %0d", land_xing,
             apply_xing + CommandDelay, apply_xing + CommandDelay + FrameDelay - 1);
    shadow_expect(AddrThreshold, 6, "cuts with the held write");
    live_expect(AddrThreshold, 6, "cuts without the held write");

    // Apply the held write
    apply_xing = current_xing() + 2;
    pin_apply(apply_xing, 1);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    live_expect(AddrThreshold, 6, "cuts with the held write");
    pin_traffic_on = 0;
    finish_traffic();
    log_counters_by_pins();
  endtask

  // Strip pairs

  localparam integer PairBase = 100;
  localparam integer PairApply = 110;
  localparam integer PairSecondApply = 200;
  localparam integer PairResyncCommand = 230;
  localparam integer PairMarginFirst = 130;
  localparam integer PairMarginSecond = 160;
  localparam integer PairSlotsPerLayer = 4;
  localparam integer PairWidthOneFirst = 113;
  localparam integer PairWidthOneLast = 125;

  // Queue a pair whose first strip is the last strip of its layer
  // The cluster runs one strip past the layer, so the front end sends it as one pair.
  function automatic void send_last_pair(int xing, int layer, int release_at);
    if (stimulus_muted) return;
    u_frontend.push_cluster(layer, NUM_STRIPS - 1, NUM_STRIPS, bcid_of(xing), bcr_of(xing),
                            release_at, XingCycles * xing + WindowCycles - 1);
    clusters_sent++;
    if (xing > last_tag_xing) last_tag_xing = xing;
  endfunction

  // Queue pairs that extend an open cluster and pairs split by the cluster width on every layer
  function automatic void pair_shapes(int xing, int release_at, bit all_shapes);
    int strip;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      strip = PairBase + 16 * layer;
      send_cluster(xing, layer, strip, strip, release_at);
      send_cluster(xing, layer, strip + 1, strip + 2, release_at);
      send_cluster(xing, layer, strip + 6, strip + 7, release_at);
      if (!all_shapes) continue;
      send_cluster(xing, layer, strip + 8, strip + 9, release_at);
      send_cluster(xing, layer, strip + 12, strip + 14, release_at);
    end
  endfunction

  // Queue pairs with either strip masked, the configuration masking strips 41 and 52
  function automatic void pair_masks(int xing, int release_at);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (layer % 2 == 0) begin
        send_cluster(xing, layer, 40, 41, release_at);
        send_cluster(xing, layer, 52, 53, release_at);
      end else begin
        send_cluster(xing, layer, 41, 42, release_at);
        send_cluster(xing, layer, 50, 50, release_at);
        send_cluster(xing, layer, 51, 52, release_at);
        send_cluster(xing, layer, 53, 53, release_at);
      end
    end
  endfunction

  // Queue a pair at the last strip of every layer, which makes a segment along the chamber edge
  function automatic void pair_last_strips(int xing, int release_at, bit after_open);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (after_open) send_cluster(xing, layer, NUM_STRIPS - 2, NUM_STRIPS - 2, release_at);
      send_last_pair(xing, layer, release_at);
    end
  endfunction

  // Queue a pair at lateness 6, and a pair and a pair at the last strip at lateness 7
  function automatic void pair_lateness(int xing);
    int port = random_range(0, NUM_PORTS - 1);
    int other = (port + 1) % NUM_PORTS;
    send_cluster(xing, 2 * port, 60, 61,
                 XingCycles * (xing + MaxJitter) + random_range(0, XingCycles - 2));
    send_cluster(xing, 2 * other + 1, 70, 71,
                 XingCycles * (xing + MaxJitter + 1) + random_range(1, XingCycles - 1));
    send_last_pair(xing, 2 * other, XingCycles * (xing + MaxJitter + 1));
  endfunction

  // Queue pairs in the last cycle of a window, one extending an open cluster, and one in the
  // close cycle itself
  function automatic void pair_close(int xing);
    int close_cycle = XingCycles * xing + WindowCycles;
    int port = random_range(0, NUM_PORTS - 1);
    int other = (port + 1) % NUM_PORTS;
    send_cluster(xing, 2 * port + 1, 90, 91, close_cycle - 3);
    send_cluster(xing, 2 * port, 80, 80, close_cycle - 2);
    send_cluster(xing, 2 * port, 81, 82, close_cycle - 1);
    send_cluster(xing, 2 * port + 1, 92, 93, close_cycle);
    send_cluster(xing, 2 * other, 84, 85, close_cycle - 1);
  endfunction

  // Queue pairs of the last crossing of an epoch, sent after the switch, and of the first
  // crossing of the new epoch on the same strips
  function automatic void pair_epoch(int first_xing);
    int strip;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      strip = PairBase + 16 * layer;
      send_cluster(first_xing - 1, layer, strip, strip + 1, XingCycles * (first_xing + 1));
      send_cluster(first_xing - 1, layer, strip + 8, strip + 10, XingCycles * (first_xing + 1));
      send_cluster(first_xing, layer, strip + 2, strip + 3, XingCycles * (first_xing + 1) + 1);
    end
  endfunction

  // Queue pairs around a resync acting at the start of crossing resync
  function automatic void pair_resync(int resync);
    int last_cycle = XingCycles * resync - 1;
    for (int tag = resync - MaxJitter; tag < resync; tag++) begin
      send_cluster(tag, tag % NUM_LAYERS, 20 + 4 * (tag % 8), 21 + 4 * (tag % 8),
                   last_cycle - 8 + (tag - resync + MaxJitter));
    end
    send_cluster(resync - 8, 0, 30, 31, last_cycle);
    send_last_pair(resync - 1, NUM_LAYERS - 1, last_cycle);
    send_cluster(resync - 2, 1, 40, 41, last_cycle + 2);
    send_cluster(resync, NUM_LAYERS - 2, 50, 51, last_cycle + 2);
    send_last_pair(resync, NUM_LAYERS - 1, last_cycle + 3);
  endfunction

  // Fill one port with back-to-back pairs at cluster width 1 while its head marker waits
  // for the other port, which holds its marker of the crossing behind twelve pairs. The
  // second layer keeps a cluster open into the next close cycle, so the close writes a
  // marker and that open cluster in the cycle in which a pair writes two clusters. The
  // burst ends after 13 pairs because a marker written behind a full queue of single-strip
  // clusters cannot reach the merge by its vote deadline.
  function automatic void pair_ready_margin(int xing, int port, int other);
    int start = XingCycles * xing;
    int used[int];
    int close_cycle;
    int layer;
    int tag;
    int strip = 8;
    bit before_close;

    // Hold the other port's marker
    for (int index = 0; index < 12; index++) begin
      send_cluster(xing + index / 8, 2 * other + index % 2, 20 + 4 * index, 21 + 4 * index,
                   start + 51 + index);
    end
    send_cluster(xing, 2 * port, 200, 201, start + 56);

    // Send a pair in every cycle from cycle 65 to 77
    for (int cycle = 65; cycle <= 77; cycle++) begin
      close_cycle = WindowCycles + XingCycles * ((cycle - WindowCycles + 4) / XingCycles);
      before_close = close_cycle >= cycle && close_cycle - cycle <= 4 && close_cycle > WindowCycles;
      if (before_close && close_cycle - cycle == 4) begin
        layer = 2 * port + 1;
        tag = xing + (close_cycle - WindowCycles) / XingCycles;
      end else begin
        layer = 2 * port + ((before_close || cycle % 2 == 0) ? 0 : 1);
        tag = (start + cycle) / XingCycles;
        while (used.exists(2 * tag + layer % 2) && used[2*tag+layer%2] >= PairSlotsPerLayer) tag--;
      end
      if (!used.exists(2 * tag + layer % 2)) used[2*tag+layer%2] = 0;
      used[2*tag+layer%2]++;
      send_cluster(tag, layer, strip, strip + 1, start + cycle);
      strip = (strip + 4 > NUM_STRIPS - 16) ? 8 : strip + 4;
    end
  endfunction

  // Test: pairs at every cluster rule, masked, at the last strip, late, at a close, across an
  // epoch switch and a resync, and at the ready margin
  // The width-1 cases after the first apply and the tracks of their crossings form a run of
  // their own (width_one_run), and the other run leaves them out. Both runs keep every deposit,
  // apply and resync, so each crossing has the configuration it has in the whole test.
  task automatic test_pairs(bit width_one_run);
    bit width_one_part;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);

      // Send only the part of this run
      width_one_part = xing inside {[PairWidthOneFirst : PairWidthOneLast]};
      stimulus_muted = width_one_part != width_one_run;

      case (xing)
        68: pair_shapes(xing, XingCycles * xing + 2, 1);
        72: pair_masks(xing, XingCycles * xing + 1);
        76: pair_last_strips(xing, XingCycles * (xing + 2), 0);
        78: pair_last_strips(xing, XingCycles * (xing + 1) + 2, 1);
        80, 84, 216: pair_lateness(xing);
        90, 94, 124: pair_close(xing);

        // Switch to cluster width 1 and mask a strip of the epoch test in the new bank
        100: begin
          deposit_byte(1, AddrClusterWidth, 1);
          deposit_byte(1, AddrMask + (PairBase + 2) / 8,
                       int'(bank_byte[1][AddrMask+(PairBase+2)/8]) | 1 << ((PairBase + 2) % 8));
        end
        PairApply, PairSecondApply: begin
          send_command(xing, random_range(0, 8), CodeApply);
          $display("tb: apply in crossing %0d", xing);
        end
        PairApply + 1: pair_epoch(PairApply + CommandDelay);
        118: pair_shapes(xing, XingCycles * xing + 2, 0);
        120: pair_masks(xing, XingCycles * xing + 1);
        122: pair_last_strips(xing, XingCycles * (xing + 1), 1);

        // Fill the ports at cluster width 1
        PairMarginFirst - 1: pair_ready_margin(PairMarginFirst, 0, 1);
        PairMarginSecond - 1: pair_ready_margin(PairMarginSecond, NUM_PORTS - 1, 0);
        PairMarginFirst + 6, PairMarginSecond + 6: begin
          for (int port = 0; port < NUM_PORTS; port++) u_frontend.longest_stall[port] = 0;
        end
        PairMarginFirst + 13, PairMarginSecond + 13: if (!width_one_run) begin
          $display("tb: ready margin at width 1, port stalls %0d and %0d cycles",
                   u_frontend.longest_stall[0], u_frontend.longest_stall[NUM_PORTS-1]);
          if (u_frontend.longest_stall[(xing == PairMarginFirst + 13) ? 0 : NUM_PORTS - 1] == 0) begin
            tb_error($sformatf("ready never fell under pairs at width 1 near crossing %0d",
                               xing - 13));
          end
        end

        // Switch to cluster width 2
        190: deposit_byte(0, AddrClusterWidth, 2);
        206: pair_shapes(xing, XingCycles * xing + 2, 1);
        210: pair_last_strips(xing, XingCycles * (xing + 1), 1);
        214: pair_masks(xing, XingCycles * xing + 1);

        // Resync with pairs in flight
        PairResyncCommand: begin
          send_command(xing, random_range(0, 8), CodeResync);
          $display("tb: resync in crossing %0d acts in crossing %0d", xing, xing + CommandDelay);
        end
        PairResyncCommand + 1: pair_resync(PairResyncCommand + CommandDelay);
        PairResyncCommand + 6: pair_shapes(xing, XingCycles * xing + 2, 1);
        default: ;
      endcase

      // Add tracks away from the directed crossings
      if (xing % 4 == 1 && !(xing inside {[PairMarginFirst - 4 : PairMarginFirst + 14],
                                          [PairMarginSecond - 4 : PairMarginSecond + 14],
                                          [PairResyncCommand - 2 : PairResyncCommand + 4]})) begin
        send_track(xing, NUM_LAYERS / 4, 0, 1);
      end
    end
    stimulus_muted = 0;
  endtask

  // Hit-buffer overflow

  // Strips of the cluster that a cell track leaves on one layer, as send_cell_track places it
  function automatic bit cell_cluster(int layer, int slope_bin, int bin, int bin_offset,
                                      output int first_strip, output int last_strip);
    int position = offset_table[layer][slope_bin] + 32 * bin + bin_offset;
    position = position - (((position % 4) + 4) % 4);
    if (position < 8 || position > 8 * (NUM_STRIPS - 2)) return 0;
    first_strip = (position % 8 == 0) ? position / 8 : (position - 4) / 8;
    last_strip  = (position % 8 == 0) ? position / 8 : (position + 4) / 8;
    return 1;
  endfunction

  // Queue more copies of a cell track's cluster on one layer, a second centroid three strips
  // away taking the last copies
  function automatic void send_cell_copies(int xing, int layer, int slope_bin, int bin,
                                           int bin_offset, int copies, int far_copies,
                                           int release_at);
    int first_strip;
    int last_strip;
    int shift;
    if (!cell_cluster(layer, slope_bin, bin, bin_offset, first_strip, last_strip)) return;
    shift = (last_strip + 4 < NUM_STRIPS) ? 3 : -4;
    for (int copy = 0; copy < copies; copy++) begin
      if (copy < copies - far_copies) send_cluster(xing, layer, first_strip, last_strip, release_at);
      else send_cluster(xing, layer, first_strip + shift, last_strip + shift, release_at);
    end
  endfunction

  // Test: clusters beyond the hit-buffer slots of a layer
  // Every overflowing layer holds centroids with more copies than it drops, so the kept
  // clusters show the fitter the same centroids whichever copies overflow. One crossing in six
  // overflows, because the copies take one vote cycle each and the small build's 13 copies
  // already fill more than one crossing of vote cycles.
  localparam integer HitbufSpacing = 6;

  task automatic test_hitbuf_overflow();
    int slope_bin;
    int bin;
    int bin_offset;
    int layer;
    int other;
    int release_at;
    int overflows = 0;
    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      slope_bin = random_range(0, NUM_SLOPES - 1);
      bin = inner_bin(slope_bin);
      bin_offset = random_range(4, 28);
      layer = random_range(0, NUM_LAYERS - 1);
      release_at = XingCycles * (xing + random_range(0, 2));
      if (xing % HitbufSpacing != 0) continue;
      case ((xing / HitbufSpacing) % 3)
        // Overflow one layer with one centroid
        0: begin
          send_cell_track(xing, slope_bin, bin, bin_offset, release_at, 1);
          send_cell_copies(xing, layer, slope_bin, bin, bin_offset, HB_SLOTS + random_range(0, 2), 0,
                           release_at);
          overflows++;
        end

        // Overflow two layers of two ports, one of them with two centroids
        1: begin
          other = (layer + 2) % NUM_LAYERS;
          send_cell_track(xing, slope_bin, bin, bin_offset, release_at, 1);
          send_cell_copies(xing, layer, slope_bin, bin, bin_offset, HB_SLOTS + 1, 3, release_at);
          send_cell_copies(xing, other, slope_bin, bin, bin_offset, HB_SLOTS, 0, release_at);
          overflows += 2;
        end

        // Fill one layer exactly for the next crossing while this crossing overflows it, the
        // two crossings interleaved on the port
        2: begin
          send_cell_track(xing, slope_bin, bin, bin_offset, XingCycles * xing, 1);
          send_cell_track(xing + 1, slope_bin, bin, bin_offset, XingCycles * (xing + 1), 1);
          for (int copy = 0; copy < HB_SLOTS; copy++) begin
            send_cell_copies(xing, layer, slope_bin, bin, bin_offset, 1, 0,
                             XingCycles * (xing + 1) + 2 * copy + 1);
            if (copy < HB_SLOTS - 1) begin
              send_cell_copies(xing + 1, layer, slope_bin, bin, bin_offset, 1, 0,
                               XingCycles * (xing + 1) + 2 * copy);
            end
          end
          overflows++;
        end
        default: ;
      endcase
    end
    finish_traffic();
    $display("tb: %0d layers overflowed, HITBUF_OVERFLOWS %0d", overflows,
             counter(CntHitbufOverflows));
    if (counter(CntHitbufOverflows) < overflows) begin
      tb_error($sformatf("HITBUF_OVERFLOWS %0d below the %0d layers overflowed",
                         counter(CntHitbufOverflows), overflows));
    end
  endtask

  // Apply with six crossings in flight

  localparam integer FlightTracks = MaxJitter;

  // The large build sends the test's tracks as single strips, spreads the repeats over every
  // other crossing and draws its background at the loss target's occupancy. With eight layers
  // the wider traffic offered more clusters than one vote a cycle can take by the deadlines.
  localparam bit FlightLoadLimit = NUM_LAYERS == 8;
  localparam real FlightMean = 6.0;

  // Clusters that the test itself sends in a crossing, which the background leaves out
  int flight_reserved[int];

  // Cells of the tracks sent around one epoch switch
  int flight_slope[FlightTracks];
  int flight_bin[FlightTracks];
  int flight_offset[FlightTracks];

  // Pick the cells of one switch and load the new bank: cluster width 1 or 3, the first
  // strip of every odd-layer cluster masked or unmasked, and layer 0 one bin over or back
  task automatic load_flight_bank(int bank, bit narrow);
    int first_strip;
    int last_strip;
    int address;
    for (int track = 0; track < FlightTracks; track++) begin
      flight_slope[track] = random_range(0, NUM_SLOPES - 1);
      flight_bin[track] = inner_bin(flight_slope[track]);
      flight_offset[track] = FlightLoadLimit ? random_range(8, 28) : random_range(4, 28);
    end
    deposit_byte(bank, AddrClusterWidth, narrow ? 1 : 3);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int word = 0; word < NUM_STRIPS / 8; word++) begin
        address = AddrMask + 64 * layer + word;
        if (bank_byte[bank][address] != 0) deposit_byte(bank, address, 0);
      end
    end
    if (narrow) begin
      for (int track = 0; track < FlightTracks; track++) begin
        for (int layer = 1; layer < NUM_LAYERS; layer += 2) begin
          if (!cell_cluster(layer, flight_slope[track], flight_bin[track], flight_offset[track],
                            first_strip, last_strip)) begin
            continue;
          end
          address = AddrMask + 64 * layer + first_strip / 8;
          deposit_byte(bank, address, int'(bank_byte[bank][address]) | 1 << (first_strip % 8));
        end
      end
    end
    for (int slope = 0; slope < NUM_SLOPES; slope++) begin
      deposit_offset(bank, 0, slope, offset_table[0][slope] + (narrow ? 32 : 0));
    end
    $display("tb: bank %0d loaded for a switch with crossings in flight", bank);
  endtask

  // Queue a track of an old crossing whose odd layers arrive after phase 1 of the first
  // crossing of the new epoch, each at the lateness of its crossing
  function automatic void send_flight_track(int xing, int first_xing, int track);
    int first_strip;
    int last_strip;
    int release_at;
    int mask = 0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (!cell_cluster(layer, flight_slope[track], flight_bin[track], flight_offset[track],
                        first_strip, last_strip)) begin
        continue;
      end
      mask |= 1 << layer;
      if (FlightLoadLimit) last_strip = first_strip;
      if (layer % 2 == 0) release_at = XingCycles * xing + random_range(0, XingCycles - 1);
      else release_at = XingCycles * first_xing + 2 + random_range(0, 2);
      send_cluster(xing, layer, first_strip, last_strip, release_at);
    end
    $fdisplay(log_fd, "T %0d %0d %.6f %0h", xing, 32 * flight_bin[track] + flight_offset[track],
              slope_centre(flight_slope[track]), mask);
    tracks_sent++;
  endfunction

  // Repeat one cell in the new epoch with at most one cluster per layer at width 1
  // Odd layers keep their whole cell cluster, whose first strip the narrow bank masks.
  function automatic void send_flight_repeat(int xing, int track);
    int first_strip;
    int last_strip;
    int release_at = XingCycles * xing + random_range(0, 8);
    int mask = 0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (!cell_cluster(layer, flight_slope[track], flight_bin[track], flight_offset[track],
                        first_strip, last_strip)) begin
        continue;
      end
      mask |= 1 << layer;
      if (layer % 2 == 0) last_strip = first_strip;
      send_cluster(xing, layer, first_strip, last_strip, release_at);
    end
    $fdisplay(log_fd, "T %0d %0d %.6f %0h", xing, 32 * flight_bin[track] + flight_offset[track],
              slope_centre(flight_slope[track]), mask);
    tracks_sent++;
  endfunction

  // Draw a Poisson cluster count per crossing, less the test's own clusters, as single strips
  task automatic flight_traffic(int generation);
    int xing = current_xing() + 2;
    int count;
    while (pin_traffic_on && generation == traffic_generation) begin
      wait_xing(xing);
      count = poisson(FlightMean);
      if (flight_reserved.exists(xing)) count -= flight_reserved[xing];
      if (count >= NUM_LAYERS && chance(500)) begin
        send_track(xing, 0, 0, 1, 1);
        count -= NUM_LAYERS;
      end
      for (int index = 0; index < count; index++) begin
        send_noise_strip(xing, random_range(0, NUM_LAYERS - 1));
      end
      xing++;
    end
  endtask

  // Queue a single-strip noise cluster inside the window
  function automatic void send_noise_strip(int xing, int layer);
    int strip = random_range(0, NUM_STRIPS - 1);
    send_cluster(xing, layer, strip, strip, release_cycle(xing, random_range(0, MaxJitter), 1, 1));
  endfunction

  // Switch the epoch with tracks of all six older crossings still arriving, refuse a second
  // apply in the drain, and send hits at the late edge and one past it across the switch
  task automatic switch_in_flight(int apply_xing, int refused_xing, bit narrow);
    int first_xing = apply_xing + CommandDelay;
    int last_repeat = FlightLoadLimit ? first_xing + 2 * (FlightTracks - 1) : first_xing + 1;
    int last_xing = (refused_xing > last_repeat) ? refused_xing : last_repeat;
    int shadow = 1 - live_bank;
    int port;
    wait_xing(apply_xing - 12);
    load_flight_bank(shadow, narrow);

    // Reserve the crossings of the tracks and repeats
    if (FlightLoadLimit) begin
      for (int track = 0; track < FlightTracks; track++) begin
        flight_reserved[first_xing-FlightTracks+track] = NUM_LAYERS;
        flight_reserved[first_xing+2*track] = NUM_LAYERS;
      end
    end
    for (int xing = apply_xing - 11; xing <= last_xing; xing++) begin
      wait_xing(xing);
      if (xing == apply_xing) pin_apply(xing, 1);
      if (xing == refused_xing) pin_apply(xing, 0);
      if (xing >= first_xing - FlightTracks && xing < first_xing) begin
        send_flight_track(xing, first_xing, first_xing - xing - 1);
      end

      // Send the same cells in the first crossings of the new epoch
      if (FlightLoadLimit) begin
        if (xing >= first_xing && xing <= last_repeat && (xing - first_xing) % 2 == 0) begin
          send_flight_repeat(xing, (xing - first_xing) / 2);
        end
      end else if (xing == first_xing || xing == first_xing + 1) begin
        for (int track = xing - first_xing; track < FlightTracks; track += 2) begin
          send_cell_track(xing, flight_slope[track], flight_bin[track], flight_offset[track],
                          XingCycles * xing + random_range(0, 8), 1);
        end
      end

      // Send one hit at lateness 6 in the last cycle of the first crossing and one at lateness 7
      if (xing == first_xing) begin
        port = random_range(0, NUM_PORTS - 1);
        send_cluster(xing - MaxJitter, 2 * port, 30, 30, XingCycles * xing + XingCycles - 1);
        send_cluster(xing - MaxJitter - 1, 2 * ((port + 1) % NUM_PORTS) + 1, 34, 34,
                     XingCycles * xing + 3);
      end
      if (!FlightLoadLimit && xing % 3 == 0) send_track(xing, NUM_LAYERS / 4, 0, 1);
    end
  endtask

  // Test: two epoch switches with six crossings in flight, each followed by a refused apply
  // in its drain, the second one late in the drain
  task automatic test_epoch_in_flight();
    int apply_xing = FirstTrafficXing + 40;
    if (FlightLoadLimit) begin
      pin_traffic_on = 1;
      traffic_generation++;
      fork
        flight_traffic(traffic_generation);
      join_none
    end else begin
      start_pin_traffic(4);
    end
    switch_in_flight(apply_xing, apply_xing + CommandDelay + 1, 1);
    apply_xing += CommandDelay + FrameDelay + CopyXings + 20;
    switch_in_flight(apply_xing, apply_xing + CommandDelay + FrameDelay - 2, 0);
    wait_xing(apply_xing + CommandDelay + FrameDelay + CopyXings + 1);
    pin_traffic_on = 0;
    pin_expect(AddrStatus, {8'(live_bank | StatusApplyRefused), 8'h02},
               "STATUS and EPOCH after two refusals");
    if (counter(CntApplies) != 2 || counter(CntAppliesRefused) != 2) begin
      tb_error($sformatf("APPLIES %0d and APPLIES_REFUSED %0d, expected 2 and 2",
                         counter(CntApplies), counter(CntAppliesRefused)));
    end
    finish_traffic();
  endtask

  // Queue budget

  // A case runs from crossing n - 1 to n + 6, and its deadlines and frames end by n + 20
  localparam integer QueueCaseSpacing = 24;
  localparam integer QueueLateness = MaxJitter;

  // Late cluster of each port under test, its crossing and the lateness seen on the port
  int queue_case_xing = -1;
  int queue_late_strip[NUM_PORTS];
  int queue_late_bcid[NUM_PORTS];
  int queue_late_seen[NUM_PORTS];

  // Watch the ports for the late cluster of each port under test
  always @(posedge clk) begin
    bit taken;
    bit match;
    if (!rst && queue_case_xing >= 0) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        taken = s_hit_valid[port] && s_hit_ready[port] && !s_hit_layer[port];
        match = int'(s_hit_strip[port*STRIP_W+:STRIP_W]) == queue_late_strip[port] &&
            int'(s_hit_bcid[port*12+:12]) == queue_late_bcid[port];
        if (taken && match && queue_late_seen[port] < 0)
          queue_late_seen[port] = int'(cycle_count) / XingCycles - queue_case_xing;
      end
    end
  end

  // Queue a run of single-strip clusters on one port, each tagged with the crossing of its
  // release, from cycle first to cycle last of crossing xing, one in every step cycles
  // From cycle one_layer_from the run sends every other cycle on the port's second layer only,
  // so that it never closes the late cluster open on the first layer and stays within the
  // hit-buffer slots of that layer.
  function automatic void queue_run(int xing, int port, int first, int last, int step,
                                    int one_layer_from);
    int strip = 3 + 11 * port;
    int layer;
    int count = 0;
    for (int cycle = first; cycle <= last; cycle += step) begin
      if (cycle >= one_layer_from && (cycle - one_layer_from) % 2 == 1) continue;
      layer = (cycle >= one_layer_from || count % 2 == 1) ? 2 * port + 1 : 2 * port;
      send_cluster(xing + cycle / XingCycles, layer, strip, strip, XingCycles * xing + cycle);
      strip = (strip + 7 > NUM_STRIPS - 4) ? 3 + (strip + 7) % 5 : strip + 7;
      count++;
    end
  endfunction

  // Send a track through one cell in crossing xing, with the first-layer cluster of each port in
  // late_ports released at late_release cycles into the crossing and every other cluster at once
  task automatic queue_track(int xing, int late_ports, int late_release);
    int slope_bin = random_range(0, NUM_SLOPES - 1);
    int bin = inner_bin(slope_bin);
    int bin_offset = random_range(4, 28);
    int first_strip;
    int last_strip;
    int mask = 0;
    int port;
    bit late;
    queue_case_xing = xing;
    for (int index = 0; index < NUM_PORTS; index++) begin
      queue_late_strip[index] = -1;
      queue_late_seen[index]  = -1;
    end
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (!cell_cluster(layer, slope_bin, bin, bin_offset, first_strip, last_strip)) continue;
      mask |= 1 << layer;
      port = layer / 2;
      late = late_ports[port] && layer % 2 == 0;
      if (late) begin
        queue_late_strip[port] = first_strip;
        queue_late_bcid[port]  = bcid_of(xing);
      end
      send_cluster(xing, layer, first_strip, last_strip,
                   XingCycles * xing + (late ? late_release : 1 + layer % 4));
    end
    if (stimulus_muted) return;
    $fdisplay(log_fd, "T %0d %0d %.6f %0h", xing, 32 * bin + bin_offset, slope_centre(slope_bin),
              mask);
    tracks_sent++;
  endtask

  // Check that every late cluster of a case went at lateness 6, and report what the case dropped
  task automatic queue_case_check(string name, int late_ports);
    int drops = counter(CntQueueDrops);
    int forced = counter(CntForcedCloses);
    wait_xing(queue_case_xing + QueueLateness + 2);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!late_ports[port]) continue;
      if (queue_late_seen[port] != QueueLateness) begin
        tb_error($sformatf(
                 "%s: late cluster of crossing %0d on port %0d seen at lateness %0d",
                 name,
                 queue_case_xing,
                 port,
                 queue_late_seen[port]
                 ));
      end
    end
    $display("tb: %s case of crossing %0d sent, longest port stalls %0d %0d", name,
             queue_case_xing, u_frontend.longest_stall[0], u_frontend.longest_stall[NUM_PORTS-1]);
    wait_xing(queue_case_xing + QueueCaseSpacing - 2);
    $display("tb: %s case of crossing %0d: %0d queue drops, %0d forced closes", name,
             queue_case_xing, counter(CntQueueDrops) - drops, counter(CntForcedCloses) - forced);
  endtask

  // One port holds the last cluster of crossing n behind a run of later clusters while every
  // other port sends later clusters too. The run fills the port for run_cycles cycles up to
  // cycle 53, and the late cluster is released at late_release (cycle 54 to 62 is lateness 6).
  task automatic queue_one_port(string name, int xing, int port, int run_cycles, int late_release,
                                bit to_window_end);
    int other_step = (NUM_PORTS > 2) ? 3 : 1;
    int run_first = QueueLateness * XingCycles - run_cycles;
    int run_last = to_window_end ? WindowCycles - 1 : QueueLateness * XingCycles - 1;
    wait_xing(xing);
    queue_track(xing, 1 << port, late_release);
    queue_run(xing, port, run_first, run_last, 1, QueueLateness * XingCycles);
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (other == port) continue;
      queue_run(xing, other, run_first, WindowCycles - 1, other_step, WindowCycles);
    end
    for (int index = 0; index < NUM_PORTS; index++) u_frontend.longest_stall[index] = 0;
    queue_case_check(name, 1 << port);
  endtask

  // Every port holds the last cluster of crossing n, each behind a run of run_cycles later
  // clusters that ends at cycle 53
  task automatic queue_every_port(string name, int xing, int run_cycles);
    int run_first = QueueLateness * XingCycles - run_cycles;
    wait_xing(xing);
    queue_track(xing, (1 << NUM_PORTS) - 1, WindowCycles - 2);
    for (int port = 0; port < NUM_PORTS; port++) begin
      queue_run(xing, port, run_first, QueueLateness * XingCycles - 1, 1, WindowCycles);
    end
    for (int index = 0; index < NUM_PORTS; index++) u_frontend.longest_stall[index] = 0;
    queue_case_check(name, (1 << NUM_PORTS) - 1);
  endtask

  // Test: late clusters behind later traffic within the close budget
  // The runs are sized from the merge's share of one pop a cycle, counting every cluster and
  // close marker that a port writes ahead of its late cluster, to stay inside the close budget of
  // the design: with every port late, fewer entries per port than its share of the pops up to
  // cycle 87, and with one port late, fewer than the 20 pops of a port served alone.
  task automatic test_queue_budget();
    int xing = FirstTrafficXing + 4;
    int every_run = (NUM_PORTS > 2) ? 5 : 20;
    int one_run = (NUM_PORTS > 2) ? 20 : 36;
    queue_every_port("queue_budget every port", xing, every_run);
    xing += QueueCaseSpacing;
    queue_one_port("queue_budget port 0", xing, 0, one_run, WindowCycles - 2, 0);
    xing += QueueCaseSpacing;
    queue_one_port("queue_budget last port", xing, NUM_PORTS - 1, one_run, WindowCycles - 2, 0);
    wait_xing(xing + QueueCaseSpacing);
    expect_zero(CntLate, "LATE_HITS");
    expect_zero(CntQueueDrops, "QUEUE_DROPS");
    expect_zero(CntForcedCloses, "FORCED_CLOSES");
    expect_zero(CntHitbufOverflows, "HITBUF_OVERFLOWS");
  endtask

  // Test: late clusters behind more later traffic than the close budget covers
  // In the first two cases the port sends a cluster in every cycle until ready falls and stays
  // at the limit, and the last cluster of crossing n is offered from cycle 54, the first cycle
  // of lateness 6, so it is taken at the first ready cycle with the queue at the limit. Every
  // other port sends a later cluster in every third cycle (every cycle in the small build). In
  // the third case every port is late behind a run longer than its share of the pops. No
  // accepted cluster may be dropped. The first two cases form one run (one_port_run) and the third
  // another, each case in its own crossing.
  task automatic test_queue_limit(bit one_port_run);
    int xing = FirstTrafficXing + 4;
    int run = (NUM_PORTS > 2) ? 36 : 45;
    int every_run = (NUM_PORTS > 2) ? 9 : 30;
    if (one_port_run) begin
      queue_one_port("queue_limit port 0", xing, 0, run, QueueLateness * XingCycles, 1);
      if (u_frontend.longest_stall[0] == 0) tb_error("queue_limit: ready never fell on port 0");
      xing += QueueCaseSpacing;
      queue_one_port("queue_limit last port", xing, NUM_PORTS - 1, run,
                     QueueLateness * XingCycles, 1);
      if (u_frontend.longest_stall[NUM_PORTS-1] == 0)
        tb_error("queue_limit: ready never fell on the last port");
      xing += QueueCaseSpacing;
    end else begin
      // Draw the cells of the first two cases without sending them, so the third keeps its cell
      stimulus_muted = 1;
      repeat (2) queue_track(xing, 1, 0);
      stimulus_muted = 0;
      xing += 2 * QueueCaseSpacing;
      queue_every_port("queue_limit every port", xing, every_run);
    end
    wait_xing(xing + QueueCaseSpacing);
    expect_zero(CntLate, "LATE_HITS");
    expect_zero(CntQueueDrops, "QUEUE_DROPS");
    expect_zero(CntForcedCloses, "FORCED_CLOSES");
    expect_zero(CntHitbufOverflows, "HITBUF_OVERFLOWS");
  endtask

  // Read one counter
  function automatic int counter(int index);
    return int'(dut.counters[16*index+:16]);
  endfunction

  // Fail on a nonzero loss counter
  function automatic void expect_zero(int index, string name);
    if (counter(index) != 0) tb_error($sformatf("%s is %0d", name, counter(index)));
  endfunction

  // Fail on any vote correction in a run without upsets
  localparam integer CntVoteMismatch = 9;
  localparam integer CntVotesTimer = 20;
  localparam integer CntVotesCounters = 30;

  function automatic void expect_no_votes();
    expect_zero(CntVoteMismatch, "VOTE_MISMATCH");
    for (int index = CntVotesTimer; index <= CntVotesCounters; index++) begin
      expect_zero(index, $sformatf("vote counter %0d", index));
    end
  endfunction

  // Release reset and start a new crossing sequence
  task automatic release_reset();
    @(negedge clk);
    rst = 1'b0;
    $fdisplay(log_fd, "R");
    $display("tb: reset released");
  endtask

  // Assert reset for a few cycles and drop all stimulus
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    u_frontend.flush();
    u_fcmd.flush();
    command_sent.delete();
    repeat (cycles) @(negedge clk);
    if (first_cycle_hit) u_frontend.push_cluster(0, 5, 5, 0, 0, 0);
  endtask

  // Run initialization and load the configuration
  task automatic start_sequence();
    release_reset();
    wait_cycle(1);
    load_globals();
    wait_cycle(XingCycles * FirstLiveXing);
    load_tables();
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
    wait_xing(
        ((last_tag_xing > current_xing()) ? last_tag_xing : current_xing()) + MaxJitter + FrameDelay + 3);
  endtask

  // Write the counters and end the run
  task automatic end_run();
    if (!counters_by_pins) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        $fdisplay(log_fd, "N %0h %0h", index, counter(index));
      end
      $fdisplay(log_fd, "N %0h %0h", CntPairsAtLastStrip, counter(CntPairsAtLastStrip));
    end
    $fclose(log_fd);
    $display("tb: %0d tracks, %0d clusters, %0d data frames, %0d idle, %0d segments", tracks_sent,
             clusters_sent, u_receiver.data_frames, u_receiver.idle_frames,
             u_receiver.segments_seen);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("tb: port %0d took %0d transfers, %0d strips, %0d pairs, longest stall %0d cycles",
               port, u_frontend.transfers[port], u_frontend.strips_sent[port],
               u_frontend.pairs_sent[port], u_frontend.longest_stall[port]);
    end
    if (error_count == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, error_count);
      $fflush();
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    // Read plusargs
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("config=%s", config_path)) $fatal(1, "+config=FILE missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log=FILE missing");
    case (test_name)
      "loss": crossings = 4000;
      "efficiency": crossings = 2000;
      "flood": crossings = 300;
      "orbit_wrap": crossings = 400;
      "reset_mid": crossings = 200;
      "epoch": crossings = 430;
      "bcr_move", "orbit", "calibration", "epoch_resync", "watchdog_burst": crossings = 420;
      "watchdog_stall", "watchdog_close", "watchdog_close_late", "watchdog_close_slot":
      crossings = 300;
      "resync": crossings = 600;
      "upsets", "accumulator_upsets", "dr5_upsets": crossings = 2500;
      "marker_upsets": crossings = 300;
      "pairs", "pairs_width_one": crossings = 190;
      "hitbuf_overflow": crossings = 120;
      "table_errors", "table_errors_occupancy": crossings = 300;
      "queue_budget": crossings = 4 * QueueCaseSpacing;
      "queue_limit", "queue_limit_every_port": crossings = 4 * QueueCaseSpacing;
      default: crossings = 800;
    endcase
    void'($value$plusargs("crossings=%d", crossings));
    void'($urandom(seed));
    $display("tb: test %s seed %0d, %0d crossings, %0d layers", test_name, seed, crossings,
             NUM_LAYERS);

    // Clear the configuration image and tallies
    foreach (bank_byte[bank, address]) bank_byte[bank][address] = 8'h00;
    foreach (global_byte[address]) begin
      global_byte[address]   = 8'h00;
      global_listed[address] = 0;
    end
    foreach (counter_seen[index]) begin
      counter_seen[index] = 0;
      counter_reports[index] = 0;
    end
    tracks_sent = 0;
    clusters_sent = 0;
    first_cycle_hit = 0;

    crc16_self_test();
    read_config();
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open log %s", log_path);

    // Write the check options
    case (test_name)
      "flood": $fdisplay(log_fd, "C noframes");
      "efficiency": begin
        $fdisplay(log_fd, "C efficiency");
        $fdisplay(log_fd, "C fit");
      end
      "regs", "reset_alone": ;
      default: $fdisplay(log_fd, "C fit");
    endcase

    // Start from reset
    check_reset_ports = test_name inside {"regs", "reset_alone", "reset_ports", "epoch_double",
                                          "epoch_partial", "epoch_rewrite"};
    first_cycle_hit = (test_name == "reset_mid");
    last_tag_xing   = 0;
    apply_reset(8);
    if (test_name == "fcmd") commands_around_initialization();
    start_sequence();

    // Run each test in a fork of its own, because Verilator then compiles the stimulus that it
    // inlines into each test as a separate function instead of one coroutine that takes the C++
    // compiler most of an hour.
    case (test_name)
      "random": begin
        fork test_random(); join
        expect_no_votes();
      end
      "same_cell": fork test_same_cell(); join
      "lateness": fork test_lateness(); join
      "saturation": fork test_saturation(); join
      "orbit_wrap": fork test_orbit_wrap(); join
      "burst": fork test_burst(); join
      "flood": fork test_flood(); join
      "bin_edge": fork test_bin_edge(); join
      "loss": fork test_loss(); join
      "efficiency": fork test_efficiency(); join
      "epoch": fork test_epoch(); join
      "regs": fork test_regs(); join
      "reset_alone": fork test_reset_alone(); join
      "reset_ports": fork test_reset_ports(); join
      "epoch_double": fork test_epoch_double(); join
      "epoch_partial": fork test_epoch_partial(); join
      "epoch_rewrite": fork test_epoch_rewrite(); join
      "fcmd": fork test_fcmd(); join
      "bcr_move": fork test_bcr_move(); join
      "orbit": fork test_orbit(); join
      "resync": fork test_resync(); join
      "watchdog_burst": fork test_watchdog_burst(); join
      "watchdog_stall": fork test_watchdog_stall(); join
      "watchdog_close", "watchdog_close_late", "watchdog_close_slot": fork test_watchdog_close(); join
      "calibration": fork test_calibration(); join
      "epoch_resync": fork test_epoch_resync(); join
      "marker_upsets": fork test_marker_upsets(); join
      "sweep_upsets": fork test_sweep_upsets(); join
      "i2c_upsets": fork test_i2c_upsets(); join
      "pairs": fork test_pairs(0); join
      "pairs_width_one": fork test_pairs(1); join
      "hitbuf_overflow": fork test_hitbuf_overflow(); join
      "epoch_in_flight": fork test_epoch_in_flight(); join
      "table_errors", "table_errors_occupancy": begin
        fork test_table_errors(test_name == "table_errors_occupancy"); join
        expect_no_votes();
        expect_zero(CntEccCorrected, "ECC_CORRECTED");
        expect_zero(CntEccUncorrectable, "ECC_UNCORRECTABLE");
      end
      "queue_budget": fork test_queue_budget(); join
      "queue_limit": fork test_queue_limit(1); join
      "queue_limit_every_port": fork test_queue_limit(0); join
      "upsets", "accumulator_upsets", "dr5_upsets": begin
        fork
          test_random();
          u_upset.inject(test_name, (test_name == "upsets") ? 2000 : 300,
                         XingCycles * (FirstTrafficXing + 2),
                         XingCycles * (FirstTrafficXing + crossings - 2));
        join
      end
      "reset_mid": begin
        test_random();
        wait_cycle(int'(cycle_count) + random_range(0, XingCycles - 1));
        $display("tb: reset in crossing %0d phase %0d", current_xing(), cycle_count % XingCycles);
        apply_reset(random_range(2, 12));
        last_tag_xing = 0;
        start_sequence();
        test_random();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (test_name != "flood" && test_name != "loss") finish_traffic();
    if (u_upset.active) u_upset.check();
    if (test_name inside {"table_errors", "table_errors_occupancy"}) expect_live_table_errors();
    end_run();
  end

endmodule

/* verilator coverage_on */
