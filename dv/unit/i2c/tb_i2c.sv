// I2C target unit testbench

`include "msf_defs.vh"

module tb_i2c #(
    parameter BUILD = 0
);

  // Limits from the specification and the I2C bus standard
  localparam READ_LIMIT = 8;
  localparam SPIKE_MAX = 17;
  localparam TIMEOUT_CYCLES = 360000;
  localparam TIMEOUT_SLACK = 40;
  localparam SETUP_MIN = 18;
  localparam VALID_MAX = 162;
  localparam HOLD_MIN = 108;
  localparam WRITE_DELAY_MIN = 21;
  localparam WRITE_DELAY_MAX = 22;
  localparam DRIVE_DELAY_MIN = 111;
  localparam DRIVE_DELAY_MAX = 112;
  localparam INIT_CYCLES = 4000;
  localparam MAX_ERRORS = 20;
  localparam CYCLE_LIMIT = 12000000;

  // Bus speeds: SCL low and high time in cycles
  localparam SPEEDS = 3;
  localparam int SCL_LOW[SPEEDS] = '{1900, 500, 190};
  localparam int SCL_HIGH[SPEEDS] = '{1700, 400, 170};
  localparam string SPEED_NAME[SPEEDS] = '{"100 kHz", "400 kHz", "1 MHz"};

  // Keep spikes this far from any edge of the controller
  localparam SPIKE_GUARD = 40;

  // Clock and design under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  logic scl_drive = 1'b1;
  logic sda_drive = 1'b1;
  logic scl_spike = 1'b0;
  logic sda_spike = 1'b0;
  logic [6:0] target_address = 7'h2A;
  wire i2c_sda_oe;
  wire bus_sda = sda_drive && !i2c_sda_oe;
  wire pin_scl = scl_drive ^ scl_spike;
  wire pin_sda = bus_sda ^ sda_spike;
  wire reg_wr_valid;
  wire reg_rd_valid;
  wire [15:0] reg_addr;
  wire [7:0] reg_wr_data;
  logic [7:0] reg_rd_data = 8'd0;
  logic reg_rd_done = 1'b0;
  wire timeout_valid;
  wire [`MSF_VOTES_I2C_W-1:0] vote_mismatch_count;

  always #5 clk = ~clk;

  // Apply the controller's pin levels at the clock edge
  logic rst_want = 1'b1;
  logic init_want = 1'b1;
  logic scl_want = 1'b1;
  logic sda_want = 1'b1;
  logic scl_spike_want = 1'b0;
  logic sda_spike_want = 1'b0;

  always @(posedge clk) begin
    rst <= rst_want;
    init_busy <= init_want;
    scl_drive <= scl_want;
    sda_drive <= sda_want;
    scl_spike <= scl_spike_want;
    sda_spike <= sda_spike_want;
  end

  msf_i2c_target dut (
      .clk                (clk),
      .rst                (rst),
      .init_busy          (init_busy),
      .i2c_scl            (pin_scl),
      .i2c_sda            (pin_sda),
      .i2c_sda_oe         (i2c_sda_oe),
      .i2c_addr           (target_address),
      .reg_wr_valid       (reg_wr_valid),
      .reg_rd_valid       (reg_rd_valid),
      .reg_addr           (reg_addr),
      .reg_wr_data        (reg_wr_data),
      .reg_rd_data        (reg_rd_data),
      .reg_rd_done        (reg_rd_done),
      .timeout_valid      (timeout_valid),
      .vote_mismatch_count(vote_mismatch_count)
  );

  int cycle = 0;
  int errors = 0;

  // Report a failure
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // Stub register file
  logic [7:0] stub_mem[65536];
  logic [15:0] write_log_addr[$];
  logic [7:0] write_log_data[$];
  logic [15:0] read_log_addr[$];
  logic [15:0] pending_addr;
  int pending_left = 0;
  int timeouts_seen = 0;
  int mismatches_seen = 0;
  int write_delay_min = 1 << 30;
  int write_delay_max = 0;
  int drive_delay_min = 1 << 30;
  int drive_delay_max = 0;
  int drive_delay;

  // Bus monitor state
  logic scl_prev = 1'b1;
  logic oe_prev = 1'b0;
  logic rst_prev = 1'b0;
  logic init_prev = 1'b0;
  int last_scl_fall = 0;
  int last_scl_rise = 0;
  int last_scl_edge = 0;
  int last_oe_change = 0;
  int last_timeout = 0;

  // Serve register accesses with a random read latency
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reg_rd_done <= 1'b0;
    if (rst) begin
      pending_left = 0;
    end else begin
      if (reg_wr_valid) begin
        write_delay_min = (cycle - last_scl_rise < write_delay_min) ? cycle - last_scl_rise : write_delay_min;
        write_delay_max = (cycle - last_scl_rise > write_delay_max) ? cycle - last_scl_rise : write_delay_max;
        if (cycle - last_scl_rise < WRITE_DELAY_MIN || cycle - last_scl_rise > WRITE_DELAY_MAX)
          fail($sformatf(
               "write reached the bus %0d cycles after the SCL rising edge", cycle - last_scl_rise
               ));
        stub_mem[reg_addr] = reg_wr_data;
        write_log_addr.push_back(reg_addr);
        write_log_data.push_back(reg_wr_data);
      end
      if (reg_rd_valid) begin
        read_log_addr.push_back(reg_addr);
        pending_addr = reg_addr;
        pending_left = $urandom_range(1, READ_LIMIT);
      end
      if (pending_left > 0) begin
        pending_left--;
        if (pending_left == 0) begin
          reg_rd_done <= 1'b1;
          reg_rd_data <= stub_mem[pending_addr];
        end
      end
      if (timeout_valid) begin
        timeouts_seen++;
        last_timeout = cycle;
      end
      mismatches_seen += int'(vote_mismatch_count);
    end
  end

  // Check SDA timing against the SCL the controller drives
  always @(posedge clk) begin
    if (scl_drive != scl_prev) begin
      last_scl_edge = cycle;
      if (scl_drive) begin
        last_scl_rise = cycle;
        if (cycle - last_oe_change < SETUP_MIN)
          fail($sformatf("SDA changed %0d cycles before SCL rose", cycle - last_oe_change));
      end else begin
        last_scl_fall = cycle;
      end
    end
    if (i2c_sda_oe != oe_prev && !rst && !rst_prev) begin
      last_oe_change = cycle;
      if (scl_drive && !timeout_valid) fail("SDA changed while SCL was high");
      if (!scl_drive && !timeout_valid) begin
        drive_delay = cycle - last_scl_fall;
        drive_delay_min = (drive_delay < drive_delay_min) ? drive_delay : drive_delay_min;
        drive_delay_max = (drive_delay > drive_delay_max) ? drive_delay : drive_delay_max;
        if (drive_delay < HOLD_MIN || drive_delay > VALID_MAX)
          fail($sformatf(
               "SDA changed %0d cycles after SCL fell, outside the bus limits", drive_delay));
        if (drive_delay < DRIVE_DELAY_MIN || drive_delay > DRIVE_DELAY_MAX)
          fail($sformatf("SDA changed %0d cycles after SCL fell", drive_delay));
      end
    end
    if (i2c_sda_oe && (rst_prev || init_prev)) fail("SDA pulled in reset or initialization");
    scl_prev  <= scl_drive;
    oe_prev   <= i2c_sda_oe;
    rst_prev  <= rst;
    init_prev <= init_busy;
  end

  // Reference state: register address, register contents, expected accesses
  logic [15:0] model_addr = 16'd0;
  logic [7:0] model_mem[65536];
  logic [15:0] expect_write_addr[$];
  logic [7:0] expect_write_data[$];
  logic [15:0] expect_read_addr[$];
  int expect_timeouts = 0;
  logic [7:0] no_data[$];

  // Controller settings
  int speed = 2;
  bit spikes = 1'b0;
  int spike_count = 0;
  int bytes_sent = 0;

  task automatic tick(int count);
    repeat (count) @(posedge clk);
  endtask

  // Pick the controller's data hold time, often zero
  function automatic int pick_hold();
    if ($urandom_range(0, 3) == 0) return 0;
    return $urandom_range(1, SCL_LOW[speed] / 4);
  endfunction

  // Plan a spike inside a phase of the given length, or none (-1)
  function automatic int pick_spike(int earliest, int length);
    int latest = length - SPIKE_GUARD - SPIKE_MAX;
    if (!spikes || $urandom_range(0, 2) != 0 || latest < earliest + SPIKE_GUARD) return -1;
    return $urandom_range(earliest + SPIKE_GUARD, latest);
  endfunction

  // Controller operations, run one at a time by the engine below
  localparam int OP_START = 0;
  localparam int OP_RESTART = 1;
  localparam int OP_STOP = 2;
  localparam int OP_BIT = 3;
  localparam int OP_BIT_HOLD_HIGH = 4;

  int op_kind[$];
  logic op_value[$];
  int ops_issued = 0;
  int ops_done = 0;
  logic op_seen = 1'b1;

  // Run queued operations. A bit starts and ends with SCL low, except that
  // OP_BIT_HOLD_HIGH leaves SCL high after its high phase.
  initial begin : controller
    int   kind;
    logic value;
    int   hold;
    int   length;
    int   spike_at;
    int   spike_len;
    bit   spike_on_scl;
    forever begin
      @(posedge clk);
      if (op_kind.size() > 0) begin
        kind  = op_kind.pop_front();
        value = op_value.pop_front();
        hold  = pick_hold();
        case (kind)
          OP_START: begin
            sda_want = 1'b0;
            tick(SCL_HIGH[speed]);
            scl_want = 1'b0;
          end
          OP_RESTART: begin
            tick(hold);
            sda_want = 1'b1;
            tick(SCL_LOW[speed]);
            scl_want = 1'b1;
            tick(SCL_HIGH[speed]);
            sda_want = 1'b0;
            tick(SCL_HIGH[speed]);
            scl_want = 1'b0;
          end
          OP_STOP: begin
            tick(hold);
            sda_want = 1'b0;
            tick(SCL_LOW[speed]);
            scl_want = 1'b1;
            tick(SCL_HIGH[speed]);
            sda_want = 1'b1;
            tick(SCL_LOW[speed] + SCL_HIGH[speed]);
          end
          default: begin
            for (int half = 0; half < 2; half++) begin
              length = half ? SCL_HIGH[speed] : SCL_LOW[speed];
              spike_at = pick_spike(half ? 0 : hold, length);
              spike_len = $urandom_range(1, SPIKE_MAX);
              spike_on_scl = 1'($urandom);
              for (int t = 0; t < length; t++) begin
                if (!half && t == hold) sda_want = value;
                if (t == spike_at) begin
                  if (spike_on_scl) scl_spike_want = 1'b1;
                  else sda_spike_want = 1'b1;
                  spike_count++;
                end
                if (spike_at >= 0 && t == spike_at + spike_len) begin
                  scl_spike_want = 1'b0;
                  sda_spike_want = 1'b0;
                end
                if (half && t == length / 2) op_seen = bus_sda;
                @(posedge clk);
              end
              scl_spike_want = 1'b0;
              sda_spike_want = 1'b0;
              if (!half) scl_want = 1'b1;
              else if (kind == OP_BIT) scl_want = 1'b0;
            end
          end
        endcase
        ops_done++;
      end
    end
  end

  // Queue one operation and wait for it
  task automatic bus_op(int kind, logic value, output logic seen);
    int ticket = ops_issued;
    ops_issued++;
    op_kind.push_back(kind);
    op_value.push_back(value);
    while (ops_done <= ticket) @(posedge clk);
    seen = op_seen;
  endtask

  task automatic bus_start();
    logic unused;
    bus_op(OP_START, 1'b1, unused);
  endtask

  task automatic bus_restart();
    logic unused;
    bus_op(OP_RESTART, 1'b1, unused);
  endtask

  task automatic bus_stop();
    logic unused;
    bus_op(OP_STOP, 1'b1, unused);
  endtask

  task automatic clock_bit(logic value, output logic seen);
    bus_op(OP_BIT, value, seen);
  endtask

  // Send a byte and sample the acknowledge
  task automatic send_byte(logic [7:0] value, output bit ack);
    logic seen;
    for (int i = 7; i >= 0; i--) bus_op(OP_BIT, value[i], seen);
    bus_op(OP_BIT, 1'b1, seen);
    ack = !seen;
    bytes_sent++;
  endtask

  // Receive a byte and answer with an acknowledge or not
  task automatic receive_byte(bit ack, output logic [7:0] value);
    logic seen;
    for (int i = 7; i >= 0; i--) begin
      bus_op(OP_BIT, 1'b1, seen);
      value[i] = seen;
    end
    bus_op(OP_BIT, !ack, seen);
    bytes_sent++;
  endtask

  // Compare the accesses the stub saw with the expected ones
  task automatic check_accesses(string label);
    if (write_log_addr.size() != expect_write_addr.size())
      fail($sformatf(
           "%s: %0d writes, expected %0d", label, write_log_addr.size(), expect_write_addr.size()));
    else
      foreach (expect_write_addr[i]) begin
        if (write_log_addr[i] != expect_write_addr[i] || write_log_data[i] != expect_write_data[i])
          fail($sformatf(
               "%s: write %0d to 0x%04h data 0x%02h, expected 0x%04h data 0x%02h",
               label,
               i,
               write_log_addr[i],
               write_log_data[i],
               expect_write_addr[i],
               expect_write_data[i]
               ));
      end
    if (read_log_addr.size() != expect_read_addr.size())
      fail($sformatf(
           "%s: %0d reads, expected %0d", label, read_log_addr.size(), expect_read_addr.size()));
    else
      foreach (expect_read_addr[i]) begin
        if (read_log_addr[i] != expect_read_addr[i])
          fail($sformatf(
               "%s: read %0d at 0x%04h, expected 0x%04h",
               label,
               i,
               read_log_addr[i],
               expect_read_addr[i]
               ));
      end
    if (timeouts_seen != expect_timeouts)
      fail($sformatf("%s: %0d timeouts, expected %0d", label, timeouts_seen, expect_timeouts));
    write_log_addr.delete();
    write_log_data.delete();
    read_log_addr.delete();
    expect_write_addr.delete();
    expect_write_data.delete();
    expect_read_addr.delete();
  endtask

  // One transaction. A write sends address_bytes register address bytes
  // (0 to 2) and data. A read with address_bytes 2 first writes the address
  // and follows with a repeated start, otherwise it reads from the current one.
  class transaction_c;
    bit read;
    logic [6:0] device;
    int address_bytes;
    logic [15:0] address;
    logic [7:0] data[$];
    int count;
    bit expect_ack;
    string label;
  endclass

  transaction_c transaction_queue[$];
  int transactions_issued = 0;
  int transactions_done = 0;

  // Run queued transactions and check them against the reference state
  initial begin : runner
    transaction_c tr;
    bit ack;
    logic [7:0] value;
    forever begin
      @(posedge clk);
      if (transaction_queue.size() > 0) begin
        tr = transaction_queue.pop_front();
        bus_start();

        // Register address bytes
        if (!tr.read || tr.address_bytes == 2) begin
          send_byte({tr.device, 1'b0}, ack);
          if (ack != tr.expect_ack)
            fail($sformatf("%s: address acknowledge %0b, expected %0b", tr.label, ack, tr.expect_ack
                 ));
          for (int i = 0; ack && i < tr.address_bytes; i++) begin
            send_byte(i == 0 ? tr.address[15:8] : tr.address[7:0], ack);
            if (!ack) fail($sformatf("%s: address byte %0d not acknowledged", tr.label, i));
            if (i == 1) model_addr = tr.address;
          end
        end

        // Write data
        if (!tr.read && ack) begin
          foreach (tr.data[i]) begin
            send_byte(tr.data[i], ack);
            if (!ack) fail($sformatf("%s: data byte %0d not acknowledged", tr.label, i));
            expect_write_addr.push_back(model_addr);
            expect_write_data.push_back(tr.data[i]);
            model_mem[model_addr] = tr.data[i];
            model_addr++;
          end
        end

        // Read data
        if (tr.read) begin
          if (tr.address_bytes == 2) bus_restart();
          send_byte({tr.device, 1'b1}, ack);
          if (ack != tr.expect_ack)
            fail($sformatf("%s: address acknowledge %0b, expected %0b", tr.label, ack, tr.expect_ack
                 ));
          for (int i = 0; ack && i < tr.count; i++) begin
            receive_byte(i < tr.count - 1, value);
            expect_read_addr.push_back(model_addr);
            if (value !== model_mem[model_addr])
              fail($sformatf(
                   "%s: byte %0d from 0x%04h is 0x%02h, expected 0x%02h",
                   tr.label,
                   i,
                   model_addr,
                   value,
                   model_mem[model_addr]
                   ));
            model_addr++;
          end
        end

        bus_stop();
        check_accesses(tr.label);
        transactions_done++;
      end
    end
  end

  // Queue one transaction and wait for it
  task automatic run_transaction(transaction_c tr);
    int ticket = transactions_issued;
    transactions_issued++;
    transaction_queue.push_back(tr);
    while (transactions_done <= ticket) @(posedge clk);
  endtask

  task automatic i2c_write(logic [6:0] device, int address_bytes, logic [15:0] address,
                           logic [7:0] data[$], bit expect_ack, string label);
    transaction_c tr = new();
    tr.read = 1'b0;
    tr.device = device;
    tr.address_bytes = address_bytes;
    tr.address = address;
    tr.data = data;
    tr.expect_ack = expect_ack;
    tr.label = label;
    run_transaction(tr);
  endtask

  task automatic i2c_read(logic [6:0] device, bit set_address, logic [15:0] address, int count,
                          bit expect_ack, string label);
    transaction_c tr = new();
    tr.read = 1'b1;
    tr.device = device;
    tr.address_bytes = set_address ? 2 : 0;
    tr.address = address;
    tr.count = count;
    tr.expect_ack = expect_ack;
    tr.label = label;
    run_transaction(tr);
  endtask

  function automatic void random_data(int count, ref logic [7:0] data[$]);
    data.delete();
    repeat (count) data.push_back(8'($urandom));
  endfunction

  function automatic logic [6:0] other_address();
    logic [6:0] other;
    do other = 7'($urandom); while (other == target_address);
    return other;
  endfunction

  // Reset the target; initialization runs for init_cycles after it
  task automatic reset_target(int cycles, int init_cycles);
    rst_want  = 1'b1;
    init_want = 1'b1;
    tick(cycles);
    rst_want  = 1'b0;
    init_want = init_cycles > 0;
    if (init_cycles > 0)
      fork
        begin
          tick(init_cycles);
          init_want = 1'b0;
        end
      join_none
    model_addr = 16'd0;
  endtask

  task automatic wait_init();
    while (init_busy) @(posedge clk);
  endtask

  // Writes, reads with a repeated start and from the current address
  task automatic run_basic(string label);
    logic [7:0] data[$];
    logic [15:0] base = 16'($urandom);
    int count = $urandom_range(2, 4);
    $display("i2c: %s at %s%s", label, SPEED_NAME[speed], spikes ? " with spikes" : "");
    random_data(count, data);
    i2c_write(target_address, 2, base, data, 1'b1, {label, " write"});
    i2c_read(target_address, 1'b1, base, count, 1'b1, {label, " read back"});
    i2c_read(target_address, 1'b0, 16'd0, 2, 1'b1, {label, " read current"});
    i2c_write(other_address(), 2, 16'($urandom), data, 1'b0, {label, " other device write"});
    i2c_read(other_address(), 1'b0, 16'd0, 1, 1'b0, {label, " other device read"});
    i2c_write(target_address, 1, 16'($urandom), no_data, 1'b1, {label, " one address byte"});
    i2c_read(target_address, 1'b0, 16'd0, 1, 1'b1, {label, " read after one address byte"});
  endtask

  // Address wrap from 0xFFFF to 0x0000
  task automatic run_wrap();
    logic [7:0] data[$];
    $display("i2c: address wrap at %s", SPEED_NAME[speed]);
    random_data(4, data);
    i2c_write(target_address, 2, 16'hFFFE, data, 1'b1, "wrap write");
    i2c_read(target_address, 1'b1, 16'hFFFF, 3, 1'b1, "wrap read");
  endtask

  // No acknowledge during initialization, from the first cycle after reset
  task automatic run_init();
    logic [7:0] data[$];
    $display("i2c: start in the first cycle after reset, initialization running");
    random_data(2, data);
    reset_target(5, INIT_CYCLES);
    i2c_write(target_address, 2, 16'h1234, data, 1'b0, "write during initialization");
    wait_init();
    i2c_read(target_address, 1'b0, 16'd0, 2, 1'b1, "read after initialization");

    $display("i2c: start in the first cycle after reset, no initialization");
    reset_target(3, 0);
    i2c_write(target_address, 2, 16'h4321, data, 1'b1, "write right after reset");
  endtask

  // Timeouts with SCL low inside a byte, with SDA pulled, and with SCL high
  task automatic run_timeout();
    bit ack;
    logic seen;
    logic [7:0] value;
    int stall_start;

    $display("i2c: timeout inside a register address byte");
    bus_start();
    send_byte({target_address, 1'b0}, ack);
    clock_bit(1'b1, seen);
    clock_bit(1'b0, seen);
    stall_start = cycle;
    wait_timeout("address byte stall");
    sda_want = 1'b0;
    tick(SCL_LOW[speed]);
    scl_want = 1'b1;
    tick(SCL_HIGH[speed]);
    sda_want = 1'b1;
    tick(SCL_LOW[speed] + SCL_HIGH[speed]);
    check_accesses("timeout in address byte");
    i2c_read(target_address, 1'b0, 16'd0, 1, 1'b1, "read after the timeout");

    $display("i2c: timeout with SDA pulled by a data bit");
    model_mem[model_addr] = 8'h00;
    stub_mem[model_addr]  = 8'h00;
    bus_start();
    send_byte({target_address, 1'b1}, ack);
    expect_read_addr.push_back(model_addr);
    model_addr++;
    clock_bit(1'b1, seen);
    scl_want = 1'b0;
    while (!i2c_sda_oe && cycle - last_scl_fall < SCL_LOW[speed]) @(posedge clk);
    if (!i2c_sda_oe) fail("data bit 0 not driven before the stall");
    wait_timeout("data bit stall");
    if (i2c_sda_oe) fail("SDA still pulled after the timeout");
    bus_stop();
    check_accesses("timeout in data byte");

    $display("i2c: timeout with SCL high in the acknowledge");
    bus_start();
    send_byte({target_address, 1'b0}, ack);
    for (int i = 7; i >= 0; i--) clock_bit(1'b0, seen);
    bus_op(OP_BIT_HOLD_HIGH, 1'b1, seen);
    if (!i2c_sda_oe || seen) fail("acknowledge not driven before the stall");
    wait_timeout("acknowledge stall");
    tick(SCL_LOW[speed] + SCL_HIGH[speed]);
    check_accesses("timeout in acknowledge");
    i2c_read(target_address, 1'b0, 16'd0, 1, 1'b1, "read after the acknowledge timeout");
  endtask

  // Wait for the timeout and check its time against the last SCL edge
  task automatic wait_timeout(string label);
    int count_before = timeouts_seen;
    int waited = 0;
    while (timeouts_seen == count_before && waited < TIMEOUT_CYCLES + 1000) begin
      @(posedge clk);
      waited++;
    end
    expect_timeouts++;
    if (timeouts_seen == count_before) fail($sformatf("%s: no timeout", label));
    else if (last_timeout - last_scl_edge < TIMEOUT_CYCLES ||
             last_timeout - last_scl_edge > TIMEOUT_CYCLES + TIMEOUT_SLACK)
      fail($sformatf(
           "%s: timeout %0d cycles after the last SCL edge", label, last_timeout - last_scl_edge));
    tick(2);
  endtask

  // Long transfer at 100 kHz: a busy bus never times out
  task automatic run_long();
    logic [7:0] data[$];
    $display("i2c: 14-byte write at 100 kHz, longer than the timeout");
    random_data(14, data);
    i2c_write(target_address, 2, 16'($urandom), data, 1'b1, "long write");
  endtask

  // Reset while SDA is pulled and while a register read is in flight
  task automatic run_reset_mid();
    bit ack;
    logic seen;
    logic [7:0] data[$];
    $display("i2c: reset while the target pulls SDA");
    model_mem[model_addr] = 8'h00;
    stub_mem[model_addr]  = 8'h00;
    bus_start();
    send_byte({target_address, 1'b1}, ack);
    expect_read_addr.push_back(model_addr);
    clock_bit(1'b1, seen);
    scl_want = 1'b0;
    while (!i2c_sda_oe && cycle - last_scl_fall < SCL_LOW[speed]) @(posedge clk);
    if (!i2c_sda_oe) fail("data bit 0 not driven before the reset");
    reset_target(4, 600);
    bus_stop();
    wait_init();
    check_accesses("reset while pulling SDA");
    i2c_read(target_address, 1'b0, 16'd0, 2, 1'b1, "read from address 0 after reset");

    $display("i2c: reset while a register read is in flight");
    random_data(1, data);
    i2c_write(target_address, 2, 16'h0100, data, 1'b1, "set address before reset");
    bus_start();
    send_byte({target_address, 1'b1}, ack);
    expect_read_addr.push_back(model_addr);
    for (int i = 7; i >= 0; i--) clock_bit(1'b1, seen);
    fork
      begin
        while (!reg_rd_valid) @(posedge clk);
        expect_read_addr.push_back(model_addr + 16'd1);
        reset_target(2, 600);
      end
    join_none
    clock_bit(1'b0, seen);
    bus_stop();
    wait_init();
    check_accesses("reset with a read in flight");
    i2c_read(target_address, 1'b0, 16'd0, 1, 1'b1, "read after the second reset");
  endtask

  // Strap pins changed after initialization, during reset and during initialization
  task automatic run_strap();
    logic [7:0] data[$];
    logic [6:0] captured = target_address;
    logic [6:0] moved;
    logic [6:0] late;

    do moved = 7'($urandom_range(8, 119)); while (moved == captured);
    do late = 7'($urandom_range(8, 119)); while (late == captured || late == moved);
    random_data(2, data);

    $display("i2c: strap pins moved from 0x%02h to 0x%02h after initialization", captured, moved);
    target_address = moved;
    tick(20);
    i2c_write(moved, 2, 16'($urandom), data, 1'b0, "write to the moved strap value");
    i2c_read(captured, 1'b0, 16'd0, 2, 1'b1, "read at the captured address");
    i2c_write(captured, 2, 16'($urandom), data, 1'b1, "write at the captured address");

    $display("i2c: reset with the strap pins at 0x%02h", moved);
    reset_target(4, 300);
    wait_init();
    i2c_write(moved, 2, 16'($urandom), data, 1'b1, "write at the address captured in reset");
    i2c_read(moved, 1'b0, 16'd0, 2, 1'b1, "read at the address captured in reset");
    i2c_read(captured, 1'b0, 16'd0, 1, 1'b0, "read at the address before the reset");

    $display("i2c: strap pins moved to 0x%02h during initialization", late);
    reset_target(3, 900);
    tick(400);
    target_address = late;
    wait_init();
    target_address = captured;
    tick(20);
    i2c_write(late, 2, 16'($urandom), data, 1'b1, "write at the address of the end of initialization");
    i2c_read(moved, 1'b0, 16'd0, 1, 1'b0, "read at the address of the reset");
    i2c_read(captured, 1'b0, 16'd0, 1, 1'b0, "read at the address set after initialization");
    i2c_read(late, 1'b0, 16'd0, 2, 1'b1, "read at the captured address after the pins moved");

    // Leave the pins and the captured address equal for the tests that follow
    reset_target(5, 200);
    wait_init();
    i2c_read(captured, 1'b0, 16'd0, 1, 1'b1, "read at the restored strap address");
  endtask

  // Random mix of transactions, speeds and spikes
  task automatic run_random(int count);
    logic [7:0] data[$];
    $display("i2c: %0d random transactions", count);
    for (int n = 0; n < count; n++) begin
      speed  = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 2);
      spikes = 1'($urandom);
      random_data($urandom_range(1, 4), data);
      case ($urandom_range(
          0, 5
      ))
        0, 1: i2c_write(target_address, 2, 16'($urandom), data, 1'b1, "random write");
        2: i2c_read(target_address, 1'b1, 16'($urandom), data.size(), 1'b1, "random read");
        3: i2c_read(target_address, 1'b0, 16'd0, data.size(), 1'b1, "random current read");
        4: i2c_write(target_address, 1, 16'($urandom), no_data, 1'b1, "random one address byte");
        default: i2c_write(other_address(), 2, 16'($urandom), data, 1'b0, "random other device");
      endcase
      if ((n + 1) % 10 == 0) $display("i2c: %0d random transactions, %0d errors", n + 1, errors);
    end
  endtask

  initial begin
    static int seed = 1;
    static int random_count = 30;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + 1000 * BUILD));
    else void'($urandom(seed + 1000 * BUILD));
    void'($value$plusargs("transactions=%d", random_count));
    target_address = 7'($urandom_range(8, 119));
    for (int a = 0; a < 65536; a++) begin
      stub_mem[a]  = 8'($urandom);
      model_mem[a] = stub_mem[a];
    end
    $display("tb_i2c: build %0d, seed %0d, target address 0x%02h", BUILD, seed, target_address);

    reset_target(5, 200);
    wait_init();
    tick(100);

    for (int s = 0; s < SPEEDS; s++) begin
      speed  = s;
      spikes = 1'b0;
      run_basic("basic");
      spikes = 1'b1;
      run_basic("spikes");
    end
    spikes = 1'b0;
    run_wrap();
    run_init();
    speed = 0;
    run_long();
    speed = 2;
    run_timeout();
    speed = 1;
    run_reset_mid();
    run_strap();
    run_random(random_count);

    $display("i2c: %0d bytes, %0d spikes, %0d timeouts, %0d vote corrections, %0d cycles",
             bytes_sent, spike_count, timeouts_seen, mismatches_seen, cycle);
    $display("i2c: writes reached the bus %0d to %0d cycles after the SCL rising edge",
             write_delay_min, write_delay_max);
    $display("i2c: SDA changed %0d to %0d cycles after the SCL falling edge", drive_delay_min,
             drive_delay_max);
    if (mismatches_seen != 0) fail("vote corrections without an upset");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "i2c test failed");
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL cycle limit reached");
      $fatal(1, "i2c test hung");
    end
  end

endmodule
