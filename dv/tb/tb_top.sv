// Medway-SF top-level testbench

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

  localparam integer STRIP_W = $clog2(NUM_STRIPS);
  localparam integer OFFSET_W = STRIP_W + 4;
  localparam integer NUM_MASKS = 1 << NUM_LAYERS;
  localparam integer MASK_WORDS = NUM_STRIPS / 32;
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

  // Counter indices
  localparam integer CntLate = 0;
  localparam integer CntOutOfWindow = 1;
  localparam integer CntQueueDrops = 2;
  localparam integer CntHitbufOverflows = 3;
  localparam integer CntForcedCloses = 4;
  localparam integer CntQueueParity = 6;
  localparam integer CntApplies = 12;
  localparam integer CntAppliesRefused = 13;

  // Stimulus timing
  localparam integer FirstLiveXing = InitXings;
  localparam integer FirstTrafficXing = InitXings + 1;
  localparam integer MaxJitter = 6;
  localparam integer WindowCycles = 63;

  // Clock and reset
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg [31:0] cycle_count = '0;

  always #1389 clk = ~clk;

  always @(posedge clk) begin
    if (rst) cycle_count <= '0;
    else cycle_count <= cycle_count + 1;
  end

  // Design ports
  wire [NUM_PORTS-1:0] s_hit_valid;
  wire [NUM_PORTS-1:0] s_hit_ready;
  wire [NUM_PORTS-1:0] s_hit_layer;
  wire [NUM_PORTS*STRIP_W-1:0] s_hit_strip;
  wire [NUM_PORTS*12-1:0] s_hit_bcid;
  wire [NUM_PORTS*3-1:0] s_hit_bcr;
  wire [LINK_W-1:0] m_link_data;
  wire i2c_sda_oe;
  wire cal_pulse;

  msf_top #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS(NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS),
      .LINK_W(LINK_W),
      .HB_SLOTS(HB_SLOTS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_hit_valid(s_hit_valid),
      .s_hit_ready(s_hit_ready),
      .s_hit_layer(s_hit_layer),
      .s_hit_strip(s_hit_strip),
      .s_hit_bcid(s_hit_bcid),
      .s_hit_bcr(s_hit_bcr),
      .m_link_data(m_link_data),
      .s_fcmd_valid(1'b0),
      .s_fcmd_data(8'h00),
      .i2c_scl(1'b1),
      .i2c_sda(1'b1),
      .i2c_sda_oe(i2c_sda_oe),
      .i2c_addr(7'h2A),
      .cal_pulse(cal_pulse)
  );

  msf_frontend #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_PORTS(NUM_PORTS),
      .STRIP_W(STRIP_W)
  ) u_frontend (
      .clk(clk),
      .rst(rst),
      .cycle_count(cycle_count),
      .s_hit_valid(s_hit_valid),
      .s_hit_ready(s_hit_ready),
      .s_hit_layer(s_hit_layer),
      .s_hit_strip(s_hit_strip),
      .s_hit_bcid(s_hit_bcid),
      .s_hit_bcr(s_hit_bcr)
  );

  msf_receiver #(
      .LINK_W(LINK_W),
      .NUM_SEGMENTS(NUM_SEGMENTS)
  ) u_receiver (
      .clk(clk),
      .rst(rst),
      .cycle_count(cycle_count),
      .m_link_data(m_link_data)
  );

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
      .m_link_data(m_link_data)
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

  // Deposit the global registers that the test sets
  task automatic load_globals();
    if (orbit_length != DefaultOrbit) begin
      dut.u_config.orbit_length_reg = 12'(orbit_length);
      $display("tb: orbit length %0d deposited in crossing %0d phase %0d", orbit_length,
               cycle_count / XingCycles, cycle_count % XingCycles);
    end
    u_receiver.orbit_length = orbit_length;
  endtask

  // Deposit both banks into the configuration arrays
  task automatic load_tables();
    bit [ 31:0] mask_word;
    bit [119:0] coef_word;
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin

        // Deposit strip masks
        for (int word = 0; word < MASK_WORDS; word++) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            mask_word[8*byte_index+:8] = bank_byte[bank][AddrMask+64*layer+4*word+byte_index];
          end
          dut.u_config.mask_mem[(bank*NUM_LAYERS+layer)*MASK_WORDS+word] = mask_word;
        end

        // Deposit offsets
        for (int slope = 0; slope < NUM_SLOPES; slope++) begin
          dut.u_config.offset_mem[(bank*NUM_LAYERS+layer)*NUM_SLOPES+slope] =
              OFFSET_W'(offset_value(bank, layer, slope));
        end

        // Deposit z positions
        dut.u_config.z_pos_reg[(bank*NUM_LAYERS+layer)*8+:8] = bank_byte[bank][AddrZ+layer];
      end

      // Deposit cuts
      dut.u_config.threshold_reg[4*bank+:4] = bank_byte[bank][AddrThreshold][3:0];
      dut.u_config.cluster_width_reg[4*bank+:4] = bank_byte[bank][AddrClusterWidth][3:0];
      dut.u_config.road_width_reg[8*bank+:8] = bank_byte[bank][AddrRoadWidth];
      dut.u_config.min_layers_reg[4*bank+:4] = bank_byte[bank][AddrMinLayers][3:0];
      dut.u_config.qual_layers_reg[4*bank+:4] = bank_byte[bank][AddrQualLayers][3:0];
      dut.u_config.qual_chi2_reg[8*bank+:8] = bank_byte[bank][AddrQualChi2];

      // Deposit coefficients
      for (int mask = 0; mask < NUM_MASKS; mask++) begin
        for (int byte_index = 0; byte_index < 15; byte_index++) begin
          coef_word[8*byte_index+:8] = bank_byte[bank][AddrCoef+16*mask+byte_index];
        end
        dut.u_config.u_coef_ram.mem[bank*NUM_MASKS+mask] = coef_word;
      end
    end
    $display("tb: tables deposited in crossing %0d phase %0d", cycle_count / XingCycles,
             cycle_count % XingCycles);
  endtask

  // Deposit one bank byte and refresh the backdoor word that holds it
  task automatic deposit_byte(int bank, int offset, int value);
    bit [ 31:0] mask_word;
    bit [119:0] coef_word;
    int layer;
    int item;
    int base;

    bank_byte[bank][offset] = 8'(value);
    $fdisplay(log_fd, "U %0d %0d %0h %0h", current_xing(), bank, offset, value & 'hFF);

    if (offset < AddrOffset) begin
      layer = offset / 64;
      if (layer >= NUM_LAYERS || offset % 64 >= NUM_STRIPS / 8) return;
      base = offset - offset % 4;
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        mask_word[8*byte_index+:8] = bank_byte[bank][base+byte_index];
      end
      dut.u_config.mask_mem[(bank*NUM_LAYERS+layer)*MASK_WORDS+(offset%64)/4] = mask_word;
    end else if (offset < AddrZ) begin
      item = (offset - AddrOffset) / 2;
      layer = item / 64;
      if (layer >= NUM_LAYERS || item % 64 >= NUM_SLOPES) return;
      dut.u_config.offset_mem[(bank*NUM_LAYERS+layer)*NUM_SLOPES+item%64] =
          OFFSET_W'(offset_value(bank, layer, item % 64));
    end else if (offset < AddrZ + NUM_LAYERS) begin
      dut.u_config.z_pos_reg[(bank*NUM_LAYERS+offset-AddrZ)*8+:8] = 8'(value);
    end else if (offset == AddrThreshold) begin
      dut.u_config.threshold_reg[4*bank+:4] = 4'(value);
    end else if (offset == AddrClusterWidth) begin
      dut.u_config.cluster_width_reg[4*bank+:4] = 4'(value);
    end else if (offset == AddrRoadWidth) begin
      dut.u_config.road_width_reg[8*bank+:8] = 8'(value);
    end else if (offset == AddrMinLayers) begin
      dut.u_config.min_layers_reg[4*bank+:4] = 4'(value);
    end else if (offset == AddrQualLayers) begin
      dut.u_config.qual_layers_reg[4*bank+:4] = 4'(value);
    end else if (offset == AddrQualChi2) begin
      dut.u_config.qual_chi2_reg[8*bank+:8] = 8'(value);
    end else if (offset >= AddrCoef && offset < AddrCoef + 16 * NUM_MASKS && offset % 16 < 15) begin
      base = offset - offset % 16;
      for (int byte_index = 0; byte_index < 15; byte_index++) begin
        coef_word[8*byte_index+:8] = bank_byte[bank][base+byte_index];
      end
      dut.u_config.u_coef_ram.mem[bank*NUM_MASKS+(offset-AddrCoef)/16] = coef_word;
    end
  endtask

  // Deposit one offset of a bank
  task automatic deposit_offset(int bank, int layer, int slope, int value);
    int address = AddrOffset + 2 * (64 * layer + slope);
    deposit_byte(bank, address, value & 'hFF);
    deposit_byte(bank, address + 1, (value >> 8) & 'hFF);
  endtask

  // Send an apply on the configuration unit inputs
  // The fast-command decoder is not built, so the pulses that it would give are forced
  // onto msf_config. Every apply gets both pulses, because refusal is judged inside
  // msf_config.
  task automatic send_apply(int xing);
    int applies;
    int refused;
    wait_cycle(XingCycles * xing + 3);
    applies = counter(CntApplies);
    refused = counter(CntAppliesRefused);
    force dut.u_config.apply_receive = 1'b1;
    $fdisplay(log_fd, "A %0d", xing);
    wait_cycle(XingCycles * xing + 4);
    release dut.u_config.apply_receive;
    wait_cycle(XingCycles * (xing + 1) + 8);
    force dut.u_config.apply_load = 1'b1;
    wait_cycle(XingCycles * (xing + 2));
    release dut.u_config.apply_load;
    $display("tb: apply in crossing %0d, APPLIES %0d to %0d, APPLIES_REFUSED %0d to %0d", xing,
             applies, counter(CntApplies), refused, counter(CntAppliesRefused));
    if (counter(CntApplies) == applies && counter(CntAppliesRefused) == refused) begin
      tb_error($sformatf("apply in crossing %0d not counted, force not honoured", xing));
    end
  endtask

  // Wait for the given cycle of the current reset
  task automatic wait_cycle(int target);
    while (int'(cycle_count) < target) @(negedge clk);
  endtask

  // Wait until just before the given crossing starts
  task automatic wait_xing(int xing);
    wait_cycle(XingCycles * xing - 1);
  endtask

  function automatic int current_xing();
    return int'(cycle_count) / XingCycles;
  endfunction

  function automatic int bcid_of(int xing);
    return xing % orbit_length;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent_times_ten);
    return ($urandom % 1000) < percent_times_ten;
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

  // Queue one cluster of a crossing
  function automatic void send_cluster(int xing, int layer, int first_strip, int last_strip,
                                       int release_at);
    if (first_strip < 0) first_strip = 0;
    if (last_strip > NUM_STRIPS - 1) last_strip = NUM_STRIPS - 1;
    if (last_strip < first_strip) return;
    u_frontend.push_cluster(layer, first_strip, last_strip, bcid_of(xing), 0, release_at);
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

    $fdisplay(log_fd, "T %0d %.4f %.6f %0h", xing, intercept, slope, mask);
    tracks_sent++;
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

      // Keep port 0 saturated until the flood ends
      if (xing < flood_end) begin
        for (int cycle = 0; cycle < XingCycles; cycle++) begin
          if (u_frontend.layer_queue[0].size() + u_frontend.layer_queue[1].size() > 24) break;
          send_cluster(xing, strip % 2, strip % NUM_STRIPS, strip % NUM_STRIPS,
                       XingCycles * xing + cycle);
          strip += 3;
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


    for (int xing = FirstTrafficXing; xing < FirstTrafficXing + crossings; xing++) begin
      wait_xing(xing);
      // Draw a Poisson cluster count and let a track supply some of them
      count = poisson(6.0);
      if (count >= NUM_LAYERS && chance(500)) begin
        send_track(xing, 0, 0, 1);
        count -= NUM_LAYERS;
      end
      for (int i = 0; i < count; i++)
      send_noise(xing, random_range(0, NUM_LAYERS - 1), MaxJitter, 1);
      if (xing % 10000 == 0) $display("tb: crossing %0d", xing);
    end
    finish_traffic();

    // Late hits are the front end's own when the block never held a port
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (u_frontend.longest_stall[port] != 0)
        tb_error($sformatf("port %0d held for %0d cycles", port, u_frontend.longest_stall[port]));
    end
    $display("tb: %0d hits sent late by the front end", counter(CntLate) + counter(CntOutOfWindow));
    expect_zero(CntQueueDrops, "QUEUE_DROPS");
    expect_zero(CntHitbufOverflows, "HITBUF_OVERFLOWS");
    expect_zero(CntForcedCloses, "FORCED_CLOSES");
    expect_zero(CntQueueParity, "QUEUE_PARITY_DROPS");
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
      automatic int apply_at = xing;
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
          fork
            send_apply(apply_at);
          join_none
          shadow = 1 - shadow;
        end

        // Refused apply during the drain of the apply in crossing 210
        216: begin
          fork
            send_apply(apply_at);
          join_none
        end
        default: ;
      endcase
    end
  endtask

  // Read one counter
  function automatic int counter(int index);
    return int'(dut.counters[16*index+:16]);
  endfunction

  // Fail on a nonzero loss counter
  function automatic void expect_zero(int index, string name);
    if (counter(index) != 0) tb_error($sformatf("%s is %0d", name, counter(index)));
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
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      $fdisplay(log_fd, "N %0h %0h", index, counter(index));
    end
    $fclose(log_fd);
    $display("tb: %0d tracks, %0d clusters, %0d data frames, %0d idle, %0d segments", tracks_sent,
             clusters_sent, u_receiver.data_frames, u_receiver.idle_frames,
             u_receiver.segments_seen);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("tb: port %0d took %0d hits, longest stall %0d cycles", port,
               u_frontend.transfers[port], u_frontend.longest_stall[port]);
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
      default: $fdisplay(log_fd, "C fit");
    endcase

    // Start from reset
    first_cycle_hit = (test_name == "reset_mid");
    last_tag_xing   = 0;
    apply_reset(8);
    start_sequence();

    case (test_name)
      "random": test_random();
      "same_cell": test_same_cell();
      "lateness": test_lateness();
      "saturation": test_saturation();
      "orbit_wrap": test_orbit_wrap();
      "burst": test_burst();
      "flood": test_flood();
      "bin_edge": test_bin_edge();
      "loss": test_loss();
      "efficiency": test_efficiency();
      "epoch": test_epoch();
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
    end_run();
  end

endmodule
