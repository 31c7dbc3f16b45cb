// Testbench upset injector

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

`include "msf_defs.vh"

package msf_upset_pkg;

  // Voted registers, enrolled by their checkers
  // Two request slots let two registers flip at the same clock edge.
  localparam int Slots = 2;
  string voted_path[$];
  int voted_width[$];
  int pending_register[Slots] = '{-1, -1};
  int pending_copy[Slots] = '{0, 0};
  int pending_bit[Slots] = '{0, 0};
  int differences_seen = 0;

  // RAMs, enrolled by their hooks
  string ram_path[$];
  int ram_width[$];
  int ram_depth[$];
  int pending_ram = -1;
  int pending_word = 0;
  int pending_ram_bit = 0;
  logic [255:0] flipped_word;

  // Port queues, enrolled by their hooks
  string queue_path[$];
  int pending_queue = -1;
  int unsigned pending_offset = 0;
  int pending_field_bit = 0;
  bit queue_flipped = 0;
  bit flipped_head = 0;
  int flipped_position = 0;
  int flipped_slot = 0;
  int flipped_level = 0;
  int flipped_used = 0;
  int flipped_pop = 0;
  string flipped_port;

  // Close marker whose parity is to be flipped while it waits behind the head
  int marker_queue = -1;
  int marker_seq = 0;
  int marker_flips = 0;

  // Entries seen leaving each port, and parity drops seen at the merge
  int pop_cycle[$];
  int pop_port[$];
  int pop_number[$];
  bit pop_bad[$];
  logic [63:0] pop_entry[$];
  int port_pops[$];
  int bad_heads_held = 0;
  int parity_drop_cycle[$];
  int intake_ports = 0;
  string port_path[$];

  // Voter lanes, enrolled by their hooks
  string lane_path[$];
  int pending_lane[Slots] = '{-1, -1};
  int pending_lane_field[Slots] = '{0, 0};
  int pending_lane_bit[Slots] = '{0, 0};
  int lane_stage[Slots] = '{0, 0};
  logic lane_stage_valid[Slots] = '{0, 0};

  // Closes issued by the merge
  int close_cycle[$];
  int close_seq[$];
  bit close_forced[$];

  function automatic int enroll(string path, int width);
    voted_path.push_back(path);
    voted_width.push_back(width);
    return voted_path.size() - 1;
  endfunction

  function automatic int enroll_queue(string path);
    queue_path.push_back(path);
    return queue_path.size() - 1;
  endfunction

  function automatic int enroll_ram(string path, int width, int depth);
    ram_path.push_back(path);
    ram_width.push_back(width);
    ram_depth.push_back(depth);
    return ram_path.size() - 1;
  endfunction

  function automatic int enroll_lane(string path);
    lane_path.push_back(path);
    return lane_path.size() - 1;
  endfunction

  function automatic int enroll_port(string path);
    port_path.push_back(path);
    port_pops.push_back(0);
    intake_ports++;
    return intake_ports - 1;
  endfunction

  // Port number N of a path through g_port[N], or -1
  function automatic int port_number(string path);
    string part = "g_port[";
    int value = -1;
    for (int i = 0; i + part.len() <= path.len(); i++) begin
      if (path.substr(i, i + part.len() - 1) != part) continue;
      value = 0;
      for (int j = i + part.len(); j < path.len() && path[j] >= "0" && path[j] <= "9"; j++) begin
        value = 10 * value + int'(path[j] - "0");
      end
      break;
    end
    return value;
  endfunction

  function automatic int find_port(string path);
    foreach (port_path[i]) if (port_path[i] == path) return i;
    return -1;
  endfunction

endpackage

// Flip hook for every RAM behind the wrapper
module msf_ram_upset_hook #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input clk
);

  int index;

  initial index = msf_upset_pkg::enroll_ram($sformatf("%m"), WIDTH, DEPTH);

  // Flip one stored bit and keep the word as it was before the flip
  always @(negedge clk) begin
    if (msf_upset_pkg::pending_ram == index) begin
      msf_upset_pkg::flipped_word = 256'(msf_ram_1r1w.mem[msf_upset_pkg::pending_word]);
      msf_ram_1r1w.mem[msf_upset_pkg::pending_word][msf_upset_pkg::pending_ram_bit] =
          ~msf_ram_1r1w.mem[msf_upset_pkg::pending_word][msf_upset_pkg::pending_ram_bit];
      msf_upset_pkg::pending_ram = -1;
    end
  end

endmodule

bind msf_ram_1r1w msf_ram_upset_hook #(
    .WIDTH($bits(mem[0])),
    .DEPTH($size(mem))
) u_upset_hook (
    .clk(clk)
);

// Flip hook for the port queues
// The flip lands in a protected field (bank, sequence, marker or parity) of a queued entry, in
// the merge's head register of the port for the entry at the head and in the array for the
// others, and the hook notes which pop of its port will carry the entry. The entry in the array
// at the read pointer is a dead copy of the head, so it is never picked.
module msf_queue_upset_hook #(
    parameter CENT_W = 12
) (
    input clk
);

  localparam ENTRY_W = `MSF_ENTRY_W(CENT_W);
  localparam FIELD_LSB = CENT_W + 1;
  localparam FIELD_BITS = 11;

  int index;
  int port;
  int level;
  int position;
  int slot;
  int field_bit;
  int head_lsb;
  string port_path;
  string suffix = ".u_queue.u_upset_hook";

  initial begin
    index = msf_upset_pkg::enroll_queue($sformatf("%m"));
    port_path = $sformatf("%m");
    port_path = port_path.substr(0, port_path.len() - suffix.len() - 1);
  end

  always @(negedge clk) begin
    if (msf_upset_pkg::pending_queue == index) begin
      level = int'(msf_port_queue.u_level.q);
      port = msf_upset_pkg::find_port(port_path);
      msf_upset_pkg::queue_flipped = 0;
      if (level >= 1 && port >= 0) begin
        position = int'(msf_upset_pkg::pending_offset % level);
        slot = (int'(msf_port_queue.u_rd_ptr.q) + position) % `MSF_FIFO_DEPTH;
        field_bit = FIELD_LSB + msf_upset_pkg::pending_field_bit % FIELD_BITS;

        // Flip the head register in the merge or an array entry behind it
        if (position == 0) begin
          head_lsb = ENTRY_W * msf_upset_pkg::port_number(port_path);
          msf_upset_pkg::flipped_word = 256'(tb_top.dut.u_merge.head_entry_reg[head_lsb+:ENTRY_W]);
          tb_top.dut.u_merge.head_entry_reg[head_lsb+field_bit] =
              ~tb_top.dut.u_merge.head_entry_reg[head_lsb+field_bit];
        end else begin
          msf_upset_pkg::flipped_word = 256'(msf_port_queue.mem[slot]);
          msf_port_queue.mem[slot][field_bit] = ~msf_port_queue.mem[slot][field_bit];
        end

        msf_upset_pkg::queue_flipped = 1;
        msf_upset_pkg::flipped_head = position == 0;
        msf_upset_pkg::flipped_position = position;
        msf_upset_pkg::flipped_slot = slot;
        msf_upset_pkg::flipped_level = level;
        msf_upset_pkg::flipped_used = (int'(msf_port_queue.u_wr_ptr.q) - int'(msf_port_queue.u_rd_ptr.q) +
                                       `MSF_FIFO_DEPTH) % `MSF_FIFO_DEPTH;
        msf_upset_pkg::flipped_pop = msf_upset_pkg::port_pops[port] + position;
        msf_upset_pkg::flipped_port = port_path;
      end
      msf_upset_pkg::pending_queue = -1;
    end

    // Flip the parity of a waiting close marker of the requested crossing
    if (msf_upset_pkg::marker_queue == index) begin
      level = int'(msf_port_queue.u_level.q);
      for (int offset = level - 1; offset >= 1; offset--) begin
        slot = (int'(msf_port_queue.u_rd_ptr.q) + offset) % `MSF_FIFO_DEPTH;
        if (msf_port_queue.mem[slot][FIELD_LSB+9] && msf_port_queue.mem[slot][FIELD_LSB+1+:8] ==
            8'(msf_upset_pkg::marker_seq) && msf_port_queue.mem[slot][FIELD_LSB+10] ==
            ^msf_port_queue.mem[slot][FIELD_LSB+9:FIELD_LSB]) begin
          msf_upset_pkg::flipped_word = 256'(msf_port_queue.mem[slot]);
          msf_port_queue.mem[slot][FIELD_LSB+10] = ~msf_port_queue.mem[slot][FIELD_LSB+10];
          port = msf_upset_pkg::find_port(port_path);
          msf_upset_pkg::flipped_pop = msf_upset_pkg::port_pops[port] + offset;
          msf_upset_pkg::flipped_slot = slot;
          msf_upset_pkg::flipped_level = level;
          msf_upset_pkg::flipped_port = port_path;
          msf_upset_pkg::marker_queue = -1;
          msf_upset_pkg::marker_flips++;
          break;
        end
      end
    end
  end

endmodule

bind msf_port_queue msf_queue_upset_hook #(
    .CENT_W($bits(mem[0]) - 12)
) u_upset_hook (
    .clk(clk)
);

// Entries leaving an intake port
module msf_entry_monitor #(
    parameter ENTRY_W = 24
) (
    input               clk,
    input               rst,
    input               head_valid,
    input               head_pop,
    input [ENTRY_W-1:0] head_entry
);

  localparam CENT_W = ENTRY_W - 12;

  int port;
  int cycle = 0;
  string port_path;
  string suffix = ".u_entry_monitor";
  wire parity_bad = head_entry[CENT_W+11] != ^head_entry[CENT_W+10:CENT_W+1];

  initial begin
    port_path = $sformatf("%m");
    port = msf_upset_pkg::enroll_port(port_path.substr(0, port_path.len() - suffix.len() - 1));
  end

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (head_valid && head_pop) begin
        msf_upset_pkg::pop_cycle.push_back(cycle);
        msf_upset_pkg::pop_port.push_back(port);
        msf_upset_pkg::pop_number.push_back(msf_upset_pkg::port_pops[port]);
        msf_upset_pkg::pop_bad.push_back(parity_bad);
        msf_upset_pkg::pop_entry.push_back(64'(head_entry));
        msf_upset_pkg::port_pops[port]++;
      end

      // Count heads with bad parity that the merge leaves in place
      if (head_valid && parity_bad && !head_pop) msf_upset_pkg::bad_heads_held++;
    end
  end

endmodule

// The head register of each port is in the merge
bind msf_intake_port msf_entry_monitor #(
    .ENTRY_W(ENTRY_W)
) u_entry_monitor (
    .clk(clk),
    .rst(rst),
    .head_valid(head_valid),
    .head_pop(head_pop),
    .head_entry(u_merge.head_entry_reg[PORT_INDEX*ENTRY_W+:ENTRY_W])
);

// Parity drops reported by the merge
module msf_parity_drop_monitor #(
    parameter COUNT_W = 3
) (
    input               clk,
    input               rst,
    input [COUNT_W-1:0] parity_drop_count
);

  int cycle = 0;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int drop = 0; drop < int'(parity_drop_count); drop++) begin
        msf_upset_pkg::parity_drop_cycle.push_back(cycle);
      end
    end
  end

endmodule

bind msf_merge msf_parity_drop_monitor #(
    .COUNT_W($bits(parity_drop_count))
) u_parity_drop_monitor (
    .clk(clk),
    .rst(rst),
    .parity_drop_count(parity_drop_count)
);

// Closes issued by the merge, normal and forced
module msf_close_monitor (
    input       clk,
    input       rst,
    input       m_close_valid,
    input [7:0] m_close_seq,
    input       forced_close_valid
);

  int cycle = 0;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (m_close_valid) begin
        msf_upset_pkg::close_cycle.push_back(cycle);
        msf_upset_pkg::close_seq.push_back(int'(m_close_seq));
        msf_upset_pkg::close_forced.push_back(forced_close_valid);
      end
    end
  end

endmodule

bind msf_merge msf_close_monitor u_close_monitor (
    .clk(clk),
    .rst(rst),
    .m_close_valid(m_close_valid),
    .m_close_seq(m_close_seq),
    .forced_close_valid(forced_close_valid)
);

// Flip hook for the parity-checked stage fields of a voter lane
// Field f of the list below takes one bit of one register, and the hook reports the stage's
// valid bit before the flip, so the injector names a crossing only for a live operation.
module msf_lane_upset_hook (
    input clk
);

  localparam int NumFields = 19;

  int index;
  int field;
  int bit_index;

  initial index = msf_upset_pkg::enroll_lane($sformatf("%m"));

  always @(negedge clk) begin
    for (int request = 0; request < msf_upset_pkg::Slots; request++) begin
      if (msf_upset_pkg::pending_lane[request] != index) continue;
      field = msf_upset_pkg::pending_lane_field[request] % NumFields;
      bit_index = msf_upset_pkg::pending_lane_bit[request];
      msf_upset_pkg::lane_stage[request] = field < 6 ? 0 : field < 14 ? 1 : 2;
      msf_upset_pkg::lane_stage_valid[request] = field < 6 ? msf_voter_lane.read_valid_reg :
          field < 14 ? msf_voter_lane.modify_valid_reg : msf_voter_lane.write_valid_reg;

      // Flip the chosen register bit
      case (field)
        0: msf_voter_lane.read_parity_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_parity_reg));
        1: msf_voter_lane.read_valid_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_valid_reg));
        2: msf_voter_lane.read_kind_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_kind_reg));
        3: msf_voter_lane.read_bank_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_bank_reg));
        4: msf_voter_lane.read_tag_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_tag_reg));
        5: msf_voter_lane.read_visit_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.read_visit_reg));
        6: msf_voter_lane.modify_parity_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_parity_reg));
        7: msf_voter_lane.modify_valid_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_valid_reg));
        8: msf_voter_lane.modify_kind_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_kind_reg));
        9: msf_voter_lane.modify_addr_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_addr_reg));
        10: msf_voter_lane.modify_bank_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_bank_reg));
        11: msf_voter_lane.modify_tag_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.modify_tag_reg));
        12:
        msf_voter_lane.modify_forward_write_reg ^=
            1'b1 << (bit_index % $bits(msf_voter_lane.modify_forward_write_reg));
        13:
        msf_voter_lane.modify_forward_hold_reg ^=
            1'b1 << (bit_index % $bits(msf_voter_lane.modify_forward_hold_reg));
        14: msf_voter_lane.write_parity_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.write_parity_reg));
        15: msf_voter_lane.write_valid_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.write_valid_reg));
        16: msf_voter_lane.write_kind_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.write_kind_reg));
        17: msf_voter_lane.write_addr_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.write_addr_reg));
        default: msf_voter_lane.write_bank_reg ^= 1'b1 << (bit_index % $bits(msf_voter_lane.write_bank_reg));
      endcase
      msf_upset_pkg::pending_lane[request] = -1;
    end
  end

endmodule

bind msf_voter_lane msf_lane_upset_hook u_lane_upset_hook (.clk(clk));

module msf_upset #(
    parameter integer NUM_LAYERS = 8,
    parameter integer NUM_STRIPS = 512,
    parameter integer NUM_SLOPES = 64,
    parameter integer NUM_BINS = 128
) (
    input        clk,
    input        rst,
    input [31:0] cycle_count
);

  import msf_tb_pkg::*;

  localparam int StripW = $clog2(NUM_STRIPS);
  localparam int CentW = StripW + 3;
  localparam int OffsetW = StripW + 4;
  localparam int BinW = $clog2(NUM_BINS);
  localparam int LayerW = $clog2(NUM_LAYERS);
  localparam int VoterGroups = (NUM_SLOPES + 7) / 8;
  localparam int VoterGroupsW = 7 * VoterGroups;
  localparam int MaskWords = 2 * NUM_LAYERS * NUM_STRIPS / 64;
  localparam int OffsetWords = 2 * NUM_LAYERS * NUM_SLOPES;
  localparam int CoefWords = 2 * (1 << NUM_LAYERS);
  localparam int MaskIndexW = $clog2(2 * MaskWords);
  localparam int OffsetIndexW = $clog2(OffsetWords);
  localparam int MaskCodeW = 32 + 7;
  localparam int OffsetCodeW = OffsetW + 6;
  localparam int CoefCodeW = 120 + 8;
  localparam int CellW = NUM_LAYERS + 8;
  localparam int AccWordW = 8 * CellW;
  localparam int TagLsb = NUM_LAYERS + 3;
  localparam int SpacingCycles = 3;
  localparam bit Large = NUM_LAYERS == 8;
  localparam int EntryW = `MSF_ENTRY_W(CentW);
  localparam int ParityBit = CentW + 11;
  localparam int MarkerBit = CentW + 10;
  localparam int SeqLsb = CentW + 2;
  localparam int PairEvery = 50;
  localparam int CheckCycles = 8;
  localparam int VoteDeadline = 90;
  localparam int CloseSlack = 3;
  localparam int NumLaneFields = 19;

  // Counter indices
  localparam int CntQueueDrops = 2;
  localparam int CntForcedCloses = 4;
  localparam int CntQueueParity = 6;
  localparam int CntPipeParity = 7;
  localparam int CntCellParity = 8;
  localparam int CntVoteMismatches = 9;
  localparam int CntEccCorrected = 10;
  localparam int CntEccUncorrectable = 11;
  localparam int CntVotesFirst = 20;
  localparam int CntVotesI2c = 29;
  localparam int CntVotesLast = 30;
  localparam int NumCounters = 32;

  typedef enum int {
    TableMaskEven,
    TableMaskOdd,
    TableOffset,
    TableCoef
  } table_t;
  localparam int NumTables = 4;

  // Voted register of the design document's tables
  typedef struct {
    string unit;
    string name;
    int width;
    int instances;
  } voted_entry_t;

  // Results
  bit active = 0;
  string mode;
  int planned = 0;
  int voted_injected = 0;
  int votes_expected[NumCounters];
  int table_injected = 0;
  int table_skipped = 0;
  int table_hits[NumTables][2];
  int cells_injected = 0;
  int cells_owned = 0;
  int entries_injected = 0;
  int stages_injected = 0;
  int stages_live = 0;
  int entries_missed = 0;
  int entry_kinds[2];
  int entry_places[2];
  int entry_cycle[$];
  int entry_pop[$];
  string entry_port[$];
  logic [63:0] entry_value[$];
  logic [63:0] entry_flip[$];
  string entry_note[$];
  int problems = 0;
  int counters_before[NumCounters];
  int differences_before = 0;

  // Upsets that land in pairs in one cycle
  int pairs_injected = 0;
  int pair_flips = 0;
  int pairs_short[NumCounters];
  int head_pairs = 0;
  int head_pairs_missed = 0;
  int head_pair_cycle[$];
  int stage_pairs = 0;

  // Sweeps dropped in consecutive cycles, in one lane and in two
  int sweep_doubles[2] = '{0, 0};
  int sweep_doubles_missed = 0;

  // Voted registers of the I2C target, flipped while registers are accessed
  bit i2c_stop = 0;
  int i2c_members[$];

  // Close markers dropped for bad parity
  int marker_xing[$];
  int marker_port[$];
  int marker_left[$];
  int markers_missed = 0;

  // Voted registers in injection order and the upsets each has taken
  voted_entry_t spec_voted[$];
  int voted_order[$];
  int voted_hits[$];
  int copy_hits[$];

  // Table words with an upset not yet scrubbed, keyed by table and word
  logic [255:0] clean_word[int];
  localparam int TableKey = 1 << 20;

  function automatic void problem(string message);
    problems++;
    tb_error($sformatf("upset: %s", message));
  endfunction

  function automatic int counter(int index);
    return int'(tb_top.dut.counters[16*index+:16]);
  endfunction

  // Entry monitor and queue hook of port N
  function automatic int monitor_of(int number);
    foreach (msf_upset_pkg::port_path[i]) if (msf_upset_pkg::port_number(msf_upset_pkg::port_path[i]) == number) return i;
    return -1;
  endfunction

  function automatic int queue_of(int number);
    foreach (msf_upset_pkg::queue_path[i]) if (msf_upset_pkg::port_number(msf_upset_pkg::queue_path[i]) == number) return i;
    return -1;
  endfunction

  function automatic int stage_of(int field);
    return field < 6 ? 0 : field < 14 ? 1 : 2;
  endfunction

  // Start counting upsets of one test
  function automatic void begin_mode(string name);
    active = 1;
    mode = name;
    foreach (votes_expected[i]) votes_expected[i] = 0;
    foreach (pairs_short[i]) pairs_short[i] = 0;
    foreach (counters_before[i]) counters_before[i] = counter(i);
    differences_before = msf_upset_pkg::differences_seen;
  endfunction

  function automatic bit contains(string text, string part);
    if (part.len() > text.len()) return 0;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  function automatic bit ends_with(string text, string part);
    if (part.len() > text.len()) return 0;
    return text.substr(text.len() - part.len(), text.len() - 1) == part;
  endfunction

  // Last component of a hierarchical name, without an index
  function automatic string last_component(string path);
    int start = 0;
    int stop;
    for (int i = 0; i < path.len(); i++) if (path[i] == ".") start = i + 1;
    stop = path.len() - 1;
    for (int i = start; i < path.len(); i++) begin
      if (path[i] == "[") begin
        stop = i - 1;
        break;
      end
    end
    return path.substr(start, stop);
  endfunction

  // Register name without the checker instance
  function automatic string register_path(string checker_path);
    string suffix = ".u_tmr_checker";
    if (!ends_with(checker_path, suffix)) return checker_path;
    return checker_path.substr(0, checker_path.len() - suffix.len() - 1);
  endfunction

  // Unit instance that holds a voted register, or an empty string
  function automatic string unit_of(string path, string name);
    string register = register_path(path);
    string parent;
    if (!ends_with(register, {".", name})) return "";
    parent = register.substr(0, register.len() - name.len() - 2);
    return last_component(parent);
  endfunction

  // Unit counter of a unit instance under msf_top
  function automatic int unit_counter(string unit);
    case (unit)
      "u_timer": return 20;
      "u_intake_port": return 21;
      "u_merge": return 22;
      "u_voter", "u_hitbuf": return 23;
      "u_collector": return 24;
      "u_fitter": return 25;
      "u_framer": return 26;
      "u_config": return 27;
      "u_fcmd", "u_watchdog": return 28;
      "u_i2c_target": return 29;
      "u_counters": return 30;
      default: return -1;
    endcase
  endfunction

  function automatic void add_voted(string unit, string name, int width, int instances = 1);
    voted_entry_t entry;
    entry.unit = unit;
    entry.name = name;
    entry.width = width;
    entry.instances = instances;
    spec_voted.push_back(entry);
  endfunction

  // List the voted registers of the design document, widths of this build
  // The port count comes from the entry monitors, one per intake port.
  function automatic void list_spec_voted();
    int ports = msf_upset_pkg::intake_ports;
    int port_w = (ports > 1) ? $clog2(ports) : 1;
    spec_voted.delete();
    if (ports == 0) problem("no intake port found");

    // Timer
    add_voted("u_timer", "u_phase", 4);
    add_voted("u_timer", "u_xing_start", 1);
    add_voted("u_timer", "u_seq", 8);
    add_voted("u_timer", "u_bcid", 12);
    add_voted("u_timer", "u_bcr_count", 3);
    add_voted("u_timer", "u_init_busy", 1);
    add_voted("u_timer", "u_first_live", 8);
    add_voted("u_timer", "u_history", 128);

    // Configuration
    add_voted("u_config", "u_request", 26);
    add_voted("u_config", "u_post", 25);
    add_voted("u_registers", "u_z_pos", 2 * NUM_LAYERS * 8);
    add_voted("u_registers", "u_threshold", 8);
    add_voted("u_registers", "u_cluster_width", 8);
    add_voted("u_registers", "u_road_width", 16);
    add_voted("u_registers", "u_min_layers", 8);
    add_voted("u_registers", "u_qual_layers", 8);
    add_voted("u_registers", "u_qual_chi2", 16);
    add_voted("u_registers", "u_orbit_length", 12);
    add_voted("u_registers", "u_bcr_value", 12);
    add_voted("u_registers", "u_cal_delay", 8);
    add_voted("u_registers", "u_watchdog", 8);
    add_voted("u_registers", "u_scrub", 1);
    add_voted("u_registers", "u_refused", 2);
    add_voted("u_registers", "u_stages", 16);
    add_voted("u_registers", "u_coef_stage", 112);
    add_voted("u_register_read", "u_read", Large ? 43 : 39);
    add_voted("u_register_read", "u_capture", 120);
    add_voted("u_epoch_control", "u_epoch", 22);
    add_voted("u_epoch_control", "u_xing_table", 96);
    add_voted("u_config", "u_report", 8);
    add_voted("u_tables", "u_mask_scrub_ptr", MaskIndexW);
    add_voted("u_tables", "u_mask_scrub_stage", MaskIndexW + 1);
    add_voted("u_tables", "u_offset_scrub_ptr", OffsetIndexW);
    add_voted("u_tables", "u_offset_scrub_stage", OffsetIndexW + 1);
    add_voted("u_tables", "u_mask_pending", MaskIndexW + 64);
    add_voted("u_tables", "u_offset_pending", 1 + OffsetIndexW + OffsetW);
    add_voted("u_coef", "u_init", Large ? 10 : 6);
    add_voted("u_coef", "u_copy", Large ? 27 : 15);
    add_voted("u_coef", "u_scrub", Large ? 29 : 17);
    add_voted("gen_counter", "u_count", 16, `MSF_NUM_COUNTERS);

    // I2C target
    add_voted("u_i2c_target", "u_strap", 8);
    add_voted("u_scl_filter", "u_state", 8);
    add_voted("u_sda_filter", "u_state", 8);
    add_voted("u_i2c_target", "u_control", 7);
    add_voted("u_i2c_target", "u_shift", 8);
    add_voted("u_i2c_target", "u_address", 24);
    add_voted("u_i2c_target", "u_drive", 9);
    add_voted("u_i2c_target", "u_timer", 19);
    add_voted("u_i2c_target", "u_request", 3);

    // Intake ports, two layers each
    add_voted("u_intake_port", "u_close_capture", 11, ports);
    add_voted("u_intake_port", "u_close_request", 10, ports);
    add_voted("u_intake_port", "u_close_build", 10, ports);
    add_voted("u_intake_port", "u_hit_capture", 16, ports);
    add_voted("u_intake_port", "u_hit_request", 9, ports);
    add_voted("u_intake_port", "u_hit_build", 9, ports);
    add_voted("gen_layer", "u_open", 16 + 2 * StripW, 2 * ports);
    add_voted("u_intake_port", "u_write_count", 3, ports);
    add_voted("u_intake_port", "u_write_marker", 5, ports);
    add_voted("u_drain", "u_track", 112, ports);
    add_voted("u_intake_port", "u_ready", 1, ports);
    add_voted("u_queue", "u_wr_ptr", 5, ports);
    add_voted("u_queue", "u_rd_ptr", 5, ports);
    add_voted("u_queue", "u_level", 6, ports);

    // Merge and voter
    add_voted("u_merge", "u_closed_through", 8);
    add_voted("u_merge", "u_pend", 9 * ports);
    add_voted("u_merge", "u_robin", 2 * port_w);
    add_voted("u_merge", "u_output", 32 + LayerW + CentW);
    add_voted("u_merge", "u_init_busy", 1);
    add_voted("u_merge", "u_resync_load", 1);
    add_voted("u_merge", "u_drained", ports);
    add_voted("u_merge", "u_deadline", 9);
    add_voted("u_voter", "u_visit_addr", BinW);
    add_voted("u_voter", "u_tick", 2);
    add_voted("u_voter", "u_credit", 7);
    add_voted("u_voter", "u_vote_stall", 1);
    add_voted("u_voter", "u_closed_through", 8);
    add_voted("u_voter", "u_open_tags", 64);
    add_voted("u_voter", "u_seq_pipe", 32);
    add_voted("u_voter", "u_close_pipe", 36);
    add_voted("u_voter", "u_table_err", 9);
    add_voted("u_voter", "u_group_cell", VoterGroupsW);
    add_voted("u_voter", "u_group_pipe", VoterGroupsW);
    add_voted("u_voter", "u_group_table", VoterGroupsW);
    add_voted("u_voter", "u_group_vote", VoterGroupsW);
    add_voted("u_voter", "u_own_votes", 5);
    add_voted("u_voter", "u_cell_total", 10);
    add_voted("u_voter", "u_pipe_total", 10);
    add_voted("u_voter", "u_table_total", 10);
    add_voted("u_voter", "u_vote_total", 10);
    add_voted("u_voter", "u_sweep_repeat", 7);
    add_voted("u_voter", "u_control", 3);
    add_voted("gen_group", "u_lane_control", 3 + BinW, VoterGroups);
    add_voted("u_lane", "u_offer_valid", 1, NUM_SLOPES);
    add_voted("u_hitbuf", "u_overflow", 9);
    add_voted("u_hitbuf", "u_resync_load", 1);

    // Collector, fitter and framer
    add_voted("u_collector", "u_close", 9);
    add_voted("u_collector", "u_resync_load", 1);
    add_voted("gen_lane_group", "u_lane_control", 8, VoterGroups);
    add_voted("u_collector", "u_snap", 9);
    add_voted("u_rank_engine", "u_list_crossing", 9);
    add_voted("gen_register", "u_level_crossing", 9, $clog2(NUM_SLOPES) - 1);
    add_voted("u_collector", "u_tag_valid", 8);
    add_voted("u_collector", "u_tag_seq", 64);
    add_voted("u_collector", "u_overflow", 9);
    add_voted("u_fitter", "u_read", 16);
    add_voted("u_fitter", "u_queue_left", 3);
    add_voted("u_fitter", "u_resync_load", 1);
    add_voted("u_framer", "u_align", 5);
    add_voted("u_framer", "u_fit_valid", 4);
    add_voted("u_framer", "u_fit_seq", 32);
    add_voted("u_framer", "u_init_busy", 1);
    add_voted("u_framer", "u_resync_load", 1);

    // Fast commands and watchdog
    add_voted("u_fcmd", "u_input", 9);
    add_voted("u_fcmd", "u_taken", 1);
    add_voted("u_fcmd", "u_slots", 10);
    add_voted("u_fcmd", "u_action", 5);
    add_voted("u_fcmd", "u_event", 5);
    add_voted("u_fcmd", "u_cal_wait", 9);
    add_voted("u_fcmd", "u_cal_pulse", 1);
    add_voted("u_fcmd", "u_cal_seq", 8);
    add_voted("u_fcmd", "u_init_busy", 1);
    add_voted("u_watchdog", "u_lag", 9);
    add_voted("u_watchdog", "u_closed_prev", 8);
    add_voted("u_watchdog", "u_rebase", 2);
    add_voted("u_watchdog", "u_stall", 2);
    add_voted("u_watchdog", "u_resync", 1);
    add_voted("u_watchdog", "u_init_busy", 1);
    add_voted("u_watchdog", "u_resync_load", 1);
  endfunction

  // Unit counter of an enrolled register, by the unit instance that holds it
  function automatic int register_unit(string path);
    string unit_names[12] = '{
        "u_timer",
        "u_hitbuf",
        "u_intake_port",
        "u_merge",
        "u_voter",
        "u_collector",
        "u_fitter",
        "u_framer",
        "u_config",
        "u_fcmd",
        "u_watchdog",
        "u_i2c_target"
    };
    string register = register_path(path);

    // Take the outermost unit instance below the design
    int best = -1;
    int best_position = register.len();
    foreach (unit_names[i]) begin
      string part = {".", unit_names[i]};
      for (int position = 0; position + part.len() <= register.len(); position++) begin
        if (register.substr(position, position + part.len() - 1) == part &&
            position + part.len() < register.len() &&
            (register[position+part.len()] == "." || register[position+part.len()] == "[")) begin
          if (position < best_position) begin
            best_position = position;
            best = unit_counter(unit_names[i]);
          end
          break;
        end
      end
    end
    if (best < 0 && contains(register, ".u_counters.")) best = 30;
    return best;
  endfunction

  // Match the enrolled registers against the design document
  function automatic void check_enrolled();
    int matched[$];
    int found;
    int listed = 0;
    foreach (msf_upset_pkg::voted_path[i]) matched.push_back(0);
    foreach (spec_voted[entry]) begin
      found = 0;
      listed += spec_voted[entry].instances;
      foreach (msf_upset_pkg::voted_path[i]) begin
        if (unit_of(msf_upset_pkg::voted_path[i], spec_voted[entry].name) == spec_voted[entry].unit)
        begin
          found++;
          matched[i]++;
          if (msf_upset_pkg::voted_width[i] != spec_voted[entry].width) begin
            problem($sformatf("%s is %0d bits, the design document gives %0d",
                              register_path(msf_upset_pkg::voted_path[i]),
                              msf_upset_pkg::voted_width[i], spec_voted[entry].width));
          end
        end
      end
      if (found != spec_voted[entry].instances) begin
        problem($sformatf("%0d voted registers %s.%s found, %0d expected", found,
                          spec_voted[entry].unit, spec_voted[entry].name,
                          spec_voted[entry].instances));
      end
    end
    foreach (msf_upset_pkg::voted_path[i]) begin
      if (matched[i] == 0) begin
        problem($sformatf("voted register %s is not in the design document",
                          register_path(msf_upset_pkg::voted_path[i])));
      end
      if (register_unit(msf_upset_pkg::voted_path[i]) < 0) begin
        problem($sformatf("no unit counter for %s", msf_upset_pkg::voted_path[i]));
      end
    end
    $display("upset: %0d voted registers enrolled, %0d listed in the design document",
             msf_upset_pkg::voted_path.size(), listed);
  endfunction

  // Shuffle the voted registers so each pass visits every one once
  function automatic void plan_voted();
    int pick;
    int swap;
    voted_order.delete();
    voted_hits.delete();
    copy_hits.delete();
    foreach (msf_upset_pkg::voted_path[i]) begin
      voted_order.push_back(i);
      voted_hits.push_back(0);
      copy_hits.push_back(0);
    end
    for (int i = voted_order.size() - 1; i > 0; i--) begin
      pick = $urandom % (i + 1);
      swap = voted_order[i];
      voted_order[i] = voted_order[pick];
      voted_order[pick] = swap;
    end
  endfunction

  function automatic int find_ram(string part);
    foreach (msf_upset_pkg::ram_path[i]) if (contains(msf_upset_pkg::ram_path[i], part)) return i;
    return -1;
  endfunction

  // Wait for the hooks to take a request
  task automatic wait_taken(ref int pending, input string what);
    for (int cycle = 0; cycle < 4 && pending != -1; cycle++) @(posedge clk);
    if (pending != -1) begin
      pending = -1;
      problem($sformatf("%s not taken by its hook", what));
    end
  endtask

  // Flip one bit of one copy of the next voted register in the plan
  // Each register takes copy a, b and c in turn on its successive passes.
  task automatic upset_voted();
    int index = voted_order[(voted_injected-pair_flips)%voted_order.size()];
    int unit = register_unit(msf_upset_pkg::voted_path[index]);
    int copy = voted_hits[index] % 3;
    int cycle;
    if (unit < 0) return;
    @(posedge clk);
    #1;
    cycle = int'(cycle_count);
    msf_upset_pkg::pending_copy[0] = copy;
    msf_upset_pkg::pending_bit[0] = $urandom % msf_upset_pkg::voted_width[index];
    msf_upset_pkg::pending_register[0] = index;
    wait_slots(msf_upset_pkg::voted_path[index]);
    voted_hits[index]++;
    copy_hits[index] |= 1 << copy;
    voted_injected++;
    votes_expected[unit]++;
    $fdisplay(log_fd, "V %0d %0d %0d", cycle, unit, index);
  endtask

  // Wait for the register hooks to take both request slots
  task automatic wait_slots(string what);
    for (int cycle = 0; cycle < 4; cycle++) begin
      if (msf_upset_pkg::pending_register[0] == -1 && msf_upset_pkg::pending_register[1] == -1) break;
      @(posedge clk);
    end
    foreach (msf_upset_pkg::pending_register[slot]) begin
      if (msf_upset_pkg::pending_register[slot] != -1) begin
        msf_upset_pkg::pending_register[slot] = -1;
        problem($sformatf("%s not taken by its hook", what));
      end
    end
  endtask

  // Flip two voted registers of one unit counter in the same cycle
  // The unit counter and VOTE_MISMATCHES must each grow by two.
  task automatic upset_voted_pair(int unit);
    string copy_names[3] = '{"a", "b", "c"};
    int members[$];
    int picked[2];
    int copy[2];
    int bit_index[2];
    int cycle;
    int unit_before;
    int total_before;
    int unit_grown;
    int total_grown;
    foreach (msf_upset_pkg::voted_path[i]) begin
      if (register_unit(msf_upset_pkg::voted_path[i]) == unit) members.push_back(i);
    end
    if (members.size() < 2) begin
      problem($sformatf("fewer than two voted registers count in counter %0d", unit));
      return;
    end
    picked[0] = members[$urandom%members.size()];
    do picked[1] = members[$urandom%members.size()]; while (picked[1] == picked[0]);

    // Flip both at the next falling edge
    @(posedge clk);
    #1;
    cycle = int'(cycle_count);
    unit_before = counter(unit);
    total_before = counter(CntVoteMismatches);
    foreach (picked[slot]) begin
      copy[slot] = $urandom % 3;
      bit_index[slot] = $urandom % msf_upset_pkg::voted_width[picked[slot]];
      msf_upset_pkg::pending_copy[slot] = copy[slot];
      msf_upset_pkg::pending_bit[slot] = bit_index[slot];
      msf_upset_pkg::pending_register[slot] = picked[slot];
    end
    wait_slots("voted pair");
    foreach (picked[slot]) $fdisplay(log_fd, "V %0d %0d %0d", cycle, unit, picked[slot]);
    voted_injected += 2;
    pair_flips += 2;
    votes_expected[unit] += 2;
    pairs_injected++;

    // Compare the growth of both counters once the corrections are counted
    repeat (CheckCycles) @(negedge clk);
    unit_grown = counter(unit) - unit_before;
    total_grown = counter(CntVoteMismatches) - total_before;
    if (unit_grown != 2 || total_grown != 2) begin
      pairs_short[unit]++;
      problem($sformatf(
              "pair in cycle %0d, %s copy %s bit %0d and %s copy %s bit %0d: counter %0d grew by %0d and VOTE_MISMATCHES by %0d, expected 2 and 2",
              cycle, register_path(msf_upset_pkg::voted_path[picked[0]]), copy_names[copy[0]],
              bit_index[0], register_path(msf_upset_pkg::voted_path[picked[1]]),
              copy_names[copy[1]], bit_index[1], unit, unit_grown, total_grown));
    end
  endtask

  // Read a table word as stored. Mask word w is word w/2 of the odd-strip
  // table when w is odd and of the even-strip table otherwise.
  function automatic logic [255:0] table_word(table_t which, int word);
    case (which)
      TableMaskEven: return 256'(tb_top.dut.u_config.u_tables.mask_even_mem[word]);
      TableMaskOdd: return 256'(tb_top.dut.u_config.u_tables.mask_odd_mem[word]);
      TableOffset: return 256'(tb_top.dut.u_config.u_tables.offset_mem[word]);
      default: return 256'(tb_top.dut.u_config.u_coef.u_coef_ram.mem[word]);
    endcase
  endfunction

  // Flip one bit of a word of one table and bank whose earlier upset has been scrubbed
  task automatic upset_table(int coef_ram, table_t which, int bank, output bit done);
    bit mask_table = which inside {TableMaskEven, TableMaskOdd};
    int words = mask_table ? MaskWords : (which == TableOffset) ? OffsetWords : CoefWords;
    int code_w = mask_table ? MaskCodeW : (which == TableOffset) ? OffsetCodeW : CoefCodeW;
    int word = bank * (words / 2) + $urandom % (words / 2);
    int code_bit = $urandom % code_w;
    done = 0;
    if (clean_word.exists(int'(which) * TableKey + word)) begin
      table_skipped++;
      return;
    end
    done = 1;

    case (which)
      TableMaskEven: begin
        clean_word[int'(which)*TableKey+word] = table_word(which, word);
        tb_top.dut.u_config.u_tables.mask_even_mem[word][code_bit] =
            ~tb_top.dut.u_config.u_tables.mask_even_mem[word][code_bit];
      end
      TableMaskOdd: begin
        clean_word[int'(which)*TableKey+word] = table_word(which, word);
        tb_top.dut.u_config.u_tables.mask_odd_mem[word][code_bit] =
            ~tb_top.dut.u_config.u_tables.mask_odd_mem[word][code_bit];
      end
      TableOffset: begin
        clean_word[int'(which)*TableKey+word] = table_word(which, word);
        tb_top.dut.u_config.u_tables.offset_mem[word][code_bit] =
            ~tb_top.dut.u_config.u_tables.offset_mem[word][code_bit];
      end
      default: begin
        msf_upset_pkg::pending_word = word;
        msf_upset_pkg::pending_ram_bit = code_bit;
        msf_upset_pkg::pending_ram = coef_ram;
        wait_taken(msf_upset_pkg::pending_ram, "coefficient upset");
        clean_word[int'(which)*TableKey+word] = msf_upset_pkg::flipped_word;
      end
    endcase
    table_injected++;
    table_hits[which][bank]++;
    $fdisplay(log_fd, "Y %0d", CntEccCorrected);
  endtask

  // Forget words that the scrub has written back
  task automatic retire_scrubbed();
    int keys[$];
    foreach (clean_word[key]) keys.push_back(key);
    foreach (keys[i]) begin
      if (table_word(table_t'(keys[i] / TableKey), keys[i] % TableKey) == clean_word[keys[i]]) begin
        clean_word.delete(keys[i]);
      end
    end
  endtask

  function automatic int scrub_pending();
    return clean_word.num();
  endfunction

  // Check that the tables hold codewords, because flips in plain data would go uncorrected
  function automatic bit tables_protected(int coef_ram);
    bit ok = 1;
    if ($bits(tb_top.dut.u_config.u_tables.mask_even_mem[0]) != MaskCodeW ||
        $bits(tb_top.dut.u_config.u_tables.mask_odd_mem[0]) != MaskCodeW) begin
      problem($sformatf("mask words are %0d and %0d bits, not SECDED codewords of %0d",
                        $bits(tb_top.dut.u_config.u_tables.mask_even_mem[0]),
                        $bits(tb_top.dut.u_config.u_tables.mask_odd_mem[0]), MaskCodeW));
      ok = 0;
    end
    if ($bits(tb_top.dut.u_config.u_tables.offset_mem[0]) != OffsetCodeW) begin
      problem($sformatf("offset words are %0d bits, not SECDED codewords of %0d",
                        $bits(tb_top.dut.u_config.u_tables.offset_mem[0]), OffsetCodeW));
      ok = 0;
    end
    if (coef_ram < 0 || msf_upset_pkg::ram_width[coef_ram] != CoefCodeW ||
        msf_upset_pkg::ram_depth[coef_ram] != CoefWords) begin
      problem($sformatf("coefficient RAM is not %0d SECDED codewords of %0d bits", CoefWords,
                        CoefCodeW));
      ok = 0;
    end
    return ok;
  endfunction

  // Flip one accumulator bit and name the crossing that owns the cell
  task automatic upset_cell();
    int lane_rams[$];
    int index;
    int word;
    int code_bit;
    int cell_index;
    int tag;
    int owner;
    int now = int'(cycle_count) / XingCycles;
    logic [255:0] stored_word;

    foreach (msf_upset_pkg::ram_path[i]) begin
      if (contains(msf_upset_pkg::ram_path[i], ".u_voter.")) lane_rams.push_back(i);
    end
    if (lane_rams.size() != NUM_SLOPES) begin
      problem($sformatf("%0d accumulator RAMs found, %0d lanes expected", lane_rams.size(),
                        NUM_SLOPES));
      return;
    end
    index = lane_rams[$urandom%lane_rams.size()];
    if (msf_upset_pkg::ram_width[index] != AccWordW) begin
      problem($sformatf("accumulator word is %0d bits, %0d expected", msf_upset_pkg::ram_width[index],
                        AccWordW));
      return;
    end
    word = $urandom % msf_upset_pkg::ram_depth[index];
    code_bit = $urandom % AccWordW;
    msf_upset_pkg::pending_word = word;
    msf_upset_pkg::pending_ram_bit = code_bit;
    msf_upset_pkg::pending_ram = index;
    wait_taken(msf_upset_pkg::pending_ram, "accumulator upset");
    stored_word = msf_upset_pkg::flipped_word;
    cells_injected++;

    // Owner is the latest crossing with this bank and tag, if it can still be open
    cell_index = code_bit / CellW;
    tag = int'(stored_word[cell_index*CellW+TagLsb+:4]);
    owner = now - ((now - (8 * tag + cell_index)) % 128 + 128) % 128;
    if (owner >= InitXings && now - owner <= 16) begin
      $fdisplay(log_fd, "E %0d", owner);
      cells_owned++;
    end
  endtask

  // Latest crossing up to now with this sequence number
  function automatic int crossing_of(int seq_number);
    int now = int'(cycle_count) / XingCycles;
    return now - ((now - seq_number) % 256 + 256) % 256;
  endfunction

  // Flip a protected field of a queued entry, retrying until some port holds one
  task automatic upset_entry(int tries);
    int queue;
    int owner;
    int seq_number;
    int field;
    bit marker;
    int requested;
    string field_names[4] = '{"bank", "sequence", "marker", "parity"};
    for (int attempt = 0; attempt < tries; attempt++) begin
      queue = $urandom % msf_upset_pkg::queue_path.size();
      msf_upset_pkg::pending_offset = $urandom;
      msf_upset_pkg::pending_field_bit = $urandom % 11;
      msf_upset_pkg::pending_queue = queue;
      requested = int'(cycle_count);
      wait_taken(msf_upset_pkg::pending_queue, "queue upset");
      if (msf_upset_pkg::queue_flipped) begin
        seq_number = int'(msf_upset_pkg::flipped_word[CentW+2+:8]);
        marker = msf_upset_pkg::flipped_word[CentW+10];
        field = (msf_upset_pkg::pending_field_bit == 0) ? 0 :
            (msf_upset_pkg::pending_field_bit <= 8) ? 1 : msf_upset_pkg::pending_field_bit - 7;
        owner = crossing_of(seq_number);
        $fdisplay(log_fd, "E %0d", owner);
        entry_cycle.push_back(requested);
        entry_pop.push_back(msf_upset_pkg::flipped_pop);
        entry_port.push_back(msf_upset_pkg::flipped_port);
        entry_flip.push_back(64'(1) << (CentW + 1 + msf_upset_pkg::pending_field_bit));
        entry_value.push_back(64'(msf_upset_pkg::flipped_word) ^ entry_flip[$]);
        entry_note.push_back($sformatf(
                             "cycle %0d queue %0d %s, level %0d, %0d slots between pointers, %s of crossing %0d, %s bit",
                             requested, queue,
                             msf_upset_pkg::flipped_head ? "head register" :
                             $sformatf("slot %0d, entry %0d behind the head", msf_upset_pkg::flipped_slot,
                                       msf_upset_pkg::flipped_position),
                             msf_upset_pkg::flipped_level, msf_upset_pkg::flipped_used,
                             marker ? "marker" : "cluster", owner, field_names[field]));
        entries_injected++;
        entry_kinds[marker]++;
        entry_places[msf_upset_pkg::flipped_head]++;
        return;
      end
      @(negedge clk);
    end
    entries_missed++;
  endtask

  // Flip one checked field of one voter lane stage, taking the fields in turn
  // A pair flips a second field in the same cycle, in another lane or in another stage of the
  // same lane, because two flips under one stage parity would cancel.
  task automatic upset_stages(bit pair);
    string stage_names[3] = '{"read", "modify", "write"};
    int stage_first[3] = '{0, 6, 14};
    int stage_size[3] = '{6, 8, 5};
    int requests = pair ? 2 : 1;
    int lane[2];
    int field[2];
    int next_stage;
    int owner;
    int cycle;
    logic [31:0] seq_pipe;
    if (msf_upset_pkg::lane_path.size() != NUM_SLOPES) begin
      problem($sformatf("%0d voter lanes found, %0d expected", msf_upset_pkg::lane_path.size(),
                        NUM_SLOPES));
      return;
    end
    lane[0] = $urandom % NUM_SLOPES;
    field[0] = stages_injected % NumLaneFields;
    lane[1] = lane[0];
    field[1] = field[0];
    if (pair && stage_pairs % 2 == 0) begin
      lane[1] = (lane[0] + 1 + $urandom % (NUM_SLOPES - 1)) % NUM_SLOPES;
      field[1] = (stages_injected + 1) % NumLaneFields;
    end else if (pair) begin
      next_stage = (stage_of(field[0]) + 1) % 3;
      field[1] = stage_first[next_stage] + $urandom % stage_size[next_stage];
    end

    // Flip at the next falling edge and keep the crossings the stages hold then
    @(posedge clk);
    #1;
    cycle = int'(cycle_count);
    seq_pipe = tb_top.dut.u_voter.u_seq_pipe.q;
    for (int request = 0; request < requests; request++) begin
      msf_upset_pkg::pending_lane_field[request] = field[request];
      msf_upset_pkg::pending_lane_bit[request] = $urandom % 64;
      msf_upset_pkg::pending_lane[request] = lane[request];
    end
    for (int attempt = 0; attempt < 4; attempt++) begin
      if (msf_upset_pkg::pending_lane[0] == -1 && msf_upset_pkg::pending_lane[1] == -1) break;
      @(posedge clk);
    end

    // Name the crossing of a live operation in each stage hit
    for (int request = 0; request < requests; request++) begin
      if (msf_upset_pkg::pending_lane[request] != -1) begin
        msf_upset_pkg::pending_lane[request] = -1;
        problem("lane stage upset not taken by its hook");
        continue;
      end
      stages_injected++;
      $fdisplay(log_fd, "Y %0d", CntPipeParity);
      owner = crossing_of(int'(seq_pipe[31-8*msf_upset_pkg::lane_stage[request]-:8]));
      if (msf_upset_pkg::lane_stage_valid[request] === 1'b1) begin
        $fdisplay(log_fd, "E %0d", owner);
        stages_live++;
      end
      $display("upset: cycle %0d lane %0d, field %0d of the %s stage, %s%s", cycle, lane[request],
               field[request], stage_names[msf_upset_pkg::lane_stage[request]],
               msf_upset_pkg::lane_stage_valid[request] ? $sformatf("crossing %0d", owner) : "idle",
               pair ? ", one of a pair" : "");
    end
    if (pair) stage_pairs++;
  endtask

  // Flip the parity of the head entries of ports 0 and 1 in the same cycle
  task automatic upset_heads(int tries);
    int monitor[2];
    int pop[2];
    logic [63:0] original[2];
    int cycle;
    int owner;
    bit marker;
    monitor[0] = monitor_of(0);
    monitor[1] = monitor_of(1);
    if (monitor[0] < 0 || monitor[1] < 0) begin
      problem("entry monitors of ports 0 and 1 not found");
      return;
    end
    for (int attempt = 0; attempt < tries; attempt++) begin
      @(negedge clk);
      if (tb_top.dut.g_port[0].u_intake_port.head_valid !== 1'b1 ||
          tb_top.dut.g_port[1].u_intake_port.head_valid !== 1'b1)
        continue;
      cycle = int'(cycle_count);
      original[0] = 64'(tb_top.dut.u_merge.head_entry_reg[0+:EntryW]);
      original[1] = 64'(tb_top.dut.u_merge.head_entry_reg[EntryW+:EntryW]);
      pop[0] = msf_upset_pkg::port_pops[monitor[0]];
      pop[1] = msf_upset_pkg::port_pops[monitor[1]];

      // Leave a head that an earlier upset has flipped, because a second flip would restore its
      // parity over a wrong field
      if (original[0][ParityBit] != ^original[0][MarkerBit:CentW+1] ||
          original[1][ParityBit] != ^original[1][MarkerBit:CentW+1])
        continue;

      // Flip both heads
      tb_top.dut.u_merge.head_entry_reg[ParityBit] = ~original[0][ParityBit];
      tb_top.dut.u_merge.head_entry_reg[EntryW+ParityBit] = ~original[1][ParityBit];

      // Follow both entries to the merge like the queued ones
      foreach (monitor[port]) begin
        marker = original[port][MarkerBit];
        owner = crossing_of(int'(original[port][SeqLsb+:8]));
        $fdisplay(log_fd, "E %0d", owner);
        entry_cycle.push_back(cycle);
        entry_pop.push_back(pop[port]);
        entry_port.push_back(msf_upset_pkg::port_path[monitor[port]]);
        entry_flip.push_back(64'(1) << ParityBit);
        entry_value.push_back(original[port] ^ entry_flip[$]);
        entry_note.push_back($sformatf("cycle %0d head of port %0d, %s of crossing %0d, parity bit",
                                       cycle, port, marker ? "marker" : "cluster", owner));
        entries_injected++;
        entry_kinds[marker]++;
      end
      head_pairs++;
      head_pair_cycle.push_back(cycle);
      $display("upset: cycle %0d heads of ports 0 and 1 flipped, %s and %s", cycle,
               original[0][MarkerBit] ? "marker" : "cluster", original[1][MarkerBit] ? "marker" : "cluster");
      return;
    end
    head_pairs_missed++;
  endtask

  // Drop the close marker of a crossing on port N by flipping its parity while it waits behind
  // the head, then follow it to the merge
  task automatic drop_marker(int xing, int number, output bit dropped);
    int queue = queue_of(number);
    int monitor = monitor_of(number);
    int flips_before = msf_upset_pkg::marker_flips;
    int first_pop;
    int found = -1;
    int cycle;
    logic [63:0] original;
    logic [63:0] flip = 64'(1) << ParityBit;
    dropped = 0;
    if (queue < 0 || monitor < 0) begin
      problem($sformatf("queue or entry monitor of port %0d not found", number));
      return;
    end

    // Wait for the marker behind the head
    while (int'(cycle_count) < XingCycles * xing + 55) @(negedge clk);
    first_pop = msf_upset_pkg::pop_cycle.size();
    msf_upset_pkg::marker_seq = xing % 256;
    msf_upset_pkg::marker_queue = queue;
    while (msf_upset_pkg::marker_queue != -1 && int'(cycle_count) < XingCycles * xing + 85) begin
      @(negedge clk);
    end
    msf_upset_pkg::marker_queue = -1;
    if (msf_upset_pkg::marker_flips == flips_before) begin
      markers_missed++;
      $display("upset: marker of crossing %0d on port %0d never waited behind the head", xing, number);
      return;
    end

    // Find it leaving the port
    cycle = int'(cycle_count) - 1;
    original = 64'(msf_upset_pkg::flipped_word);
    entry_cycle.push_back(cycle);
    entry_pop.push_back(msf_upset_pkg::flipped_pop);
    entry_port.push_back(msf_upset_pkg::port_path[monitor]);
    entry_flip.push_back(flip);
    entry_value.push_back(original ^ flip);
    entry_note.push_back($sformatf("cycle %0d port %0d slot %0d, level %0d, marker of crossing %0d, parity bit",
                                   cycle, number, msf_upset_pkg::flipped_slot,
                                   msf_upset_pkg::flipped_level, xing));
    entries_injected++;
    entry_kinds[1]++;
    for (int attempt = 0; attempt < 60 && found < 0; attempt++) begin
      @(negedge clk);
      for (int pop = first_pop; pop < msf_upset_pkg::pop_cycle.size(); pop++) begin
        if (msf_upset_pkg::pop_port[pop] == monitor &&
            (msf_upset_pkg::pop_entry[pop] == (original ^ flip) || msf_upset_pkg::pop_entry[pop] == original)) begin
          found = pop;
          break;
        end
      end
    end
    dropped = found >= 0 && msf_upset_pkg::pop_entry[found] == (original ^ flip);
    if (dropped) begin
      marker_xing.push_back(xing);
      marker_port.push_back(monitor);
      marker_left.push_back(msf_upset_pkg::pop_cycle[found]);
    end
    $display("upset: marker of crossing %0d on port %0d flipped in slot %0d, %s", xing, number,
             msf_upset_pkg::flipped_slot, dropped ? $sformatf("left with bad parity in cycle %0d",
             msf_upset_pkg::pop_cycle[found]) : found >= 0 ? "left unflipped" : "not seen leaving");
  endtask

  // Check the close of every crossing whose marker was dropped
  // It closes when the next marker of its port reaches the merge, or at its vote deadline, and
  // the close of the next crossing is not forced.
  task automatic check_markers();
    int expected_forced = 0;
    int unsure = 0;
    int pairs_apart = 0;
    int next_left;
    int ready;
    int closed;
    bit forced;
    int deadline;
    int seen;
    foreach (marker_xing[i]) begin
      deadline = XingCycles * marker_xing[i] + VoteDeadline;

      // Cycle the next marker of the port left it, and the last marker of the crossing elsewhere
      next_left = -1;
      ready = -1;
      foreach (msf_upset_pkg::pop_cycle[pop]) begin
        if (!msf_upset_pkg::pop_entry[pop][MarkerBit] || msf_upset_pkg::pop_bad[pop]) continue;
        if (msf_upset_pkg::pop_port[pop] == marker_port[i] && next_left < 0 &&
            msf_upset_pkg::pop_cycle[pop] > marker_left[i] &&
            int'(msf_upset_pkg::pop_entry[pop][SeqLsb+:8]) == (marker_xing[i] + 1) % 256)
          next_left = msf_upset_pkg::pop_cycle[pop];
        if (msf_upset_pkg::pop_port[pop] != marker_port[i] &&
            msf_upset_pkg::pop_cycle[pop] >= XingCycles * marker_xing[i] &&
            msf_upset_pkg::pop_cycle[pop] <= deadline &&
            int'(msf_upset_pkg::pop_entry[pop][SeqLsb+:8]) == marker_xing[i] % 256 &&
            msf_upset_pkg::pop_cycle[pop] > ready)
          ready = msf_upset_pkg::pop_cycle[pop];
      end
      if (next_left > ready) ready = next_left;

      // Close of the crossing
      closed = -1;
      forced = 0;
      foreach (msf_upset_pkg::close_cycle[close]) begin
        if (msf_upset_pkg::close_seq[close] == marker_xing[i] % 256 &&
            msf_upset_pkg::close_cycle[close] >= XingCycles * marker_xing[i]) begin
          closed = msf_upset_pkg::close_cycle[close];
          forced = msf_upset_pkg::close_forced[close];
          break;
        end
      end
      $display("upset: crossing %0d lost its marker on port %0d in cycle %0d, the next marker left in cycle %0d, the crossing closed in cycle %0d%s, deadline %0d",
               marker_xing[i], msf_upset_pkg::port_number(msf_upset_pkg::port_path[marker_port[i]]), marker_left[i],
               next_left, closed, forced ? " (forced)" : "", deadline);

      // Judge the close against the next marker and the deadline
      if (next_left < 0) begin
        problem($sformatf("the marker after the dropped one of crossing %0d never left its port",
                          marker_xing[i]));
      end else if (ready + CloseSlack <= deadline) begin
        if (closed < 0 || closed > ready + CloseSlack || forced) begin
          problem($sformatf(
                  "crossing %0d closed in cycle %0d%s, expected a normal close by cycle %0d, %0d cycles after the next marker of its port left in cycle %0d",
                  marker_xing[i], closed, forced ? " by force" : "", ready + CloseSlack, CloseSlack,
                  next_left));
        end
      end else begin
        // The deadline may come first, and the frame check then allows this crossing
        $fdisplay(log_fd, "E %0d", marker_xing[i]);
        if (ready > deadline) expected_forced++;
        else unsure++;
        if (closed < 0 || closed > deadline + 1) begin
          problem($sformatf("crossing %0d closed in cycle %0d, after its deadline %0d", marker_xing[i],
                            closed, deadline));
        end
      end

      // Look for two markers of one port four crossings apart
      foreach (marker_xing[j]) begin
        if (marker_port[j] == marker_port[i] && marker_xing[j] == marker_xing[i] + 4) pairs_apart++;
      end
    end

    // Counters
    seen = counter(CntForcedCloses) - counters_before[CntForcedCloses];
    $display("upset: %0d markers dropped, %0d not caught behind the head, %0d pairs four crossings apart on one port",
             marker_xing.size(), markers_missed, pairs_apart);
    $display("upset: FORCED_CLOSES %0d, expected %0d to %0d, QUEUE_DROPS %0d", seen, expected_forced,
             expected_forced + unsure, counter(CntQueueDrops) - counters_before[CntQueueDrops]);
    if (seen < expected_forced || seen > expected_forced + unsure) begin
      problem("FORCED_CLOSES differs from the closes the dropped markers allow");
    end
    if (counter(CntQueueDrops) != counters_before[CntQueueDrops]) problem("a dropped marker dropped clusters");
    if (marker_xing.size() == 0) problem("no marker was dropped");
    if (pairs_apart == 0) problem("no two markers of one port four crossings apart were dropped");
  endtask

  // Drop two sweeps issued in consecutive cycles, in consecutive cycles, in one voter lane or in
  // two. The sweep repeat report marks the sweeps issued one and two cycles before, so when both
  // are marked the older sweep is in the modify stage, and the younger one follows it there one
  // cycle later. Each flip takes a modify-stage field and must count once, and no crossing is
  // named because a dropped sweep changes no frame.
  task automatic upset_sweeps(bit two_lanes, int tries);
    string lane_names[2] = '{"one lane", "two lanes"};
    int lane[2];
    int field;
    int cycle;
    lane[0] = $urandom % NUM_SLOPES;
    lane[1] = two_lanes ? (lane[0] + 1 + $urandom % (NUM_SLOPES - 1)) % NUM_SLOPES : lane[0];
    if (msf_upset_pkg::lane_path.size() != NUM_SLOPES) begin
      problem($sformatf("%0d voter lanes found, %0d expected", msf_upset_pkg::lane_path.size(),
                        NUM_SLOPES));
      return;
    end

    // Wait for two sweeps in a row
    for (int attempt = 0; attempt < tries; attempt++) begin
      @(posedge clk);
      #1;
      if (tb_top.dut.u_voter.u_sweep_repeat.q[1:0] != 2'b11) continue;
      cycle = int'(cycle_count);

      // Flip the older sweep now and the younger one in the next cycle
      for (int drop = 0; drop < 2; drop++) begin
        if (drop == 1) begin
          @(posedge clk);
          #1;
        end
        field = 6 + $urandom % 8;
        msf_upset_pkg::pending_lane_field[0] = field;
        msf_upset_pkg::pending_lane_bit[0] = $urandom % 64;
        msf_upset_pkg::pending_lane[0] = lane[drop];
        @(negedge clk);
        #1;
        if (msf_upset_pkg::pending_lane[0] != -1) begin
          msf_upset_pkg::pending_lane[0] = -1;
          problem("lane stage upset not taken by its hook");
          return;
        end
        stages_injected++;
        $fdisplay(log_fd, "Y %0d", CntPipeParity);
        if (msf_upset_pkg::lane_stage[0] != 1 || msf_upset_pkg::lane_stage_valid[0] !== 1'b1) begin
          problem($sformatf("cycle %0d lane %0d field %0d: modify stage held no sweep", cycle + drop,
                            lane[drop], field));
        end
      end
      sweep_doubles[two_lanes]++;
      $display("upset: cycle %0d sweeps dropped in consecutive cycles in %s, lanes %0d and %0d",
               cycle, lane_names[two_lanes], lane[0], lane[1]);
      return;
    end
    sweep_doubles_missed++;
  endtask

  // Flip one copy of a voted register of the I2C target every few hundred cycles until told to
  // stop. Each register takes copy a, b and c in turn.
  task automatic inject_i2c(int spacing);
    int index;
    int copy;
    int cycle;
    int turn = 0;
    begin_mode("i2c_upsets");
    list_spec_voted();
    check_enrolled();
    i2c_members.delete();
    foreach (msf_upset_pkg::voted_path[i]) begin
      if (register_unit(msf_upset_pkg::voted_path[i]) == CntVotesI2c) i2c_members.push_back(i);
    end
    plan_voted();
    $display("upset: i2c_upsets, %0d voted registers of the I2C target, one upset every %0d to %0d cycles",
             i2c_members.size(), spacing / 2, 3 * spacing / 2);
    if (i2c_members.size() == 0) begin
      problem("no voted register of the I2C target enrolled");
      return;
    end
    while (!i2c_stop) begin
      repeat (spacing / 2 + $urandom % (spacing + 1)) @(negedge clk);
      if (i2c_stop) break;
      index = i2c_members[turn%i2c_members.size()];
      copy = voted_hits[index] % 3;
      turn++;
      @(posedge clk);
      #1;
      cycle = int'(cycle_count);
      msf_upset_pkg::pending_copy[0] = copy;
      msf_upset_pkg::pending_bit[0] = $urandom % msf_upset_pkg::voted_width[index];
      msf_upset_pkg::pending_register[0] = index;
      wait_slots(msf_upset_pkg::voted_path[index]);
      voted_hits[index]++;
      copy_hits[index] |= 1 << copy;
      voted_injected++;
      votes_expected[CntVotesI2c]++;
      $fdisplay(log_fd, "V %0d %0d %0d", cycle, CntVotesI2c, index);
    end
    $display("upset: %0d upsets in the I2C target by crossing %0d", voted_injected,
             int'(cycle_count) / XingCycles);
  endtask

  // Inject upsets of one kind, spread evenly over a range of cycles
  task automatic inject(string name, int count, int first_cycle, int last_cycle);
    int coef_ram;
    int step;
    int table_count = 0;
    bit tables;
    bit table_done;

    planned = count;
    foreach (table_hits[which, bank]) table_hits[which][bank] = 0;
    step = (last_cycle - first_cycle) / (count + 1);
    if (step < SpacingCycles) step = SpacingCycles;
    while (int'(cycle_count) < first_cycle) @(negedge clk);
    begin_mode(name);

    coef_ram = find_ram(".u_config.u_coef.u_coef_ram.");
    $display("upset: %s, %0d upsets every %0d cycles, %0d voted registers, %0d RAMs", name, count,
             step, msf_upset_pkg::voted_path.size(), msf_upset_pkg::ram_path.size());
    list_spec_voted();
    plan_voted();
    if (name == "upsets") begin
      check_enrolled();
      if (msf_upset_pkg::voted_path.size() == 0) problem("no voted register enrolled");
      tables = tables_protected(coef_ram);
    end
    if (name == "accumulator_upsets") $fdisplay(log_fd, "X %0d", CntCellParity);

    for (int upset = 0; upset < count; upset++) begin
      while (int'(cycle_count) < first_cycle + upset * step) @(negedge clk);
      case (name)
        "upsets": begin
          table_done = 0;

          // Flip two registers of one unit counter in one cycle, taking the counters in turn
          if (upset % PairEvery == PairEvery / 2 && msf_upset_pkg::voted_path.size() > 0) begin
            upset_voted_pair(CntVotesFirst + pairs_injected % (CntVotesLast - CntVotesFirst + 1));
          end

          // Take the tables and banks in turn on every second upset
          if (tables && upset % 2 == 1) begin
            retire_scrubbed();
            for (int attempt = 0; attempt < 20 && !table_done; attempt++) begin
              upset_table(coef_ram, table_t'((table_count / 2) % NumTables), table_count % 2,
                          table_done);
            end
            table_count++;
          end
          if (!table_done && msf_upset_pkg::voted_path.size() > 0) begin
            upset_voted();
          end
        end
        "accumulator_upsets": upset_cell();
        "dr5_upsets": begin
          if (upset % 2 == 0) upset_entry(step - SpacingCycles);
          else upset_stages(0);

          // Add two port heads or two lane stage fields in one cycle
          if (upset % 10 == 4) upset_heads(step - SpacingCycles);
          if (upset % 10 == 9) upset_stages(1);
        end
        "sweep_upsets": upset_sweeps(upset % 2, step - SpacingCycles);
        default: problem($sformatf("no injection for %s", name));
      endcase
      if (upset % 250 == 0) begin
        $display("upset: %0d injected by crossing %0d", upset, int'(cycle_count) / XingCycles);
      end
    end
    $display("upset: injection over in crossing %0d", int'(cycle_count) / XingCycles);
  endtask

  // Report how the upsets spread over the voted registers and tables
  task automatic check_spread();
    string table_names[NumTables] = '{"even-strip mask", "odd-strip mask", "offset", "coefficient"};
    int missed = 0;
    int copies_short = 0;
    foreach (voted_hits[i]) begin
      if (voted_hits[i] == 0) begin
        missed++;
        problem($sformatf("no upset in %s", register_path(msf_upset_pkg::voted_path[i])));
      end else if (voted_hits[i] >= 3 && copy_hits[i] != 7) begin
        copies_short++;
      end
    end
    if (copies_short > 0) problem($sformatf("%0d voted registers missed a copy", copies_short));
    $display("upset: %0d of %0d voted registers hit, %0d of them not in all three copies",
             voted_hits.size() - missed, voted_hits.size(), copies_short);
    foreach (table_hits[which, bank]) begin
      $display("upset: %s table bank %0d, %0d words", table_names[which], bank,
               table_hits[which][bank]);
      if (table_hits[which][bank] == 0) begin
        problem($sformatf("no upset in bank %0d of the %s table", bank, table_names[which]));
      end
    end
  endtask

  // Follow every flipped entry to the merge and match bad entries with parity drops
  // The hook names the pop of its port that carries the flipped entry, so that pop must carry it
  // flipped, with bad parity.
  task automatic check_entries(output int reached);
    int drops[$] = msf_upset_pkg::parity_drop_cycle;
    int bad_total = 0;
    int unmatched[2] = '{0, 0};
    int wrong = 0;
    int vanished = 0;
    int shown = 0;
    int found;
    int port;
    bit marker;

    // Find the pop that carries each flipped entry
    reached = 0;
    foreach (entry_cycle[i]) begin
      port = msf_upset_pkg::find_port(entry_port[i]);
      found = -1;
      foreach (msf_upset_pkg::pop_cycle[j]) begin
        if (msf_upset_pkg::pop_port[j] == port && msf_upset_pkg::pop_number[j] == entry_pop[i]) begin
          found = j;
          break;
        end
      end
      if (found < 0) begin
        vanished++;
        problem($sformatf("never left its port: %s", entry_note[i]));
      end else if (msf_upset_pkg::pop_entry[found] != entry_value[i] ||
                   msf_upset_pkg::pop_cycle[found] < entry_cycle[i]) begin
        wrong++;
        problem($sformatf("left its port as %h in cycle %0d, %h expected: %s",
                          msf_upset_pkg::pop_entry[found], msf_upset_pkg::pop_cycle[found],
                          entry_value[i], entry_note[i]));
      end else begin
        reached++;
        $fdisplay(log_fd, "Y %0d", CntQueueParity);
      end
    end
    if (msf_upset_pkg::bad_heads_held > 0) begin
      problem($sformatf("a head with bad parity stayed at its port in %0d cycles",
                        msf_upset_pkg::bad_heads_held));
    end

    // Match every bad entry with a parity drop a few cycles later
    shown = 0;
    foreach (msf_upset_pkg::pop_cycle[i]) begin
      if (!msf_upset_pkg::pop_bad[i]) continue;
      bad_total++;
      found = -1;
      foreach (drops[j]) begin
        if (drops[j] >= msf_upset_pkg::pop_cycle[i] && drops[j] <= msf_upset_pkg::pop_cycle[i] + 3) begin
          found = j;
          break;
        end
      end
      marker = msf_upset_pkg::pop_entry[i][CentW+10];
      if (found >= 0) begin
        drops.delete(found);
      end else begin
        unmatched[marker]++;
        if (shown < 5) begin
          $display("upset: %s entry %h with bad parity left port %0d in cycle %0d, no parity drop followed",
                   marker ? "marker" : "cluster", msf_upset_pkg::pop_entry[i],
                   msf_upset_pkg::pop_port[i], msf_upset_pkg::pop_cycle[i]);
          shown++;
        end
      end
    end

    $display("upset: %0d entries hit (%0d clusters, %0d markers, %0d at the head, %0d in the array), %0d reached the merge flipped",
             entries_injected, entry_kinds[0], entry_kinds[1], entry_places[1], entry_places[0],
             reached);
    $display("upset: %0d left their port otherwise, %0d never left", wrong, vanished);
    $display("upset: %0d entries left a port with bad parity, %0d parity drops reported",
             bad_total, msf_upset_pkg::parity_drop_cycle.size());
    $display("upset: %0d clusters and %0d markers with bad parity had no parity drop", unmatched[0],
             unmatched[1]);
    if (bad_total != reached) begin
      problem($sformatf("%0d entries left a port with bad parity, %0d were flipped", bad_total,
                        reached));
    end
    if (unmatched[0] + unmatched[1] > 0) problem("entries with bad parity left a port without a parity drop");
  endtask

  // Each pair of heads flipped together must give two parity drops in one cycle
  task automatic check_head_pairs();
    int drops;
    int together = 0;
    bit found;
    foreach (head_pair_cycle[pair]) begin
      found = 0;
      for (int cycle = head_pair_cycle[pair]; cycle <= head_pair_cycle[pair] + CloseSlack; cycle++) begin
        drops = 0;
        foreach (msf_upset_pkg::parity_drop_cycle[drop]) begin
          if (msf_upset_pkg::parity_drop_cycle[drop] == cycle) drops++;
        end
        if (drops >= 2) found = 1;
      end
      if (found) together++;
      else problem($sformatf("heads of ports 0 and 1 flipped in cycle %0d gave no two parity drops in one cycle",
                             head_pair_cycle[pair]));
    end
    $display("upset: %0d pairs of port heads flipped in one cycle, %0d counted together, %0d found no two heads",
             head_pairs, together, head_pairs_missed);
    if (head_pairs == 0) problem("no two port heads were flipped in one cycle");
  endtask

  // Compare the counters with the upsets injected
  task automatic check();
    int deadline = int'(cycle_count) + 100000;
    int seen;
    int reached;

    // Let the scrub reach every word with an upset
    if (mode == "upsets") begin
      retire_scrubbed();
      while (scrub_pending() > 0 && int'(cycle_count) < deadline) begin
        repeat (100) @(negedge clk);
        retire_scrubbed();
      end
      if (scrub_pending() > 0) begin
        problem($sformatf("%0d table words still hold an upset", scrub_pending()));
      end
      repeat (20) @(negedge clk);
    end

    // Log the unit counters, which the run log does not otherwise carry
    for (int index = CntVotesFirst; index < NumCounters; index++) begin
      $fdisplay(log_fd, "N %0h %0h", index, counter(index));
    end

    $display("upset: %0d voted, %0d table words (%0d picks skipped while scrubbing), %0d cells",
             voted_injected, table_injected, table_skipped, cells_injected);
    if (mode == "upsets") begin
      check_spread();
      if (voted_injected - pair_flips + table_injected != planned) begin
        problem($sformatf("%0d single upsets injected, %0d planned",
                          voted_injected - pair_flips + table_injected, planned));
      end
      $display("upset: %0d pairs of voted registers flipped in one cycle", pairs_injected);
      for (int index = CntVotesFirst; index <= CntVotesLast; index++) begin
        if (pairs_short[index] > 0) begin
          $display("upset: counter %0d counted %0d pairs short", index, pairs_short[index]);
        end
      end
      if (pairs_injected < CntVotesLast - CntVotesFirst + 1) problem("a unit counter took no pair");
      seen = counter(CntVoteMismatches) - counters_before[CntVoteMismatches];
      $display("upset: VOTE_MISMATCHES %0d, expected %0d", seen, voted_injected);
      if (seen != voted_injected) problem("VOTE_MISMATCHES differs from the upsets injected");
      if (msf_upset_pkg::differences_seen - differences_before != voted_injected) begin
        problem($sformatf("voted copies differed in %0d cycles, %0d upsets injected",
                          msf_upset_pkg::differences_seen - differences_before, voted_injected));
      end
      for (int index = CntVotesFirst; index <= CntVotesLast; index++) begin
        seen = counter(index) - counters_before[index];
        $display("upset: counter %0d is %0d, expected %0d", index, seen, votes_expected[index]);
        if (seen != votes_expected[index]) problem($sformatf("unit counter %0d differs", index));
      end
      seen = counter(CntEccCorrected) - counters_before[CntEccCorrected];
      $display("upset: ECC_CORRECTED %0d, expected %0d", seen, table_injected);
      if (seen != table_injected) problem("ECC_CORRECTED differs from the upsets injected");
      foreach (counters_before[index]) begin
        if (index inside {CntQueueParity, CntPipeParity, CntCellParity, CntEccUncorrectable} &&
            counter(index) != 0) begin
          problem($sformatf("counter %0d is %0d, expected 0", index, counter(index)));
        end
      end
    end else if (mode == "dr5_upsets") begin
      seen = counter(CntQueueParity) - counters_before[CntQueueParity];
      $display("upset: %0d queue entries, %0d upsets found no entry, QUEUE_PARITY_DROPS %0d",
               entries_injected, entries_missed, seen);
      $display("upset: FORCED_CLOSES %0d, QUEUE_DROPS %0d", counter(CntForcedCloses),
               counter(CntQueueDrops));
      check_entries(reached);
      if (seen != reached) problem("QUEUE_PARITY_DROPS differs from the flipped entries that reached the merge");
      seen = counter(CntPipeParity) - counters_before[CntPipeParity];
      $display("upset: %0d lane stage fields (%0d holding an operation), PIPE_PARITY_DROPS %0d",
               stages_injected, stages_live, seen);
      if (seen != stages_injected) problem("PIPE_PARITY_DROPS differs from the stage fields hit");
      if (entry_places[1] == 0) problem("no queue head was hit");
      if (entry_places[0] == 0) problem("no queue entry behind the head was hit");
      $display("upset: %0d lane stage pairs in one cycle", stage_pairs);
      check_head_pairs();
    end else if (mode == "marker_upsets") begin
      seen = counter(CntQueueParity) - counters_before[CntQueueParity];
      check_entries(reached);
      if (seen != reached) problem("QUEUE_PARITY_DROPS differs from the flipped markers that reached the merge");
      check_markers();
    end else if (mode == "sweep_upsets") begin
      seen = counter(CntPipeParity) - counters_before[CntPipeParity];
      $display("upset: %0d sweeps dropped in pairs, %0d pairs in one lane, %0d in two lanes, %0d waits found no two sweeps, PIPE_PARITY_DROPS %0d",
               stages_injected, sweep_doubles[0], sweep_doubles[1], sweep_doubles_missed, seen);
      if (seen != stages_injected) problem("PIPE_PARITY_DROPS differs from the sweeps dropped");
      if (sweep_doubles[0] == 0) problem("no two sweeps were dropped in one lane");
      if (sweep_doubles[1] == 0) problem("no two sweeps were dropped in two lanes");
    end else if (mode == "i2c_upsets") begin
      foreach (i2c_members[member]) begin
        if (copy_hits[i2c_members[member]] != 7) begin
          problem($sformatf("%s took upsets in copies %b only",
                            register_path(msf_upset_pkg::voted_path[i2c_members[member]]),
                            3'(copy_hits[i2c_members[member]])));
        end
      end
      seen = counter(CntVotesI2c) - counters_before[CntVotesI2c];
      $display("upset: %0d upsets in %0d registers, VOTES_I2C %0d, VOTE_MISMATCHES %0d", voted_injected,
               i2c_members.size(), seen, counter(CntVoteMismatches) - counters_before[CntVoteMismatches]);
      if (seen != voted_injected) problem("VOTES_I2C differs from the upsets injected");
      if (counter(CntVoteMismatches) - counters_before[CntVoteMismatches] != voted_injected) begin
        problem("VOTE_MISMATCHES differs from the upsets injected");
      end
      if (msf_upset_pkg::differences_seen - differences_before != voted_injected) begin
        problem($sformatf("voted copies differed in %0d cycles, %0d upsets injected",
                          msf_upset_pkg::differences_seen - differences_before, voted_injected));
      end
    end else if (mode == "accumulator_upsets") begin
      $display("upset: %0d cells owned by an open crossing, CELL_PARITY_ERRORS %0d", cells_owned,
               counter(CntCellParity));
      if (counter(CntCellParity) > cells_injected) problem("CELL_PARITY_ERRORS exceeds the cells hit");
    end
  endtask

endmodule

/* verilator coverage_on */
