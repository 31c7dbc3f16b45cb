// Fast-command and watchdog unit testbench

`include "msf_defs.vh"

module tb_fcmd #(
    parameter ORBIT_LENGTH = 3564
);

  // Schedule from the specification
  localparam XING = `MSF_XING_CYCLES;
  localparam LAST_PHASE = `MSF_LAST_PHASE;
  localparam INIT_XINGS = `MSF_INIT_XINGS;
  localparam DEADLINE_XINGS = `MSF_CYC_DEADLINE / XING;
  localparam FRAME_DELAY = `MSF_FRAME_DELAY;
  localparam MAX_ERRORS = 30;

  // Command codes
  localparam int CODE_BCR = 1;
  localparam int CODE_ORBIT = 2;
  localparam int CODE_APPLY = 3;
  localparam int CODE_CAL = 4;
  localparam int CODE_RESYNC = 5;

  // Received byte classes
  localparam int KIND_CLEAN = 0;
  localparam int KIND_CORRECTED = 1;
  localparam int KIND_DOUBLE = 2;

  // Event counters, in the order of the counter map
  localparam int EV_RESYNCS = 0;
  localparam int EV_WATCHDOG = 1;
  localparam int EV_CORRECTED = 2;
  localparam int EV_DROPPED = 3;
  localparam int EV_ORBITS = 4;
  localparam int EV_ORBIT_ERRORS = 5;
  localparam int NUM_EVENTS = 6;
  string event_names[NUM_EVENTS] = '{
      "RESYNCS",
      "WATCHDOG_RESYNCS",
      "FCMD_CORRECTED",
      "FCMD_DROPPED",
      "ORBITS",
      "ORBIT_ERRORS"
  };

  // Clock, reset and inputs
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic s_fcmd_valid = 1'b0;
  logic [7:0] s_fcmd_data = 8'h00;
  logic [7:0] cal_delay = 8'd0;
  logic [7:0] watchdog_margin = 8'd0;
  logic [7:0] closed_through = 8'd0;
  logic slot_missing_valid = 1'b0;
  logic [11:0] orbit_length = 12'(ORBIT_LENGTH);
  logic [11:0] bcr_value = 12'd0;

  always #5 clk = ~clk;

  // Timer, decoder and watchdog wired as in the top level
  wire [3:0] phase;
  wire xing_start;
  wire [7:0] seq;
  wire [11:0] bcid;
  wire [2:0] bcr_count;
  wire init_busy;
  wire init_busy_early;
  wire [7:0] first_live;
  wire [127:0] history;
  wire [`MSF_VOTES_TIMER_W-1:0] timer_mismatch;
  wire bcr_load;
  wire apply_receive;
  wire apply_load;
  wire fcmd_resync_load;
  wire fcmd_resync_early;
  wire watchdog_resync_load;
  wire watchdog_resync_early;
  wire resync_load = fcmd_resync_load || watchdog_resync_load;
  wire resync_load_early = fcmd_resync_early || watchdog_resync_early;
  wire cal_pulse;
  wire cal_valid;
  wire [7:0] cal_seq;
  wire corrected_valid;
  wire [1:0] dropped_count;
  wire orbit_valid;
  wire orbit_error_valid;
  wire [`MSF_VOTES_FCMD_W-1:0] fcmd_mismatch;
  wire [`MSF_VOTES_WATCHDOG_W-1:0] watchdog_mismatch;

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
      .vote_mismatch_count(timer_mismatch)
  );

  msf_fcmd dut (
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
      .corrected_valid(corrected_valid),
      .dropped_count(dropped_count),
      .orbit_valid(orbit_valid),
      .orbit_error_valid(orbit_error_valid),
      .vote_mismatch_count(fcmd_mismatch)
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
      .vote_mismatch_count(watchdog_mismatch)
  );

  // Codeword table built from the interface specification
  int kind_of[256];
  int code_of[256];
  logic [7:0] codeword[16];

  // Classify every byte by its distance to the nearest codeword
  task automatic build_table();
    int counts[3] = '{0, 0, 0};
    for (int code = 0; code < 16; code++) codeword[code] = msf_ecc_pkg::fcmd_codeword(4'(code));
    for (int first = 0; first < 16; first++) begin
      for (int second = first + 1; second < 16; second++) begin
        if ($countones(codeword[first] ^ codeword[second]) < 4) begin
          fail($sformatf("codewords %0d and %0d are closer than 4", first, second));
        end
      end
    end
    for (int value = 0; value < 256; value++) begin
      kind_of[value] = KIND_DOUBLE;
      code_of[value] = -1;
      for (int code = 0; code < 16; code++) begin
        int distance = $countones(8'(value) ^ codeword[code]);
        if (distance == 0) begin
          kind_of[value] = KIND_CLEAN;
          code_of[value] = code;
        end else if (distance == 1) begin
          kind_of[value] = KIND_CORRECTED;
          code_of[value] = code;
        end
      end
      counts[kind_of[value]]++;
    end
    $display("tb: codeword table has %0d clean, %0d correctable and %0d uncorrectable bytes",
             counts[KIND_CLEAN], counts[KIND_CORRECTED], counts[KIND_DOUBLE]);
    if (counts[KIND_CLEAN] != 16 || counts[KIND_CORRECTED] != 128 || counts[KIND_DOUBLE] != 112) begin
      fail("codeword table does not partition the 256 bytes as expected");
    end
  endtask

  // Reference state of the current reset
  int cycle = 0;
  int errors = 0;
  int m_bcid;
  int m_bcr_count;
  int m_first_live;
  int m_closed;
  bit merge_frozen;
  int cal_pulse_xing;
  int watchdog_resync_xing;
  int acts[int];
  int transfers[int];
  logic [7:0] planned[int];
  int last_planned = 0;
  bit missing_sent[int];
  bit exp_bcr[int];
  bit exp_apply_load[int];
  bit exp_resync[int];
  bit exp_receive[int];
  bit exp_cal[int];
  bit exp_watchdog[int];
  int expected[NUM_EVENTS];
  int observed[NUM_EVENTS];

  // Report a failure
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // Count cycles from the first cycle after reset
  always @(posedge clk) begin
    if (rst) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Clear the reference at reset
  task automatic clear_model();
    m_bcid = 0;
    m_bcr_count = 0;
    m_first_live = INIT_XINGS;
    m_closed = INIT_XINGS - 1;
    merge_frozen = 1'b0;
    cal_pulse_xing = -1;
    watchdog_resync_xing = -1;
    acts.delete();
    transfers.delete();
    planned.delete();
    last_planned = 0;
    missing_sent.delete();
    exp_bcr.delete();
    exp_apply_load.delete();
    exp_resync.delete();
    exp_receive.delete();
    exp_cal.delete();
    exp_watchdog.delete();
  endtask

  // Start a crossing in the reference: resync, crossing ID, orbit mark, calibration, watchdog
  task automatic start_crossing(int xing);
    int code = acts.exists(xing) ? acts[xing] : 0;

    if (xing > 0) begin
      if (code == CODE_BCR) begin
        m_bcid = int'(bcr_value);
        m_bcr_count = (m_bcr_count + 1) % 8;
      end else if (m_bcid + 1 >= int'(orbit_length)) begin
        m_bcid = 0;
      end else begin
        m_bcid++;
      end
    end

    if (code == CODE_RESYNC) expected[EV_RESYNCS]++;
    if (code == CODE_RESYNC || watchdog_resync_xing == xing) begin
      m_first_live = xing;
      m_closed = xing - 1;
    end

    if (code == CODE_ORBIT) begin
      expected[EV_ORBITS]++;
      if (m_bcid != 0) expected[EV_ORBIT_ERRORS]++;
    end

    // One pulse pending: a pulse due in this crossing leaves before the new command is judged
    if (code == CODE_CAL) begin
      if (cal_pulse_xing > xing) begin
        expected[EV_DROPPED]++;
      end else begin
        cal_pulse_xing = xing + int'(cal_delay);
        exp_cal[XING*cal_pulse_xing] = 1'b1;
      end
    end

    // Watchdog rule with whole crossing numbers
    if (xing >= INIT_XINGS && watchdog_margin != 0) begin
      int checked = xing - DEADLINE_XINGS - int'(watchdog_margin);
      bit lag_stall = checked >= m_first_live && checked > m_closed;
      bit frame_stall = missing_sent.exists(xing - 1) && (xing - 1 - FRAME_DELAY >= m_first_live);
      if (lag_stall || frame_stall) begin
        exp_watchdog[XING*xing+LAST_PHASE] = 1'b1;
        expected[EV_WATCHDOG]++;
        watchdog_resync_xing = xing + 1;
      end
    end
  endtask

  // Move the merge's closed-through number: forced closes at the deadline, normal closes earlier
  task automatic step_merge(int xing, int phase_now);
    if (xing < INIT_XINGS) begin
      m_closed = INIT_XINGS - 1;
    end else if (!merge_frozen) begin
      if ($urandom_range(0, 2) == 0 && m_closed + 1 <= xing - 7) m_closed++;
      if (phase_now == 0 && m_closed < xing - DEADLINE_XINGS) m_closed = xing - DEADLINE_XINGS;
    end
    closed_through = 8'(m_closed);
  endtask

  // Compare outputs and drive the inputs of this cycle
  always @(negedge clk) begin
    int xing;
    int phase_now;
    if (!rst) begin
      xing = cycle / XING;
      phase_now = cycle % XING;
      if (phase_now == 0) start_crossing(xing);
      step_merge(xing, phase_now);

      // Timer state
      if (int'(phase) != phase_now || int'(seq) != xing % 256) fail("timer out of step");
      if (int'(bcid) != m_bcid) fail($sformatf("BCID %0d, expected %0d", bcid, m_bcid));
      if (int'(bcr_count) != m_bcr_count) fail("BCR count differs");
      if (int'(first_live) != m_first_live % 256) begin
        fail($sformatf("first live %0d, expected %0d", first_live, m_first_live % 256));
      end
      for (int entry = 0; entry < 8; entry++) begin
        if (history[16*entry+15] != ((xing - entry >= m_first_live) && !init_busy)) begin
          fail($sformatf("history entry %0d live bit", entry));
        end
      end

      // Actions and pulses on their own cycles
      if (bcr_load != exp_bcr.exists(cycle)) fail($sformatf("bcr_load %0b", bcr_load));
      if (apply_load != exp_apply_load.exists(cycle)) fail($sformatf("apply_load %0b", apply_load));
      if (fcmd_resync_load != exp_resync.exists(cycle)) begin
        fail($sformatf("command resync_load %0b", fcmd_resync_load));
      end
      if (apply_receive != exp_receive.exists(cycle)) begin
        fail($sformatf("apply_receive %0b", apply_receive));
      end
      if (cal_pulse != exp_cal.exists(cycle)) fail($sformatf("cal_pulse %0b", cal_pulse));
      if (cal_valid != cal_pulse) fail("cal_valid differs from the pin");
      if (cal_valid && int'(cal_seq) != xing % 256) fail("cal_seq is not the pulsed crossing");
      if (watchdog_resync_load != exp_watchdog.exists(cycle)) begin
        fail($sformatf("watchdog resync_load %0b", watchdog_resync_load));
      end
      if (|{timer_mismatch, fcmd_mismatch, watchdog_mismatch}) fail("vote mismatch without upset");

      // Events for the counters
      observed[EV_RESYNCS] += int'(fcmd_resync_load);
      observed[EV_WATCHDOG] += int'(watchdog_resync_load);
      observed[EV_CORRECTED] += int'(corrected_valid);
      observed[EV_DROPPED] += int'(dropped_count);
      observed[EV_ORBITS] += int'(orbit_valid);
      observed[EV_ORBIT_ERRORS] += int'(orbit_error_valid);

      // Drive the planned command of this cycle
      s_fcmd_valid = planned.exists(cycle);
      s_fcmd_data  = planned.exists(cycle) ? planned[cycle] : 8'($urandom);
    end
  end

  // Wait for the negedge of a cycle of the current reset
  task automatic wait_cycle(int target);
    @(negedge clk);
    while (cycle < target) @(negedge clk);
  endtask

  // Plan one byte in a given crossing and phase, in time order, and predict what it does
  task automatic send(int xing, int phase_now, logic [7:0] value);
    int when = XING * xing + phase_now;
    int kind = kind_of[value];
    int code = code_of[value];
    if (when <= cycle || when < last_planned)
      fail($sformatf("send for cycle %0d out of order", when));
    planned[when] = value;
    last_planned  = when;
    if (xing < INIT_XINGS) return;

    transfers[xing] = transfers.exists(xing) ? transfers[xing] + 1 : 1;
    if (transfers[xing] > 1) begin
      expected[EV_DROPPED]++;
      return;
    end
    if (kind == KIND_CORRECTED) expected[EV_CORRECTED]++;
    if (kind == KIND_DOUBLE || code < CODE_BCR || code > CODE_RESYNC) begin
      expected[EV_DROPPED]++;
      return;
    end
    acts[xing+2] = code;
    case (code)
      CODE_BCR: exp_bcr[XING*(xing+2)-1] = 1'b1;
      CODE_APPLY: begin
        exp_receive[when+1] = 1'b1;
        exp_apply_load[XING*(xing+2)-1] = 1'b1;
      end
      CODE_RESYNC: exp_resync[XING*(xing+2)-1] = 1'b1;
      default: ;
    endcase
  endtask

  // Compare the counters once everything sent has acted
  task automatic settle(string name, int xings);
    wait_cycle((last_planned > cycle ? last_planned : cycle) + XING * xings);
    for (int index = 0; index < NUM_EVENTS; index++) begin
      if (observed[index] != expected[index]) begin
        fail($sformatf(
             "%s: %s %0d, expected %0d", name, event_names[index], observed[index], expected[index]
             ));
      end
    end
    $display("tb: %s done at cycle %0d, %0d errors so far", name, cycle, errors);
  endtask

  // Assert reset with random commands on the port
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) begin
      s_fcmd_valid = 1'($urandom);
      s_fcmd_data  = 8'($urandom);
      @(negedge clk);
    end
    s_fcmd_valid = 1'b0;
    clear_model();
    closed_through = 8'(INIT_XINGS - 1);
    rst = 1'b0;
  endtask

  function automatic logic [7:0] clean(int code);
    return codeword[code];
  endfunction

  // First crossing after the current one and after every planned command
  function automatic int next_xing();
    int busy = last_planned > cycle ? last_planned : cycle;
    return busy / XING + 1;
  endfunction

  // Change a setting in mid-crossing, away from the cycles that read it
  task automatic wait_mid_crossing();
    wait_cycle(cycle + 1);
    while (cycle % XING != XING / 2) @(negedge clk);
  endtask

  // Test: commands during initialization are ignored, the first live cycle is not
  task automatic test_init();
    for (int xing = 1; xing < INIT_XINGS - 1; xing++) begin
      send(xing, $urandom_range(0, LAST_PHASE), clean($urandom_range(1, 5)));
    end
    send(INIT_XINGS - 1, LAST_PHASE, clean(CODE_RESYNC));
    send(INIT_XINGS, 0, clean(CODE_ORBIT));
    settle("initialization", 4);
  endtask

  // Test: every received byte, one per crossing
  task automatic test_table();
    int order[256];
    int base = next_xing();
    for (int value = 0; value < 256; value++) order[value] = value;
    order.shuffle();
    for (int index = 0; index < 256; index++) begin
      send(base + index, $urandom_range(0, LAST_PHASE), 8'(order[index]));
    end
    settle("decode table", 4);
  endtask

  // Test: later commands in a crossing are dropped, whatever the first decoded to
  task automatic test_second();
    int base = next_xing();
    for (int index = 0; index < 60; index++) begin
      int xing = base + 2 * index;
      int first_phase = $urandom_range(0, LAST_PHASE - 1);
      logic [7:0] first_value = (index % 3 == 0) ? 8'($urandom) : clean($urandom_range(1, 5));
      send(xing, first_phase, first_value);
      for (int phase_now = first_phase + 1; phase_now <= LAST_PHASE; phase_now++) begin
        if ($urandom_range(0, 2) == 0) send(xing, phase_now, clean($urandom_range(1, 5)));
      end
    end

    // Phase 8 and the next phase 0 are different crossings
    send(base + 130, LAST_PHASE, clean(CODE_ORBIT));
    send(base + 131, 0, clean(CODE_APPLY));
    settle("second command", 4);
  endtask

  // Test: commands in every crossing act two crossings later
  task automatic test_back_to_back(int xings);
    int base = next_xing();
    for (int index = 0; index < xings; index++) begin
      logic [7:0] value = clean($urandom_range(1, 5));
      if ($urandom_range(0, 3) == 0) value = value ^ (8'd1 << $urandom_range(0, 7));
      send(base + index, $urandom_range(0, LAST_PHASE), value);
    end
    settle("back to back", 4);
  endtask

  // Test: calibration delay and the one pending pulse
  task automatic test_calibration(int delay);
    int base;
    wait_mid_crossing();
    cal_delay = 8'(delay);
    base = next_xing();
    for (int index = 0; index < 12; index++) begin
      int gap = (delay == 0) ? 1 : $urandom_range(delay - 1 > 0 ? delay - 1 : 1, delay + 1);
      send(base, $urandom_range(0, LAST_PHASE), clean(CODE_CAL));
      base = base + gap;
    end
    settle($sformatf("calibration delay %0d", delay), delay + 4);
    wait_mid_crossing();
    cal_delay = 8'd0;
  endtask

  // Test: the watchdog stays quiet in normal operation and resyncs once on a stall
  task automatic test_watchdog_lag(int margin, int quiet_xings);
    int freeze_at;
    wait_mid_crossing();
    watchdog_margin = 8'(margin);
    wait_cycle(cycle + XING * quiet_xings);
    freeze_at = cycle / XING;
    merge_frozen = 1'b1;
    $display("tb: closes stopped at crossing %0d with margin %0d", freeze_at, margin);
    wait_cycle(XING * (freeze_at + margin + 2 * DEADLINE_XINGS + 4));
    merge_frozen = 1'b0;
    settle($sformatf("watchdog margin %0d", margin), 20);
  endtask

  // Test: a missing frame resyncs unless a command resync already discarded its crossing
  task automatic test_watchdog_frame();
    int xing;
    wait_mid_crossing();
    watchdog_margin = 8'd3;
    xing = next_xing() + 20;
    wait_cycle(XING * xing);
    slot_missing_valid = 1'b1;
    missing_sent[xing] = 1'b1;
    @(negedge clk);
    slot_missing_valid = 1'b0;
    settle("watchdog frame", 20);

    xing = next_xing() + 20;
    send(xing - 1, 4, clean(CODE_RESYNC));
    wait_cycle(XING * xing);
    slot_missing_valid = 1'b1;
    missing_sent[xing] = 1'b1;
    @(negedge clk);
    slot_missing_valid = 1'b0;
    settle("watchdog frame after resync", 20);
  endtask

  // Test: a disabled watchdog lets a stall go, and fires once enabled
  task automatic test_watchdog_disabled();
    int freeze_at;
    wait_mid_crossing();
    watchdog_margin = 8'd0;
    freeze_at = cycle / XING;
    merge_frozen = 1'b1;
    wait_cycle(XING * (freeze_at + 300) + XING / 2);
    watchdog_margin = 8'd5;
    wait_cycle(XING * (freeze_at + 303));
    merge_frozen = 1'b0;
    settle("watchdog enabled late", 20);
    wait_mid_crossing();
    watchdog_margin = 8'd0;
  endtask

  // Test: an orbit mark at the orbit start after a crossing reset to the orbit end
  task automatic test_orbit_start();
    int base;
    wait_mid_crossing();
    bcr_value = 12'(ORBIT_LENGTH - 1);
    base = next_xing();
    send(base, $urandom_range(0, LAST_PHASE), clean(CODE_BCR));
    send(base + 1, $urandom_range(0, LAST_PHASE), clean(CODE_ORBIT));
    send(base + 3, $urandom_range(0, LAST_PHASE), clean(CODE_ORBIT));
    settle("orbit start", 4);
    bcr_value = 12'($urandom_range(0, ORBIT_LENGTH - 1));
  endtask

  // Test: a reset clears a pending pulse and scheduled commands
  task automatic test_reset_pending();
    int xing;
    wait_mid_crossing();
    cal_delay = 8'd40;
    xing = next_xing();
    send(xing, 2, clean(CODE_CAL));
    send(xing + 1, 2, clean(CODE_BCR));
    wait_cycle(XING * (xing + 1) + 5);
    apply_reset($urandom_range(2, 12));
    cal_delay = 8'd0;
    $display("tb: reset with a pending pulse and a scheduled crossing reset");
    test_init();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb: seed %0d, orbit length %0d", seed, ORBIT_LENGTH);
    build_table();
    bcr_value = 12'($urandom_range(0, ORBIT_LENGTH - 1));
    for (int index = 0; index < NUM_EVENTS; index++) begin
      expected[index] = 0;
      observed[index] = 0;
    end

    apply_reset(8);
    test_init();
    test_table();
    test_second();
    test_back_to_back(200);
    test_calibration(0);
    test_calibration(1);
    test_calibration(3);
    test_calibration(200);
    wait_mid_crossing();
    cal_delay = 8'd2;
    test_back_to_back(100);
    wait_mid_crossing();
    cal_delay = 8'd0;
    test_orbit_start();
    test_watchdog_lag(1, 50);
    test_watchdog_lag(200, 300);
    test_watchdog_lag(255, 300);
    test_watchdog_frame();
    test_watchdog_disabled();
    test_reset_pending();
    test_table();

    for (int index = 0; index < NUM_EVENTS; index++) begin
      $display("tb: %s %0d", event_names[index], observed[index]);
    end
    if (errors == 0) $display("PASS fcmd");
    else $display("FAIL fcmd: %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL time-out");
    $finish;
  end

endmodule
