// Testbench upset injector

`include "msf_defs.vh"

package msf_upset_pkg;

  // Voted registers, enrolled by their checkers
  string voted_path[$];
  int voted_width[$];
  int pending_register = -1;
  int pending_copy = 0;
  int pending_bit = 0;
  int differences_seen = 0;

  // RAMs and port queues, enrolled by their hooks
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
  int pending_offset = 0;
  int pending_field_bit = 0;
  bit queue_flipped = 0;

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
// It flips a protected field (bank, seq_number, marker or parity) of an entry behind the head,
// so the entry is still queued when the merge checks it.
module msf_queue_upset_hook #(
    parameter CENT_W = 12
) (
    input clk
);

  localparam FIELD_LSB = CENT_W + 1;
  localparam FIELD_BITS = 11;

  int index;
  int level;
  int slot;

  initial index = msf_upset_pkg::enroll_queue($sformatf("%m"));

  always @(negedge clk) begin
    if (msf_upset_pkg::pending_queue == index) begin
      level = int'(msf_port_queue.u_level.q);
      msf_upset_pkg::queue_flipped = 0;
      if (level >= 2) begin
        slot = (int'(msf_port_queue.u_rd_ptr.q) + 1 + msf_upset_pkg::pending_offset % (level - 1)) %
            `MSF_FIFO_DEPTH;
        msf_upset_pkg::flipped_word = 256'(msf_port_queue.mem[slot]);
        msf_port_queue.mem[slot][FIELD_LSB+msf_upset_pkg::pending_field_bit%FIELD_BITS] =
            ~msf_port_queue.mem[slot][FIELD_LSB+msf_upset_pkg::pending_field_bit%FIELD_BITS];
        msf_upset_pkg::queue_flipped = 1;
      end
      msf_upset_pkg::pending_queue = -1;
    end
  end

endmodule

bind msf_port_queue msf_queue_upset_hook #(
    .CENT_W($bits(mem[0]) - 12)
) u_upset_hook (
    .clk(clk)
);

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
  localparam int OffsetW = StripW + 4;
  localparam int MaskWords = 2 * NUM_LAYERS * NUM_STRIPS / 32;
  localparam int OffsetWords = 2 * NUM_LAYERS * NUM_SLOPES;
  localparam int MaskCodeW = 32 + 7;
  localparam int OffsetCodeW = OffsetW + 6;
  localparam int CoefCodeW = 120 + 8;
  localparam int CellW = NUM_LAYERS + 8;
  localparam int AccWordW = 8 * CellW;
  localparam int TagLsb = NUM_LAYERS + 3;
  localparam int SpacingCycles = 3;

  // Counter indices
  localparam int CntForcedCloses = 4;
  localparam int CntQueueParity = 6;
  localparam int CntCellParity = 8;
  localparam int CntVoteMismatches = 9;
  localparam int CntEccCorrected = 10;
  localparam int CntEccUncorrectable = 11;
  localparam int CntVotesFirst = 20;
  localparam int CntVotesLast = 30;
  localparam int NumCounters = 32;

  typedef enum int {
    TableMask,
    TableOffset,
    TableCoef
  } table_t;

  // Results
  bit active = 0;
  string mode;
  int planned = 0;
  int voted_injected = 0;
  int votes_expected[NumCounters];
  int table_injected = 0;
  int table_skipped = 0;
  int cells_injected = 0;
  int cells_owned = 0;
  int entries_injected = 0;
  int entries_missed = 0;
  int problems = 0;
  int counters_before[NumCounters];
  int differences_before = 0;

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

  function automatic bit contains(string text, string part);
    if (part.len() > text.len()) return 0;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Unit counter of a voted register, from the instance under msf_top
  function automatic int unit_counter(string path);
    if (contains(path, ".u_timer.")) return 20;
    if (contains(path, ".u_intake_port.")) return 21;
    if (contains(path, ".u_merge.")) return 22;
    if (contains(path, ".u_voter.")) return 23;
    if (contains(path, ".u_collector.")) return 24;
    if (contains(path, ".u_fitter.")) return 25;
    if (contains(path, ".u_framer.")) return 26;
    if (contains(path, ".u_config.")) return 27;
    if (contains(path, ".u_fcmd.") || contains(path, ".u_watchdog.")) return 28;
    if (contains(path, ".u_i2c")) return 29;
    if (contains(path, ".u_counters.")) return 30;
    return -1;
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

  // Flip one bit of one copy of a voted register
  task automatic upset_voted();
    int index = $urandom % msf_upset_pkg::voted_path.size();
    int unit = unit_counter(msf_upset_pkg::voted_path[index]);
    if (unit < 0) begin
      problem($sformatf("no unit counter for %s", msf_upset_pkg::voted_path[index]));
      return;
    end
    msf_upset_pkg::pending_copy = $urandom % 3;
    msf_upset_pkg::pending_bit = $urandom % msf_upset_pkg::voted_width[index];
    msf_upset_pkg::pending_register = index;
    wait_taken(msf_upset_pkg::pending_register, msf_upset_pkg::voted_path[index]);
    voted_injected++;
    votes_expected[unit]++;
  endtask

  // Read a table word as stored
  function automatic logic [255:0] table_word(table_t which, int word);
    case (which)
      TableMask: return 256'(tb_top.dut.u_config.u_tables.mask_mem[word]);
      TableOffset: return 256'(tb_top.dut.u_config.u_tables.offset_mem[word]);
      default: return '0;
    endcase
  endfunction

  // Flip one bit of a table word whose earlier upset has been scrubbed
  task automatic upset_table(int coef_ram, output bit done);
    table_t which;
    int word;
    int code_bit;
    int pick = $urandom % (MaskWords + OffsetWords + 2 * (1 << NUM_LAYERS));
    done = 0;

    if (pick < MaskWords) begin
      which = TableMask;
      word = pick;
      code_bit = $urandom % MaskCodeW;
    end else if (pick < MaskWords + OffsetWords) begin
      which = TableOffset;
      word = pick - MaskWords;
      code_bit = $urandom % OffsetCodeW;
    end else begin
      which = TableCoef;
      word = pick - MaskWords - OffsetWords;
      code_bit = $urandom % CoefCodeW;
    end
    if (clean_word.exists(int'(which) * TableKey + word)) begin
      table_skipped++;
      return;
    end
    done = 1;

    case (which)
      TableMask: begin
        clean_word[int'(which)*TableKey+word] = table_word(which, word);
        tb_top.dut.u_config.u_tables.mask_mem[word][code_bit] =
            ~tb_top.dut.u_config.u_tables.mask_mem[word][code_bit];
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
  endtask

  // Forget words that the scrub has written back
  task automatic retire_scrubbed();
    int keys[$];
    logic [255:0] stored;
    foreach (clean_word[key]) keys.push_back(key);
    foreach (keys[i]) begin
      if (table_t'(keys[i] / TableKey) == TableCoef) stored = coef_word(keys[i] % TableKey);
      else stored = table_word(table_t'(keys[i] / TableKey), keys[i] % TableKey);
      if (stored == clean_word[keys[i]]) clean_word.delete(keys[i]);
    end
  endtask

  function automatic logic [255:0] coef_word(int word);
    return 256'(tb_top.dut.u_config.u_coef.u_coef_ram.mem[word]);
  endfunction

  function automatic int scrub_pending();
    return clean_word.num();
  endfunction

  // Check that the tables hold codewords, because flips in plain data would go uncorrected
  function automatic bit tables_protected(int coef_ram);
    bit ok = 1;
    if ($bits(tb_top.dut.u_config.u_tables.mask_mem[0]) != MaskCodeW) begin
      problem($sformatf("mask words are %0d bits, not SECDED codewords of %0d",
                        $bits(tb_top.dut.u_config.u_tables.mask_mem[0]), MaskCodeW));
      ok = 0;
    end
    if ($bits(tb_top.dut.u_config.u_tables.offset_mem[0]) != OffsetCodeW) begin
      problem($sformatf("offset words are %0d bits, not SECDED codewords of %0d",
                        $bits(tb_top.dut.u_config.u_tables.offset_mem[0]), OffsetCodeW));
      ok = 0;
    end
    if (coef_ram < 0 || msf_upset_pkg::ram_width[coef_ram] != CoefCodeW) begin
      problem($sformatf("coefficient words are not SECDED codewords of %0d", CoefCodeW));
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

  // Latest crossing up to now with this seq_number number
  function automatic int crossing_of(int seq_number);
    int now = int'(cycle_count) / XingCycles;
    return now - ((now - seq_number) % 256 + 256) % 256;
  endfunction

  // Flip a protected field of a queued entry, retrying until some port holds two entries
  task automatic upset_entry(int tries);
    int queue;
    int owner;
    int seq_number;
    int cent_w = NUM_STRIPS == 512 ? 12 : 11;
    for (int attempt = 0; attempt < tries; attempt++) begin
      queue = $urandom % msf_upset_pkg::queue_path.size();
      msf_upset_pkg::pending_offset = $urandom;
      msf_upset_pkg::pending_field_bit = $urandom;
      msf_upset_pkg::pending_queue = queue;
      wait_taken(msf_upset_pkg::pending_queue, "queue upset");
      if (msf_upset_pkg::queue_flipped) begin
        seq_number = int'(msf_upset_pkg::flipped_word[cent_w+2+:8]);
        owner = crossing_of(seq_number);
        $fdisplay(log_fd, "E %0d", owner);
        entries_injected++;
        return;
      end
      @(negedge clk);
    end
    entries_missed++;
  endtask

  // Inject upsets of one kind, spread evenly over a range of cycles
  task automatic inject(string name, int count, int first_cycle, int last_cycle);
    int coef_ram;
    int step;
    bit tables;
    bit table_done;

    active = 1;
    mode = name;
    planned = count;
    foreach (votes_expected[i]) votes_expected[i] = 0;
    step = (last_cycle - first_cycle) / (count + 1);
    if (step < SpacingCycles) step = SpacingCycles;
    while (int'(cycle_count) < first_cycle) @(negedge clk);
    foreach (counters_before[i]) counters_before[i] = counter(i);
    differences_before = msf_upset_pkg::differences_seen;

    coef_ram = find_ram(".u_config.u_coef.u_coef_ram.");
    $display("upset: %s, %0d upsets every %0d cycles, %0d voted registers, %0d RAMs", name, count,
             step, msf_upset_pkg::voted_path.size(), msf_upset_pkg::ram_path.size());
    if (name == "upsets") begin
      if (msf_upset_pkg::voted_path.size() == 0) problem("no voted register enrolled");
      tables = tables_protected(coef_ram);
    end

    for (int upset = 0; upset < count; upset++) begin
      while (int'(cycle_count) < first_cycle + upset * step) @(negedge clk);
      case (name)
        "upsets": begin
          table_done = 0;
          if (tables && upset % 2 == 1) begin
            retire_scrubbed();
            for (int attempt = 0; attempt < 20 && !table_done; attempt++) begin
              upset_table(coef_ram, table_done);
            end
          end
          if (!table_done && msf_upset_pkg::voted_path.size() > 0) begin
            upset_voted();
          end
        end
        "accumulator_upsets": upset_cell();
        "dr5_upsets": begin
          if (upset == 0) begin
            problem("voter pipeline fields have no backdoor names in the design, not injected");
          end
          upset_entry(step - SpacingCycles);
        end
        default: problem($sformatf("no injection for %s", name));
      endcase
      if (upset % 250 == 0) begin
        $display("upset: %0d injected by crossing %0d", upset, int'(cycle_count) / XingCycles);
      end
    end
    $display("upset: injection over in crossing %0d", int'(cycle_count) / XingCycles);
  endtask

  // Compare the counters with the upsets injected
  task automatic check();
    int coef_ram = find_ram(".u_config.u_coef.u_coef_ram.");
    int deadline = int'(cycle_count) + 100000;
    int seen;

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

    $display("upset: %0d voted, %0d table words (%0d picks skipped while scrubbing), %0d cells",
             voted_injected, table_injected, table_skipped, cells_injected);
    if (mode == "upsets") begin
      if (voted_injected + table_injected != planned) begin
        problem($sformatf("%0d upsets injected, %0d planned", voted_injected + table_injected,
                          planned));
      end
      seen = counter(CntVoteMismatches) - counters_before[CntVoteMismatches];
      $display("upset: VOTE_MISMATCHES %0d, expected %0d", seen, voted_injected);
      if (seen != voted_injected) problem("VOTE_MISMATCHES differs from the upsets injected");
      if (msf_upset_pkg::differences_seen - differences_before != voted_injected) begin
        problem($sformatf("voted copies differed in %0d cycles, %0d upsets injected",
                          msf_upset_pkg::differences_seen - differences_before, voted_injected));
      end
      for (int index = CntVotesFirst; index <= CntVotesLast; index++) begin
        seen = counter(index) - counters_before[index];
        if (seen != 0 || votes_expected[index] != 0) begin
          $display("upset: counter %0d is %0d, expected %0d", index, seen, votes_expected[index]);
        end
        if (seen != votes_expected[index]) problem($sformatf("unit counter %0d differs", index));
      end
      seen = counter(CntEccCorrected) - counters_before[CntEccCorrected];
      $display("upset: ECC_CORRECTED %0d, expected %0d", seen, table_injected);
      if (seen != table_injected) problem("ECC_CORRECTED differs from the upsets injected");
      if (counter(CntEccUncorrectable) != 0) problem("ECC_UNCORRECTABLE is not zero");
    end else if (mode == "dr5_upsets") begin
      seen = counter(CntQueueParity) - counters_before[CntQueueParity];
      $display("upset: %0d queue entries, %0d upsets found no entry, QUEUE_PARITY_DROPS %0d",
               entries_injected, entries_missed, seen);
      $display("upset: FORCED_CLOSES %0d", counter(CntForcedCloses));
      if (seen != entries_injected) problem("QUEUE_PARITY_DROPS differs from the entries hit");
      if (entries_injected == 0) problem("no queue entry was hit");
    end else if (mode == "accumulator_upsets") begin
      $display("upset: %0d cells owned by an open crossing, CELL_PARITY_ERRORS %0d", cells_owned,
               counter(CntCellParity));
    end
  endtask

endmodule
