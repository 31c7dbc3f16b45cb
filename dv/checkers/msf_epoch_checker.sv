// Configuration epoch checker

`include "msf_defs.vh"

module msf_epoch_checker #(
    parameter LINK_W = 32
) (
    input                                  clk,
    input                                  rst,
    input [              `MSF_PHASE_W-1:0] phase,
    input [                `MSF_SEQ_W-1:0] seq,
    input [             `MSF_HB_BANKS-1:0] xing_bank,
    input [`MSF_HB_BANKS*`MSF_EPOCH_W-1:0] xing_epoch,
    input [             `MSF_HB_BANKS-1:0] xing_epoch_first,
    input                                  clu_valid,
    input [                `MSF_SEQ_W-1:0] clu_seq,
    input                                  clu_bank,
    input                                  coef_rd_valid,
    input                                  coef_rd_bank,
    input [                    LINK_W-1:0] m_link_data,
    input                                  xing_start,
    input                                  init_busy,
    input                                  resync_load,
    input                                  live_bank,
    input [                           7:0] epoch,
    input                                  epoch_first,
    input                                  mask_write,
    input                                  mask_write_bank,
    input                                  offset_write,
    input                                  offset_write_bank,
    input                                  coef_write,
    input                                  coef_write_bank,
    input                                  register_write,
    input                                  register_write_bank,
    input                                  register_copy,
    input                                  register_copy_bank
);

  localparam SEQS = 256;
  localparam BANKS = `MSF_HB_BANKS;
  localparam FIT_FIRST = `MSF_CYC_CAND;
  localparam FIT_LAST = `MSF_CYC_FIT;
  localparam FRAME_DELAY = `MSF_FRAME_DELAY;
  localparam Large = (LINK_W == 32);

  // Bank, epoch and first flag of every crossing, taken in its phase 1
  bit        known       [SEQS];
  bit        bank_of     [SEQS];
  bit  [3:0] epoch_of    [SEQS];
  bit        first_of    [SEQS];
  bit        after_reset;

  int        coef_reads_checked = 0;
  int        coef_reads_ambiguous = 0;
  int        headers_checked = 0;
  int        switches_seen = 0;
  int        errors = 0;
  bit        header_seen;

  function automatic void fail(string message);
    errors++;
    $error("epoch: crossing %0d phase %0d: %s", seq, phase, message);
  endfunction

  // Record each crossing and check its epoch against the one before
  always @(posedge clk) begin
    bit [7:0] previous;
    if (rst) begin
      foreach (known[n]) known[n] = 0;
      after_reset = 1;
    end else if (phase == 4'd1) begin
      known[seq] = 1;
      bank_of[seq] = xing_bank[seq[3:0]];
      epoch_of[seq] = xing_epoch[seq[3:0]*4+:4];
      first_of[seq] = xing_epoch_first[seq[3:0]];
      known[8'(seq+8'd128)] = 0;
      previous = seq - 8'd1;
      if (after_reset) begin
        if (bank_of[seq] != 1'b0 || epoch_of[seq] != 4'd0) begin
          fail($sformatf("first crossing after reset in bank %0d epoch %0d", bank_of[seq],
                         epoch_of[seq]));
        end
      end else if (known[previous]) begin
        if (epoch_of[seq] == epoch_of[previous]) begin
          if (bank_of[seq] != bank_of[previous]) fail("bank changes within an epoch");
          if (first_of[seq]) fail("epoch-start flag without a new epoch");
        end else begin
          switches_seen++;
          if (epoch_of[seq] != 4'(epoch_of[previous] + 4'd1)) begin
            fail($sformatf("epoch %0d follows %0d", epoch_of[seq], epoch_of[previous]));
          end
          if (bank_of[seq] == bank_of[previous]) fail("new epoch keeps the old bank");
          if (!first_of[seq]) fail("new epoch without the epoch-start flag");
        end
      end
      after_reset = 0;
    end
  end

  // Every entry keeps its crossing's bank and epoch until the entry is reused
  always @(posedge clk) begin
    bit [7:0] crossing;
    if (!rst) begin
      for (int age = 0; age < BANKS; age++) begin
        crossing = seq - 8'(age);
        if (age == 0 && phase <= 4'd1) continue;
        if (!known[crossing]) continue;
        if (xing_bank[crossing[3:0]] != bank_of[crossing] ||
            xing_epoch[crossing[3:0]*4+:4] != epoch_of[crossing] ||
            xing_epoch_first[crossing[3:0]] != first_of[crossing]) begin
          fail($sformatf("entry of crossing %0d changed while in flight", crossing));
        end
      end
    end
  end

  // Clusters reach the voter with their own crossing's bank
  always @(posedge clk) begin
    if (!rst && clu_valid && known[clu_seq] && clu_bank != bank_of[clu_seq]) begin
      fail($sformatf("cluster of crossing %0d in bank %0d, crossing has bank %0d", clu_seq,
                     clu_bank, bank_of[clu_seq]));
    end
  end

  // Coefficient reads use the bank of a crossing being fitted
  // Fits of consecutive crossings overlap by ten cycles, so a read in the overlap passes
  // with the bank of either crossing.
  always @(posedge clk) begin
    bit [7:0] crossing;
    bit matched;
    bit candidates;
    bit banks_seen[2];
    int cycle;
    if (!rst && coef_rd_valid) begin
      matched = 0;
      candidates = 0;
      banks_seen[0] = 0;
      banks_seen[1] = 0;
      for (int age = 0; age <= FIT_LAST / 9 + 1; age++) begin
        cycle = 9 * age + int'(phase);
        crossing = seq - 8'(age);
        if (cycle < FIT_FIRST || cycle > FIT_LAST || !known[crossing]) continue;
        candidates = 1;
        banks_seen[bank_of[crossing]] = 1;
        if (coef_rd_bank == bank_of[crossing]) matched = 1;
      end
      if (candidates) begin
        coef_reads_checked++;
        if (banks_seen[0] && banks_seen[1]) coef_reads_ambiguous++;
        if (!matched) fail($sformatf("coefficient read from bank %0d", coef_rd_bank));
      end
    end
  end

  // The header of a frame carries its crossing's epoch and epoch-start flag
  always @(posedge clk) begin
    bit [7:0] crossing;
    bit [7:0] previous;
    bit header;
    bit flag;
    bit [3:0] epoch;
    bit [31:0] word;
    if (!rst && phase == 4'd0) header_seen <= m_link_data[LINK_W-1];
    crossing = seq - 8'(FRAME_DELAY);
    previous = crossing - 8'd1;
    header = Large ? m_link_data[LINK_W-1] : header_seen;
    if (!rst && known[crossing] && phase == (Large ? 4'd0 : 4'd1) && header) begin
      headers_checked++;
      word = 32'(m_link_data);
      epoch = Large ? word[17:14] : word[15:12];
      flag = Large ? word[3+`MSF_FLAG_EPOCH] : word[4+`MSF_FLAG_EPOCH];
      if (epoch != epoch_of[crossing]) begin
        fail($sformatf("frame of crossing %0d carries epoch %0d, expected %0d", crossing, epoch,
                       epoch_of[crossing]));
      end
      if (known[previous] && flag != (epoch_of[crossing] != epoch_of[previous])) begin
        fail($sformatf("frame of crossing %0d has EPOCH flag %0d", crossing, flag));
      end
    end
  end

  // Live crossings in flight and their banks
  // A crossing is live from its phase 0 until its frame has left, unless a
  // resync or a reset discards it. In its phase 0 it uses the live bank.
  bit   [      BANKS-1:0] live_of;
  bit   [      BANKS-1:0] seen_of;
  bit   [      BANKS-1:0] live_bank_of;
  bit   [            3:0] live_epoch_of [BANKS];
  bit   [      BANKS-1:0] live_first_of;
  logic [            1:0] bank_in_use;
  logic [            1:0] bank_written;
  logic                 entries_kept;

  always_ff @(posedge clk) begin
    if (rst) begin
      live_of <= '0;
      seen_of <= '0;
    end else begin
      if (resync_load && !init_busy) live_of <= '0;
      if (xing_start) begin
        live_of[seq[3:0]] <= !init_busy;
        seen_of[seq[3:0]] <= 1'b1;
        live_bank_of[seq[3:0]] <= live_bank;
        live_epoch_of[seq[3:0]] <= epoch[3:0];
        live_first_of[seq[3:0]] <= epoch_first;
      end
    end
  end

  // Every entry holds what its crossing started with
  always_comb begin
    entries_kept = 1'b1;
    for (int slot = 0; slot < BANKS; slot++) begin
      if (seen_of[slot] && (xing_bank[slot] != live_bank_of[slot] ||
                            xing_epoch[slot*4+:4] != live_epoch_of[slot] ||
                            xing_epoch_first[slot] != live_first_of[slot])) begin
        entries_kept = 1'b0;
      end
    end
  end

  a_entry_kept :
  assert property (@(posedge clk) disable iff (rst) entries_kept)
  else $error("epoch: a crossing entry differs from the bank and epoch of its start");

  // A crossing keeps the epoch of the one before or opens the next, flagged
  wire [3:0] slot_before = seq[3:0] - 4'd1;

  a_epoch_step :
  assert property (@(posedge clk) disable iff (rst)
      xing_start && seen_of[slot_before] |->
      epoch_first == (epoch[3:0] != live_epoch_of[slot_before]) &&
      (epoch[3:0] == live_epoch_of[slot_before] || epoch[3:0] == live_epoch_of[slot_before] + 4'd1))
  else $error("epoch: epoch %0d after %0d with start flag %0d", epoch[3:0],
              live_epoch_of[slot_before], epoch_first);

  // A frame header carries the epoch and flag of its crossing's start
  wire [3:0] frame_slot = seq[3:0] - 4'(FRAME_DELAY);
  wire [31:0] header_word = 32'(m_link_data);

  a_header_epoch :
  assert property (@(posedge clk) disable iff (rst)
      phase == (Large ? 4'd0 : 4'd1) && (Large ? m_link_data[LINK_W-1] : header_seen) |->
      (Large ? header_word[17:14] : header_word[15:12]) == live_epoch_of[frame_slot] &&
      (Large ? header_word[3+`MSF_FLAG_EPOCH] : header_word[4+`MSF_FLAG_EPOCH]) ==
          live_first_of[frame_slot])
  else $error("epoch: header of crossing slot %0d does not carry its epoch", frame_slot);

  always_comb begin
    bit [3:0] age;
    bank_in_use = 2'b00;
    if (xing_start && !init_busy) bank_in_use[live_bank] = 1'b1;
    for (int slot = 0; slot < BANKS; slot++) begin
      age = seq[3:0] - 4'(slot);
      if (live_of[slot] && age != 4'd15 && !(age == 4'd0 && xing_start)) begin
        bank_in_use[live_bank_of[slot]] = 1'b1;
      end
    end
  end

  // Writes into each bank, scrub write-backs left out
  always_comb begin
    bank_written = 2'b00;
    if (mask_write) bank_written[mask_write_bank] = 1'b1;
    if (offset_write) bank_written[offset_write_bank] = 1'b1;
    if (coef_write) bank_written[coef_write_bank] = 1'b1;
    if (register_write) bank_written[register_write_bank] = 1'b1;
    if (register_copy) bank_written[register_copy_bank] = 1'b1;
  end

  // No bank that a live crossing uses is written, copied into or rewritten
  a_live_bank_written :
  assert property (@(posedge clk) disable iff (rst) (bank_written & bank_in_use) == 2'b00)
  else
    $error(
        "epoch: bank written %b while live crossings use %b (mask %b offset %b coef %b register %b copy %b)",
        bank_written,
        bank_in_use,
        mask_write,
        offset_write,
        coef_write,
        register_write,
        register_copy
    );

  // The live bank follows the epoch number
  a_bank_epoch :
  assert property (@(posedge clk) disable iff (rst) live_bank == epoch[0])
  else $error("epoch: live bank %0d in epoch %0d", live_bank, epoch);

  // A frame is sent only for a live crossing
  a_header_live :
  assert property (@(posedge clk) disable iff (rst)
      phase == 4'd0 && m_link_data[LINK_W-1] |-> live_of[4'(seq-4'(FRAME_DELAY))])
  else $error("epoch: frame of crossing %0d sent, crossing not live", 8'(seq - 8'(FRAME_DELAY)));

  final begin
    $display("epoch: %0d epoch switches, %0d headers, %0d coefficient reads (%0d at a switch)",
             switches_seen, headers_checked, coef_reads_checked, coef_reads_ambiguous);
  end

endmodule

// Intake port side of the epoch check
module msf_epoch_port_checker #(
    parameter STRIP_W = 9,
    parameter CENT_W  = 12,
    parameter ENTRY_W = 24
) (
    input                                       clk,
    input                                       rst,
    input                                       s_hit_valid,
    input                                       s_hit_ready,
    input                                       s_hit_layer,
    input [                        STRIP_W-1:0] s_hit_strip,
    input [                   `MSF_BCID_W-1:0] s_hit_bcid,
    input [                    `MSF_BCR_W-1:0] s_hit_bcr,
    input [                     `MSF_SEQ_W-1:0] seq,
    input [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history,
    input [                  `MSF_HB_BANKS-1:0] xing_bank,
    input                                       mask_rd_valid,
    input                                       mask_rd_bank,
    input                                       mask_rd_layer_bit,
    input [                        STRIP_W-1:0] mask_rd_strip,
    input                                       head_valid,
    input [                        ENTRY_W-1:0] head_entry
);

  localparam READ_WINDOW = 4;
  localparam SEQ_LSB = CENT_W + 2;
  localparam BANK_BIT = CENT_W + 1;
  localparam MARKER_BIT = CENT_W + 10;
  localparam PARITY_BIT = CENT_W + 11;

  // Hits waiting for their mask read, by age in cycles
  bit               wait_valid[1:READ_WINDOW];
  bit               wait_layer[1:READ_WINDOW];
  bit [STRIP_W-1:0] wait_strip[1:READ_WINDOW];
  bit [        7:0] wait_xing [1:READ_WINDOW];
  int               reads_checked = 0;
  int               reads_missing = 0;

  // Find the crossing of a transferred hit
  always @(posedge clk) begin
    int lateness;
    bit [15:0] entry;
    bit [7:0] crossing;
    if (rst) begin
      for (int age = 1; age <= READ_WINDOW; age++) wait_valid[age] = 0;
    end else begin
      // A resync may drop an accepted hit before its mask read, so a missing read is counted
      if (wait_valid[READ_WINDOW]) reads_missing++;
      for (int age = READ_WINDOW; age > 1; age--) begin
        wait_valid[age] = wait_valid[age-1];
        wait_layer[age] = wait_layer[age-1];
        wait_strip[age] = wait_strip[age-1];
        wait_xing[age]  = wait_xing[age-1];
      end
      wait_valid[1] = 0;
      if (s_hit_valid && s_hit_ready) begin
        lateness = -1;
        for (int i = `MSF_HIST_DEPTH - 1; i >= 0; i--) begin
          entry = history[i*`MSF_HIST_ENTRY_W+:`MSF_HIST_ENTRY_W];
          if (entry[14:0] == {s_hit_bcr, s_hit_bcid}) lateness = i;
        end
        if (lateness >= 0 && lateness <= `MSF_MAX_LATENESS &&
            history[lateness*`MSF_HIST_ENTRY_W+15]) begin
          crossing = seq - 8'(lateness);
          wait_valid[1] = 1;
          wait_layer[1] = s_hit_layer;
          wait_strip[1] = s_hit_strip;
          wait_xing[1] = crossing;
        end
      end
    end
  end

  // Match the mask read of each waiting hit, oldest first. The bank entry of a
  // crossing is written at the end of its phase 0, so it is looked up at the read
  // and not in the transfer cycle.
  always @(negedge clk) begin
    bit expected;
    if (!rst && mask_rd_valid) begin
      for (int age = READ_WINDOW; age >= 1; age--) begin
        if (wait_valid[age] && mask_rd_layer_bit == wait_layer[age] &&
            mask_rd_strip == wait_strip[age]) begin
          reads_checked++;
          expected = xing_bank[wait_xing[age][3:0]];
          if (mask_rd_bank != expected) begin
            $error("epoch: mask of strip %0d of crossing %0d read from bank %0d, expected %0d",
                   wait_strip[age], wait_xing[age], mask_rd_bank, expected);
          end
          wait_valid[age] = 0;
          break;
        end
      end
    end
  end

  final begin
    if (reads_missing != 0) begin
      $display("epoch: %m: %0d mask reads checked, %0d accepted hits without a read",
               reads_checked, reads_missing);
    end
  end

  // Clusters carry their crossing's bank, which selects their mask and offsets
  a_entry_bank :
  assert property (@(posedge clk) disable iff (rst)
      head_valid && !head_entry[MARKER_BIT] && ^head_entry[PARITY_BIT:BANK_BIT] == 1'b0 &&
      8'(seq - head_entry[SEQ_LSB+:8]) < 8'd16
      |-> head_entry[BANK_BIT] == xing_bank[head_entry[SEQ_LSB+:4]])
  else $error("epoch: queue entry of crossing %0d in bank %0d", head_entry[SEQ_LSB+:8],
              head_entry[BANK_BIT]);

endmodule

bind msf_top msf_epoch_checker #(
    .LINK_W(LINK_W)
) u_epoch_checker (
    .clk(clk),
    .rst(rst),
    .phase(u_timer.phase),
    .seq(u_timer.seq),
    .xing_bank(u_config.xing_bank),
    .xing_epoch(u_config.xing_epoch),
    .xing_epoch_first(u_config.xing_epoch_first),
    .clu_valid(u_merge.m_clu_valid),
    .clu_seq(u_merge.m_clu_seq),
    .clu_bank(u_merge.m_clu_bank),
    .coef_rd_valid(u_fitter.coef_rd_valid),
    .coef_rd_bank(u_fitter.coef_rd_bank),
    .m_link_data(m_link_data),
    .xing_start(u_timer.xing_start),
    .init_busy(u_timer.init_busy),
    .resync_load(resync_load),
    .live_bank(u_config.live_bank),
    .epoch(u_config.epoch),
    .epoch_first(u_config.u_epoch_control.epoch_first_reg),
    .mask_write(u_config.u_tables.copy_start || u_config.u_tables.mask_wr_en),
    .mask_write_bank(u_config.u_tables.copy_start ? !u_config.u_tables.copy_from :
                     u_config.mask_word[$bits(u_config.mask_word)-1]),
    .offset_write(u_config.u_tables.copy_start || u_config.u_tables.offset_wr_en),
    .offset_write_bank(u_config.u_tables.copy_start ? !u_config.u_tables.copy_from :
                       u_config.offset_item[$bits(u_config.offset_item)-1]),
    .coef_write(u_config.u_coef.other_write),
    .coef_write_bank(u_config.u_coef.ram_wr_addr[$bits(u_config.u_coef.ram_wr_addr)-1]),
    .register_write(u_config.write_now && u_config.target >= 5'd3 && u_config.target <= 5'd9),
    .register_write_bank(u_config.addr_bank),
    .register_copy(u_config.copy_start),
    .register_copy_bank(!u_config.live_bank)
);

bind msf_intake_port msf_epoch_port_checker #(
    .STRIP_W(STRIP_W),
    .CENT_W (CENT_W),
    .ENTRY_W(ENTRY_W)
) u_epoch_port_checker (
    .clk(clk),
    .rst(rst),
    .s_hit_valid(s_hit_valid),
    .s_hit_ready(s_hit_ready),
    .s_hit_layer(s_hit_layer),
    .s_hit_strip(s_hit_strip),
    .s_hit_bcid(s_hit_bcid),
    .s_hit_bcr(s_hit_bcr),
    .seq(seq),
    .history(history),
    .xing_bank(xing_bank),
    .mask_rd_valid(request_valid_reg),
    .mask_rd_bank(mask_rd_bank),
    .mask_rd_layer_bit(mask_rd_layer[0]),
    .mask_rd_strip(mask_rd_strip),
    .head_valid(head_valid),
    // The merge holds the head register, so it is named upward in msf_top
    .head_entry(u_merge.head_entry_reg[PORT_INDEX*ENTRY_W+:ENTRY_W])
);
