// Design and models of the top-level testbenches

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
wire [NUM_PORTS-1:0] s_hit_pair;
wire [NUM_PORTS*12-1:0] s_hit_bcid;
wire [NUM_PORTS*3-1:0] s_hit_bcr;
wire [LINK_W-1:0] m_link_data;
wire i2c_sda_oe;
wire i2c_scl;
wire i2c_sda;
wire cal_pulse;
wire s_fcmd_valid;
wire [7:0] s_fcmd_data;

// Design under test
// The netlist has its sizes fixed at synthesis and takes no parameters, so
// its ports are joined by name with .* to keep one port list for both.
`ifdef MSF_GATES
msf_top dut (
    .i2c_addr(I2cAddress),
    .*
);
`else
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
    .i2c_addr(I2cAddress),
    .*
);
`endif

// Chamber front end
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
    .s_hit_pair(s_hit_pair),
    .s_hit_bcid(s_hit_bcid),
    .s_hit_bcr(s_hit_bcr)
);

// Slow control
msf_i2c_controller #(
    .TARGET_ADDRESS(I2cAddress)
) u_i2c (
    .clk(clk),
    .rst(rst),
    .cycle_count(cycle_count),
    .scl(i2c_scl),
    .sda(i2c_sda),
    .sda_oe(i2c_sda_oe)
);

// Fast commands
msf_fcmd_source u_fcmd (
    .clk(clk),
    .rst(rst),
    .cycle_count(cycle_count),
    .s_fcmd_valid(s_fcmd_valid),
    .s_fcmd_data(s_fcmd_data)
);

// Back-end receiver
msf_receiver #(
    .LINK_W(LINK_W),
    .NUM_SEGMENTS(NUM_SEGMENTS)
) u_receiver (
    .clk(clk),
    .rst(rst),
    .cycle_count(cycle_count),
    .m_link_data(m_link_data)
);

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

function automatic int random_range(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int per_mille);
  return ($urandom % 1000) < per_mille;
endfunction
