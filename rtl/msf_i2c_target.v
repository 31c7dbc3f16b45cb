// I2C target

`include "msf_defs.vh"

module msf_i2c_target #(
    parameter SCL_SAMPLES    = 19,
    parameter SDA_SAMPLES    = 22,
    parameter DRIVE_DELAY    = 90,
    parameter TIMEOUT_CYCLES = 360000
) (
    input                         clk,
    input                         rst,
    input                         init_busy,
    input                         i2c_scl,
    input                         i2c_sda,
    output                        i2c_sda_oe,
    input  [                 6:0] i2c_addr,
    output                        reg_wr_valid,
    output                        reg_rd_valid,
    output [ `MSF_REG_ADDR_W-1:0] reg_addr,
    output [                 7:0] reg_wr_data,
    input  [                 7:0] reg_rd_data,
    input                         reg_rd_done,
    output                        timeout_valid,
    output [`MSF_VOTES_I2C_W-1:0] vote_mismatch_count
);

  localparam ADDR_W = `MSF_REG_ADDR_W;
  localparam NUM_VOTED = 9;
  localparam VOTES_W = `MSF_VOTES_I2C_W;
  localparam DELAY_W = $clog2(DRIVE_DELAY + 1);
  localparam TIMER_W = $clog2(TIMEOUT_CYCLES);

  // Transaction states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] IDLE = 3'd0;
  localparam [STATE_W-1:0] ADDRESS = 3'd1;
  localparam [STATE_W-1:0] ACK_READ = 3'd2;
  localparam [STATE_W-1:0] ACK_WRITE = 3'd3;
  localparam [STATE_W-1:0] ADDR_HIGH = 3'd4;
  localparam [STATE_W-1:0] ADDR_LOW = 3'd5;
  localparam [STATE_W-1:0] WRITE = 3'd6;
  localparam [STATE_W-1:0] READ = 3'd7;

  // Rising edges seen in the current byte
  localparam BITS_W = 4;
  localparam [BITS_W-1:0] BYTE_DONE = 4'd8;
  localparam [BITS_W-1:0] ACK_DONE = 4'd9;

  // Filtered lines
  wire                 scl_sync;
  wire                 sda_sync;
  wire                 scl;
  wire                 scl_rise;
  wire                 scl_fall;
  wire                 sda;
  wire                 sda_rise;
  wire                 sda_fall;
  wire                 scl_mismatch;
  wire                 sda_mismatch;

  // Voted state
  wire [  STATE_W-1:0] state_reg;
  wire [   BITS_W-1:0] bits_reg;
  wire [          7:0] shift_reg;
  wire [          7:0] high_reg;
  wire [   ADDR_W-1:0] address_reg;
  wire [  DELAY_W-1:0] delay_reg;
  wire                 plan_reg;
  wire                 oe_reg;
  wire [  TIMER_W-1:0] timer_reg;
  wire                 write_reg;
  wire                 read_reg;
  wire                 timeout_reg;
  reg  [  STATE_W-1:0] state_next;
  reg  [   BITS_W-1:0] bits_next;
  reg  [          7:0] shift_next;
  reg  [          7:0] high_next;
  reg  [   ADDR_W-1:0] address_next;
  reg  [  DELAY_W-1:0] delay_next;
  reg                  plan_next;
  reg                  oe_next;
  reg  [  TIMER_W-1:0] timer_next;
  reg                  write_next;
  reg                  read_next;
  reg                  timeout_next;
  wire [NUM_VOTED-1:0] unit_mismatch;
  wire [  VOTES_W-1:0] mismatch_sum;
  reg  [  VOTES_W-1:0] vote_mismatch_count_reg;

  // Strap address
  wire [          6:0] strap_sync;
  reg  [          6:0] strap_prev_reg;
  wire                 strap_stable;
  wire                 strap_load;
  wire                 strap_valid_reg;
  wire [          6:0] strap_address_reg;

  // Bus conditions
  wire                 start;
  wire                 stop;
  wire                 activity;
  wire                 address_match;
  wire                 timeout;

  // Synchronize both lines
  msf_sync #(
      .WIDTH      (2),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in({i2c_scl, i2c_sda}),
      .sync_out({scl_sync, sda_sync})
  );

  // The strap synchronizer and its compare stage are not reset, so that they
  // hold pin samples in the first cycle after reset.
  msf_sync #(
      .WIDTH      (7),
      .RESET_VALUE(1'b0)
  ) u_strap_sync (
      .clk     (clk),
      .rst     (1'b0),
      .async_in(i2c_addr),
      .sync_out(strap_sync)
  );

  always @(posedge clk) begin
    strap_prev_reg <= strap_sync;
  end

  // Capture the address after reset and through initialization. Two equal
  // samples are required, because an upset in a synchronizer stage during the
  // last capture would otherwise change the address until the next reset.
  assign strap_stable = strap_sync == strap_prev_reg;
  assign strap_load   = (init_busy || !strap_valid_reg) && strap_stable;

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_strap (
      .clk     (clk),
      .rst     (rst),
      .en      (strap_load),
      .d       ({1'b1, strap_sync}),
      .q       ({strap_valid_reg, strap_address_reg}),
      .mismatch(unit_mismatch[7])
  );

  // SDA takes a longer window than SCL, so that data changed right after the
  // SCL falling edge is never seen while SCL is still high. This stands in for
  // the hold time the bus does not guarantee.
  msf_i2c_filter #(
      .SAMPLES(SCL_SAMPLES)
  ) u_scl_filter (
      .clk     (clk),
      .rst     (rst),
      .line_in (scl_sync),
      .level   (scl),
      .rise    (scl_rise),
      .fall    (scl_fall),
      .mismatch(scl_mismatch)
  );

  msf_i2c_filter #(
      .SAMPLES(SDA_SAMPLES)
  ) u_sda_filter (
      .clk     (clk),
      .rst     (rst),
      .line_in (sda_sync),
      .level   (sda),
      .rise    (sda_rise),
      .fall    (sda_fall),
      .mismatch(sda_mismatch)
  );

  // Detect start, stop and a stalled bus
  assign start = sda_fall && scl;
  assign stop = sda_rise && scl;
  assign activity = scl_rise || scl_fall || start || stop;
  assign address_match = strap_valid_reg && shift_reg[7:1] == strap_address_reg;
  assign timeout = state_reg != IDLE && !activity && timer_reg == TIMEOUT_CYCLES - 1;

  // Next transaction state
  always @* begin
    state_next   = state_reg;
    bits_next    = bits_reg;
    shift_next   = shift_reg;
    high_next    = high_reg;
    address_next = address_reg;
    delay_next   = delay_reg;
    plan_next    = plan_reg;
    oe_next      = oe_reg;
    write_next   = 1'b0;
    read_next    = 1'b0;
    timeout_next = 1'b0;

    // Step the register address after each access
    if (write_reg || read_reg) begin
      address_next = address_reg + 1'b1;
    end

    // Change SDA about 310 ns after the SCL falling edge at the pin. That
    // covers the 300 ns internal hold time the bus standard asks of a
    // transmitter, and the data is still valid within 450 ns at 1 MHz.
    if (delay_reg != {DELAY_W{1'b0}} && !scl) begin
      delay_next = delay_reg - 1'b1;
      if (delay_reg == 1) begin
        oe_next = plan_reg;
      end
    end

    if (start) begin
      state_next = ADDRESS;
      bits_next  = {BITS_W{1'b0}};
    end else if (stop) begin
      state_next = IDLE;
      bits_next  = {BITS_W{1'b0}};
    end else if (scl_rise) begin
      // A controller that cut the low period short leaves SDA as it was
      delay_next = {DELAY_W{1'b0}};

      // Sample a bit or the acknowledge
      if (state_reg != IDLE) begin
        if (bits_reg < BYTE_DONE) begin
          shift_next = {shift_reg[6:0], sda};
          bits_next  = bits_reg + 1'b1;
        end else if (bits_reg == BYTE_DONE) begin
          bits_next = ACK_DONE;
          if (state_reg == WRITE) begin
            write_next = 1'b1;
          end
          if (state_reg == READ) begin
            if (sda) begin
              state_next = IDLE;
            end else begin
              read_next = 1'b1;
            end
          end
        end
      end
    end else if (scl_fall) begin
      delay_next = DRIVE_DELAY;
      plan_next  = 1'b0;
      case (bits_reg)
        // Acknowledge a received byte
        BYTE_DONE: begin
          case (state_reg)
            ADDRESS: begin
              if (address_match) begin
                plan_next  = 1'b1;
                state_next = shift_reg[0] ? ACK_READ : ACK_WRITE;
                read_next  = shift_reg[0];
              end else begin
                state_next = IDLE;
              end
            end
            ADDR_HIGH: begin
              plan_next = 1'b1;
              high_next = shift_reg;
            end
            ADDR_LOW: begin
              plan_next    = 1'b1;
              address_next = {high_reg, shift_reg};
            end
            WRITE:   plan_next = 1'b1;
            default: plan_next = 1'b0;
          endcase
        end

        // Move to the next byte
        ACK_DONE: begin
          bits_next = {BITS_W{1'b0}};
          case (state_reg)
            ACK_READ, READ: begin
              state_next = READ;
              plan_next  = !shift_reg[7];
            end
            ACK_WRITE: state_next = ADDR_HIGH;
            ADDR_HIGH: state_next = ADDR_LOW;
            ADDR_LOW:  state_next = WRITE;
            default:   state_next = state_reg;
          endcase
        end

        // Send the next data bit
        default: plan_next = state_reg == READ && !shift_reg[7];
      endcase
    end

    // Take a fetched byte
    if (reg_rd_done) begin
      shift_next = reg_rd_data;
    end

    // Restart the timeout on every bus event
    if (state_reg == IDLE || activity) begin
      timer_next = {TIMER_W{1'b0}};
    end else begin
      timer_next = timer_reg + 1'b1;
    end

    // Release the bus after a stall
    if (timeout) begin
      state_next   = IDLE;
      bits_next    = {BITS_W{1'b0}};
      delay_next   = {DELAY_W{1'b0}};
      plan_next    = 1'b0;
      oe_next      = 1'b0;
      timer_next   = {TIMER_W{1'b0}};
      timeout_next = 1'b1;
    end

    // Hold everything during initialization
    if (init_busy) begin
      state_next   = IDLE;
      bits_next    = {BITS_W{1'b0}};
      shift_next   = 8'd0;
      high_next    = 8'd0;
      address_next = {ADDR_W{1'b0}};
      delay_next   = {DELAY_W{1'b0}};
      plan_next    = 1'b0;
      oe_next      = 1'b0;
      timer_next   = {TIMER_W{1'b0}};
      write_next   = 1'b0;
      read_next    = 1'b0;
      timeout_next = 1'b0;
    end
  end

  // Voted registers
  msf_tmr_reg #(
      .WIDTH(STATE_W + BITS_W)
  ) u_control (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({state_next, bits_next}),
      .q       ({state_reg, bits_reg}),
      .mismatch(unit_mismatch[0])
  );

  msf_tmr_reg #(
      .WIDTH(8)
  ) u_shift (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (shift_next),
      .q       (shift_reg),
      .mismatch(unit_mismatch[1])
  );

  msf_tmr_reg #(
      .WIDTH(8 + ADDR_W)
  ) u_address (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({high_next, address_next}),
      .q       ({high_reg, address_reg}),
      .mismatch(unit_mismatch[2])
  );

  msf_tmr_reg #(
      .WIDTH(DELAY_W + 2)
  ) u_drive (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({delay_next, plan_next, oe_next}),
      .q       ({delay_reg, plan_reg, oe_reg}),
      .mismatch(unit_mismatch[3])
  );

  msf_tmr_reg #(
      .WIDTH(TIMER_W)
  ) u_timer (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (timer_next),
      .q       (timer_reg),
      .mismatch(unit_mismatch[4])
  );

  msf_tmr_reg #(
      .WIDTH(3)
  ) u_request (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({write_next, read_next, timeout_next}),
      .q       ({write_reg, read_reg, timeout_reg}),
      .mismatch(unit_mismatch[5])
  );

  assign unit_mismatch[6] = scl_mismatch;
  assign unit_mismatch[8] = sda_mismatch;

  // Count the corrected registers, reported one cycle later
  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits (unit_mismatch),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign i2c_sda_oe = oe_reg;
  assign reg_wr_valid = write_reg;
  assign reg_rd_valid = read_reg;
  assign reg_addr = address_reg;
  assign reg_wr_data = shift_reg;
  assign timeout_valid = timeout_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
