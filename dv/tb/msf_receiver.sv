// Back-end receiver model

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

module msf_receiver #(
    parameter integer LINK_W = 32,
    parameter integer NUM_SEGMENTS = 4
) (
    input              clk,
    input              rst,
    input [      31:0] cycle_count,
    input [LINK_W-1:0] m_link_data
);

  import msf_tb_pkg::*;

  localparam bit Large = (LINK_W == 32);
  localparam int SegmentBits = Large ? 56 : 48;
  localparam int FlagQueue = 1;

  // Settings from the test
  int orbit_length = DefaultOrbit;

  // Crossing resets and resyncs announced by the test, as acting crossings in ascending order
  int bcr_value = 0;
  int bcr_loads[$];
  int resyncs[$];
  int queue_clean_from = -1;

  // Alignment search
  bit locked;
  int lock_offset;
  int align_run;
  int align_offset;

  // Frame assembly
  logic [LINK_W-1:0] words[FrameWords];
  int slot_xing;

  // Results for the test
  int data_frames;
  int idle_frames;
  int align_frames;
  int segments_seen;
  int receiver_errors;

  // Alignment word of a frame position
  function automatic logic [LINK_W-1:0] align_word(int position);
    if (Large) return LINK_W'({16'h3CA5, 4'(position), 12'h5C3});
    else return LINK_W'({4'h3, 4'(position), 8'hA5});
  endfunction

  // Frame position carried by an alignment word, or -1
  function automatic int align_position(logic [LINK_W-1:0] word);
    for (int position = 0; position < FrameWords; position++) begin
      if (word == align_word(position)) return position;
    end
    return -1;
  endfunction

  // BCID that a crossing carries after the announced crossing resets
  function automatic int expected_bcid(int xing);
    int load = -1;
    foreach (bcr_loads[index]) if (bcr_loads[index] <= xing) load = bcr_loads[index];
    if (load < 0) return xing % orbit_length;
    if (bcr_value < orbit_length) return (bcr_value + xing - load) % orbit_length;
    if (xing == load) return bcr_value;
    return (xing - load - 1) % orbit_length;
  endfunction

  // BCR count of a crossing
  function automatic int expected_bcr(int xing);
    int count = 0;
    foreach (bcr_loads[index]) if (bcr_loads[index] <= xing) count++;
    return count % 8;
  endfunction

  // Slots that carry alignment frames after a resync
  function automatic bit resync_slot(int xing);
    foreach (resyncs[index]) begin
      if (xing >= resyncs[index] && xing < resyncs[index] + FrameDelay) return 1;
    end
    return 0;
  endfunction

  function automatic void fail(string message);
    receiver_errors++;
    tb_error($sformatf("receiver: crossing %0d: %s", slot_xing, message));
  endfunction

  // CRC of every frame bit ahead of the CRC field
  function automatic logic [15:0] frame_crc();
    logic [15:0] crc = 16'hFFFF;
    logic [31:0] last_word;
    for (int word = 0; word < 8; word++) begin
      for (int i = LINK_W - 1; i >= 0; i--) crc = crc16_bit(crc, words[word][i]);
    end
    if (Large) begin
      last_word = 32'(words[8]);
      for (int i = 31; i >= 16; i--) crc = crc16_bit(crc, last_word[i]);
    end
    return crc;
  endfunction

  // Check one data frame
  function automatic void check_data_frame();
    logic [223:0] segment_block;
    int bcid;
    int count;
    int flags;
    bit idle;
    int carried_bcid;
    logic [15:0] crc;
    logic [31:0] header;
    logic [31:0] second;

    header = 32'(words[0]);
    second = 32'(words[1]);
    segment_block = '0;
    if (Large) begin
      idle  = header[30];
      bcid  = int'(header[29:18]);
      count = int'(header[13:11]);
      flags = int'(header[10:3]);
      if (header[2:0] != 0) fail("reserved header bits set");
      for (int word = 1; word < 8; word++) segment_block[(7-word)*32+:32] = 32'(words[word]);
    end else begin
      idle  = header[14];
      bcid  = int'(header[13:2]);
      count = int'(header[1:0]);
      flags = int'(second[11:4]);
      for (int word = 2; word < 8; word++) segment_block[(7-word)*16+:16] = 16'(words[word]);
    end

    // Check the CRC
    crc = frame_crc();
    if (crc != 16'(words[8])) fail($sformatf("CRC %04h, expected %04h", 16'(words[8]), crc));

    // Check the BCID against the crossing fourteen slots back
    carried_bcid = expected_bcid(slot_xing - FrameDelay);
    if (bcid != carried_bcid) fail($sformatf("BCID %0d, expected %0d", bcid, carried_bcid));

    // Check the header fields
    if (flags[7]) fail("flag bit 7 set");
    if (count > NUM_SEGMENTS) fail($sformatf("segment count %0d", count));
    if (idle != (count == 0 && flags == 0)) fail("idle bit inconsistent");
    for (int slot = count; slot < NUM_SEGMENTS; slot++) begin
      if (segment_block[(NUM_SEGMENTS-1-slot)*SegmentBits+:SegmentBits] != 0) begin
        fail($sformatf("unused segment slot %0d not zero", slot));
      end
    end
    if (queue_clean_from >= 0 && slot_xing - FrameDelay >= queue_clean_from && flags[FlagQueue]) begin
      fail("QUEUE flag after recovery");
    end

    data_frames++;
    if (idle) idle_frames++;
    segments_seen += count;
  endfunction

  // Check the slot of one crossing
  function automatic void check_slot();
    bit alignment = 1;
    for (int word = 0; word < FrameWords; word++) begin
      if (words[word] != align_word(word)) alignment = 0;
    end
    if (slot_xing < FirstFrameXing || resync_slot(slot_xing)) begin
      if (!alignment) fail("expected an alignment frame");
      align_frames++;
    end else if (!words[0][LINK_W-1]) begin
      fail("no frame header, frame missing or late");
    end else begin
      check_data_frame();
    end
  endfunction

  // Write the frame record
  function automatic void log_slot();
    string line;
    line = $sformatf("F %0d", slot_xing);
    for (int word = 0; word < FrameWords; word++) begin
      if (Large) line = {line, $sformatf(" %08h", words[word])};
      else line = {line, $sformatf(" %04h", words[word])};
    end
    $fdisplay(log_fd, "%s", line);
  endfunction

  initial begin
    locked = 0;
    align_run = 0;
    data_frames = 0;
    idle_frames = 0;
    align_frames = 0;
    segments_seen = 0;
    receiver_errors = 0;
  end

  always @(posedge clk) begin
    int position;
    int phase;
    if (rst) begin
      locked = 0;
      align_run = 0;
      bcr_loads.delete();
      resyncs.delete();
    end else begin
      phase = cycle_count % XingCycles;
      slot_xing = cycle_count / XingCycles;

      // Search for nine alignment words in frame order
      if (!locked) begin
        position = align_position(m_link_data);
        if (position == 0) begin
          align_run = 1;
          align_offset = phase;
        end else if (position >= 0 && position == align_run) begin
          align_run++;
        end else begin
          align_run = 0;
        end
        if (align_run == FrameWords) begin
          locked = 1;
          lock_offset = align_offset;
          $display("receiver: locked in crossing %0d", slot_xing);
          if (lock_offset != 0) fail($sformatf("frames start at phase %0d", lock_offset));
        end
      end

      // Log every slot and check it once locked
      words[phase] = m_link_data;
      if (phase == FrameWords - 1) begin
        log_slot();
        if (locked) check_slot();
        else if (slot_xing >= FirstFrameXing) fail("no alignment found");
      end
    end
  end

endmodule

/* verilator coverage_on */
