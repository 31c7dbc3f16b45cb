// I2C controller model

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

module msf_i2c_controller #(
    parameter bit [6:0] TARGET_ADDRESS = 7'h2A
) (
    input              clk,
    input              rst,
    input       [31:0] cycle_count,
    output wire        scl,
    output wire        sda,
    input              sda_oe
);

  import msf_tb_pkg::*;

  // Settings a test may change
  bit [6:0] target_address = TARGET_ADDRESS;
  int speed_khz = 1000;
  bit verbose = 1;
  bit log_records = 1;
  real data_hold_ns = 100.0;
  int glitch_per_mille = 0;
  real glitch_ns = 40.0;
  int stall_after_byte = -1;
  real stall_ns = 0.0;
  bit hold_scl = 0;

  // Bit timing in ns, from the I2C specification minima
  real t_high;
  real t_low;
  real t_su_dat;
  real t_hd_sta;
  real t_su_sta;
  real t_su_sto;
  real t_buf;
  real t_vd_dat;

  // Open-drain lines, each pulled up unless someone pulls it low
  bit scl_low = 0;
  bit sda_low = 0;
  bit scl_glitch = 0;
  bit sda_glitch = 0;

  assign scl = !scl_low ^ scl_glitch;
  assign sda = (!sda_low && !sda_oe) ^ sda_glitch;

  // Controller state
  bit busy = 0;
  bit bus_active = 0;
  bit target_drives = 0;
  int byte_index;
  int current_address = 0;
  int rise_cycle = 0;
  bit stalled = 0;
  realtime scl_fall_time = 0;
  realtime oe_change_time = 0;

  // Results for the test
  int transactions = 0;
  int bytes_written = 0;
  int bytes_read = 0;
  int nacks = 0;
  int bus_errors = 0;

  initial set_speed(1000);

  // Select 100, 400 or 1000 kHz
  function automatic void set_speed(int khz);
    real period;
    speed_khz = khz;
    period = 1.0e6 / real'(khz);
    case (khz)
      100: begin
        t_high = 4000.0;
        t_su_dat = 250.0;
        t_hd_sta = 4000.0;
        t_su_sta = 4700.0;
        t_su_sto = 4000.0;
        t_buf = 4700.0;
        t_vd_dat = 3450.0;
      end
      400: begin
        t_high = 600.0;
        t_su_dat = 100.0;
        t_hd_sta = 600.0;
        t_su_sta = 600.0;
        t_su_sto = 600.0;
        t_buf = 1300.0;
        t_vd_dat = 900.0;
      end
      1000: begin
        t_high = 260.0;
        t_su_dat = 50.0;
        t_hd_sta = 260.0;
        t_su_sta = 260.0;
        t_su_sto = 260.0;
        t_buf = 500.0;
        t_vd_dat = 450.0;
      end
      default: $fatal(1, "i2c: speed %0d kHz not supported", khz);
    endcase
    t_low = period - t_high;
  endfunction

  function automatic void bus_error(string message);
    bus_errors++;
    tb_error($sformatf("i2c: %s", message));
  endfunction

  function automatic string refusal(bit ok);
    return ok ? "" : ", not acknowledged";
  endfunction

  function automatic int current_xing();
    return int'(cycle_count) / XingCycles;
  endfunction

  // Watch the target's own drive on SDA
  always @(sda_oe) begin
    oe_change_time = $realtime;
    if (!scl_low && !scl_glitch && bus_active) bus_error("target changed SDA while SCL was high");
  end

  // Expect SDA released from the first cycle after reset is sampled
  bit rst_sampled = 0;

  always @(posedge clk) begin
    if (rst_sampled && rst && sda_oe) bus_error("target pulls SDA in reset");
    rst_sampled = rst;
  end

  // Wait a time in ns
  task automatic pause(real delay_ns);
    #(delay_ns * 1ns);
  endtask

  // Pulse one line for less than the target's filter length
  task automatic glitch(bit on_scl);
    if (on_scl) scl_glitch = 1;
    else sda_glitch = 1;
    pause(glitch_ns);
    scl_glitch = 0;
    sda_glitch = 0;
  endtask

  function automatic bit glitch_due();
    return glitch_per_mille > 0 && ($urandom % 1000) < glitch_per_mille;
  endfunction

  // Clock one bit out and return the line value sampled at the end of the high period
  // SDA changes data_hold_ns after SCL falls. A glitch goes on SCL in the low period or on
  // SDA in the high period, well clear of the edges.
  task automatic clock_bit(bit value, bit from_target, output bit sampled);
    realtime rise_time;
    pause(data_hold_ns);
    target_drives = from_target;
    sda_low = from_target ? 1'b0 : !value;
    pause((t_low - data_hold_ns) / 2.0);
    if (glitch_due()) glitch(1);
    pause((t_low - data_hold_ns) / 2.0);

    // Check the target's timing on its own bits
    rise_time = $realtime;
    if (from_target && oe_change_time > scl_fall_time) begin
      if (oe_change_time - scl_fall_time > t_vd_dat * 1ns) bus_error("target data valid too late");
      if (rise_time - oe_change_time < t_su_dat * 1ns) bus_error("target data setup too short");
    end
    scl_low = 0;
    rise_cycle = int'(cycle_count);
    pause(t_high / 2.0);
    if (glitch_due()) glitch(0);
    pause(t_high / 2.0 - glitch_ns);
    sampled = sda;
    if (!from_target && value && !sampled) bus_error("SDA held low while the controller sent 1");
    pause(glitch_ns);
    scl_low = 1;
    scl_fall_time = $realtime;
  endtask

  // Start or repeated start, leaving SCL low
  task automatic start_condition();
    if (bus_active) begin
      pause(data_hold_ns);
      sda_low = 0;
      pause(t_low - data_hold_ns);
      scl_low = 0;
      pause(t_su_sta);
    end else begin
      pause(t_buf);
    end
    bus_active = 1;
    sda_low = 1;
    pause(t_hd_sta);
    scl_low = 1;
    scl_fall_time = $realtime;
  endtask

  // Stop condition, leaving the bus free
  task automatic stop_condition();
    pause(data_hold_ns);
    sda_low = 1;
    pause(t_low - data_hold_ns);
    scl_low = 0;
    pause(t_su_sto);
    sda_low = 0;
    bus_active = 0;
    pause(t_buf);
  endtask

  // Hold SCL low after the chosen byte of a transaction, for stall_ns and while hold_scl is set
  task automatic stall_point();
    if (byte_index == stall_after_byte) begin
      if (verbose) $display("i2c: crossing %0d stall after byte %0d", current_xing(), byte_index);
      stalled = 1;
      if (stall_ns > 0.0) pause(stall_ns);
      while (hold_scl) pause(100.0);
      stalled = 0;

      // Time the target's next change from the end of the stall, because it may have
      // changed SDA during the stall
      scl_fall_time = $realtime;
    end
    byte_index++;
  endtask

  // Time from the end of a stall to the ninth SCL rising edge of the next byte, in ns
  function automatic real byte_time_ns();
    return 8.0 * (t_low + t_high) + t_low;
  endfunction

  // Send one byte and return the acknowledge
  task automatic send_byte(bit [7:0] value, output bit ack);
    bit sampled;
    for (int bit_index = 7; bit_index >= 0; bit_index--) clock_bit(value[bit_index], 0, sampled);
    clock_bit(1, 1, sampled);
    ack = !sampled;
    target_drives = 0;
    stall_point();
  endtask

  // Receive one byte and acknowledge it unless it is the last
  task automatic receive_byte(bit ack, output bit [7:0] value);
    bit sampled;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      clock_bit(1, 1, sampled);
      value[bit_index] = sampled;
    end
    clock_bit(!ack, 0, sampled);
    target_drives = 0;
    stall_point();
  endtask

  // Take the bus for one transaction
  task automatic acquire();
    while (busy) #(1us);
    busy = 1;
    byte_index = 0;
    transactions++;
  endtask

  task automatic release_bus();
    busy = 0;
  endtask

  // Log a byte at the ninth SCL rising edge of its transfer, a read with the bus speed
  function automatic void log_byte(string kind, int address, int value);
    if (log_records && log_fd != 0 && !rst) begin
      if (kind == "Q") begin
        $fdisplay(log_fd, "Q %0d %0d %0h %0h %0d", rise_cycle / XingCycles, rise_cycle % XingCycles,
                  address & 'hFFFF, value & 'hFF, speed_khz);
      end else begin
        $fdisplay(log_fd, "%s %0d %0d %0h %0h", kind, rise_cycle / XingCycles,
                  rise_cycle % XingCycles, address & 'hFFFF, value & 'hFF);
      end
    end
  endfunction

  // Send the target address and the register address; ok is low on a missing acknowledge
  task automatic address_phase(int address, output bit ok);
    bit ack;
    ok = 0;
    start_condition();
    send_byte({target_address, 1'b0}, ack);
    if (!ack) return;
    send_byte(8'(address >> 8), ack);
    if (!ack) return;
    send_byte(8'(address), ack);
    if (!ack) return;
    current_address = address & 'hFFFF;
    ok = 1;
  endtask

  // Write data bytes from a register address
  // write(address, data, ok): data is a queue of bytes sent to address, address + 1 and so
  // on in one transaction. ok is low when any byte was not acknowledged, and the
  // transaction then ends with a stop at that byte. Transactions from several processes
  // are taken one at a time.
  task automatic run_write(input int address, input bit [7:0] data[$], output bit ok);
    bit ack;
    acquire();
    address_phase(address, ok);
    for (int index = 0; ok && index < data.size(); index++) begin
      send_byte(data[index], ack);

      // Record the byte, which reaches the block at its ninth SCL rising edge
      if (ack) begin
        log_byte("S", current_address, data[index]);
        current_address = (current_address + 1) & 'hFFFF;
        bytes_written++;
      end else begin
        ok = 0;
      end
    end
    if (!ok) nacks++;
    stop_condition();
    if (verbose) begin
      $display("i2c: crossing %0d write %04h, %0d bytes%s", current_xing(), address & 'hFFFF,
               data.size(), refusal(ok));
    end
    release_bus();
  endtask

  // Write one byte
  task automatic write_byte(input int address, input int value, output bit ok);
    bit [7:0] data[$];
    data.push_back(8'(value));
    write(address, data, ok);
  endtask

  // Read bytes after a read header, the last one not acknowledged
  task automatic read_data(input int count, output bit [7:0] data[$], output bit ok);
    bit ack;
    bit [7:0] value;
    data.delete();
    send_byte({target_address, 1'b1}, ack);
    ok = ack;
    for (int index = 0; ok && index < count; index++) begin
      receive_byte(index < count - 1, value);
      data.push_back(value);
      log_byte("Q", current_address, value);
      current_address = (current_address + 1) & 'hFFFF;
      bytes_read++;
    end
  endtask

  // Read bytes from a register address: address write, repeated start, data
  // read(address, count, data, ok): data returns count bytes. ok is low when the target
  // did not acknowledge, and data then holds what was read before.
  task automatic run_read(input int address, input int count, output bit [7:0] data[$], output bit ok);
    acquire();
    data.delete();
    address_phase(address, ok);
    if (ok) begin
      start_condition();
      read_data(count, data, ok);
    end
    if (!ok) nacks++;
    stop_condition();
    if (verbose) begin
      $display("i2c: crossing %0d read %04h, %0d bytes%s", current_xing(), address & 'hFFFF, count,
               refusal(ok));
    end
    release_bus();
  endtask

  // Read bytes from the address the last transaction left
  task automatic run_read_current(input int count, output bit [7:0] data[$], output bit ok);
    int address = current_address;
    acquire();
    start_condition();
    read_data(count, data, ok);
    if (!ok) nacks++;
    stop_condition();
    if (verbose) begin
      $display("i2c: crossing %0d read %04h (current), %0d bytes%s", current_xing(), address,
               count, refusal(ok));
    end
    release_bus();
  endtask

  // Send only the target address and return its acknowledge
  task automatic run_probe(input bit [6:0] address, input bit read_bit, output bit ack);
    acquire();
    start_condition();
    send_byte({address, read_bit}, ack);
    stop_condition();
    if (verbose) $display("i2c: crossing %0d probe %02h %s", current_xing(), address, ack ? "ack" : "nack");
    release_bus();
  endtask

  // Send the target address and one register address byte, then stop
  task automatic run_write_address_byte(input int high_byte, output bit ok);
    bit ack;
    acquire();
    start_condition();
    send_byte({target_address, 1'b0}, ack);
    ok = ack;
    if (ack) begin
      send_byte(8'(high_byte), ack);
      ok = ack;
    end
    stop_condition();
    release_bus();
  endtask

  // Requests handed to the transaction process
  typedef enum int {
    OpWrite,
    OpRead,
    OpReadCurrent,
    OpProbe,
    OpWriteAddressByte
  } op_e;

  op_e request_op;
  int request_address;
  int request_count;
  bit request_read_bit;
  bit [7:0] request_data[$];
  bit [7:0] reply_data[$];
  bit reply_ok;
  bit request_valid = 0;
  bit reply_valid = 0;
  bit client_busy = 0;

  // Run every transaction in one process. Verilator inlines a task at each of
  // its call sites, so calling the bus tasks from one place keeps the
  // testbench small.
  initial begin
    forever begin
      wait (request_valid);
      request_valid = 0;
      reply_data.delete();
      case (request_op)
        OpWrite: run_write(request_address, request_data, reply_ok);
        OpRead: run_read(request_address, request_count, reply_data, reply_ok);
        OpReadCurrent: run_read_current(request_count, reply_data, reply_ok);
        OpProbe: run_probe(7'(request_address), request_read_bit, reply_ok);
        default: run_write_address_byte(request_address, reply_ok);
      endcase
      reply_valid = 1;
    end
  end

  // Hand a request to the transaction process and wait for its reply
  task automatic submit(input op_e op, input int address, input int count, input bit read_bit,
                        input bit [7:0] data[$], output bit [7:0] result[$], output bit ok);
    while (client_busy) #(1us);
    client_busy = 1;
    request_op = op;
    request_address = address;
    request_count = count;
    request_read_bit = read_bit;
    request_data = data;
    request_valid = 1;
    wait (reply_valid);
    reply_valid = 0;
    result = reply_data;
    ok = reply_ok;
    client_busy = 0;
  endtask

  // Public transactions, described at their run_ tasks
  task automatic write(input int address, input bit [7:0] data[$], output bit ok);
    bit [7:0] unused[$];
    submit(OpWrite, address, 0, 0, data, unused, ok);
  endtask

  task automatic read(input int address, input int count, output bit [7:0] data[$], output bit ok);
    bit [7:0] none[$];
    submit(OpRead, address, count, 0, none, data, ok);
  endtask

  task automatic read_current(input int count, output bit [7:0] data[$], output bit ok);
    bit [7:0] none[$];
    submit(OpReadCurrent, 0, count, 0, none, data, ok);
  endtask

  task automatic probe(input bit [6:0] address, input bit read_bit, output bit ack);
    bit [7:0] none[$];
    bit [7:0] unused[$];
    submit(OpProbe, int'(address), 0, read_bit, none, unused, ack);
  endtask

  task automatic write_address_byte(input int high_byte, output bit ok);
    bit [7:0] none[$];
    bit [7:0] unused[$];
    submit(OpWriteAddressByte, high_byte, 0, 0, none, unused, ok);
  endtask

  // Drop the bus in mid-transaction without a stop, as a controller reset would
  task automatic abandon();
    sda_low = 0;
    scl_low = 0;
    bus_active = 0;
    target_drives = 0;
    busy = 0;
    pause(t_buf);
  endtask

endmodule

/* verilator coverage_on */
