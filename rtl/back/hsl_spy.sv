// Raw-hit spy capture and buffer

module hsl_spy
  import hsl_pkg::*;
(
    input  logic                                             clk_i,
    input  logic          [          2:0]                    rst_tmr_ni,
    input  logic                                             rst_ni,
    input  front_slot_t                                      slot_i,
    input  crossing_tag_t [ NumSlots-1:0]                    tags_i,
    input  logic          [NumLayers-1:0][BusesPerLayer-1:0] received_i,
    input  hit_word_t     [NumLayers-1:0][BusesPerLayer-1:0] raw_i,
    input  spy_cfg_t                                         cfg_i,
    output logic                                             ready_o,
    output raw_segment_t                                     segment_o,
    input  logic                                             start_i,
    input  logic                                             read_i,
    output raw_word_t                                        word_o,
    input  logic                                             sent_i,
    output spy_status_t                                      status_o,
    output spy_events_t                                      events_o,
    output logic                                             seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumHalves = 2;
  localparam int unsigned OffsetWidth = $clog2(SpySegmentWords);

  typedef enum logic [1:0] {
    HalfFree,
    HalfCapturing,
    HalfReady
  } half_state_e;

  typedef struct packed {
    front_slot_t                 slot;
    logic [NumSlots-1:0] sample;
    half_state_e [NumHalves-1:0] half;
    logic                        next_half;
    logic                        capturing;
    logic                        capture_half;
    logic                        layer;
    logic [LaneWidth-1:0]        bus;
    logic [SpyCountWidth-1:0]    count;
    logic [CountWidth-1:0]       dropped;
    spy_record_t [NumHalves-1:0] record;
  } capture_t;

  // Segment being offered: its half, its index in the capture and the next word to read
  typedef struct packed {
    logic                       half;
    logic [SpySegmentWidth-1:0] segment;
    logic [OffsetWidth-1:0]     offset;
  } send_t;

  capture_t                             cap_q;
  capture_t                             cap_d;
  send_t                                send_q;
  send_t                                send_d;
  logic          [                 1:0] mismatch;

  // Segment offered to the sender
  spy_record_t                          send_record;
  logic          [   SpyCountWidth-1:0] send_base;
  logic          [   SpyCountWidth-1:0] send_remaining;
  logic                                 send_last;
  logic                                 send_release;
  logic                                 send_half;
  logic          [    SpyAddrWidth-1:0] send_addr;

  // Capture decisions of the current slot, which trails the front slot by one cycle
  logic                                 start;
  logic                                 sampled;
  logic                                 take;
  logic                                 active;
  logic                                 sel_layer;
  logic          [       LaneWidth-1:0] sel_bus;
  logic                                 word_valid;
  logic                                 keep_word;
  logic                                 drop_word;
  logic          [CrossingNumWidth-1:0] ratio_mask;
  crossing_tag_t                        tag;

  assign tag = tags_i[cap_q.slot.index];
  assign ratio_mask = ~({CrossingNumWidth{1'b1}} << cfg_i.ratio);
  assign start = cap_q.slot.open && cap_q.slot.first;
  assign sampled = start && cap_q.sample[cap_q.slot.index];
  assign take = sampled && (cap_q.half[cap_q.next_half] == HalfFree);
  assign active = start ? take : cap_q.capturing;
  assign sel_layer = start ? cfg_i.layer : cap_q.layer;
  assign sel_bus = start ? cfg_i.bus : cap_q.bus;
  assign word_valid = active && received_i[sel_layer][sel_bus];
  assign keep_word = word_valid && (start || (cap_q.count < SpyCountWidth'(SpyCaptureWords)));
  assign drop_word = word_valid && !keep_word;

  always_comb begin
    cap_d = cap_q;
    cap_d.slot = slot_i;

    // Decide sampling from the number a crossing takes at its start. A late start can change
    // the number before the spy sees the window open, so the decision is frozen once the tag
    // is marked late.
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (!tags_i[slot].late) begin
        cap_d.sample[slot] = cfg_i.enable && ((tags_i[slot].number & ratio_mask) == '0);
      end
    end

    // Open a capture in the half the next one takes
    if (start) begin
      cap_d.capturing = take;
      cap_d.layer = cfg_i.layer;
      cap_d.bus = cfg_i.bus;
      cap_d.count = '0;
      cap_d.dropped = '0;
      if (take) begin
        cap_d.capture_half = cap_q.next_half;
        cap_d.next_half = !cap_q.next_half;
        cap_d.half[cap_q.next_half] = HalfCapturing;
      end
    end

    // Count kept and dropped words
    if (keep_word) begin
      cap_d.count = cap_d.count + 1'b1;
    end
    if (drop_word && (cap_d.dropped != '1)) begin
      cap_d.dropped = cap_d.dropped + 1'b1;
    end

    // Close the capture with its crossing
    if (active && cap_q.slot.last) begin
      cap_d.capturing = 1'b0;
      cap_d.record[cap_d.capture_half] = '{
          number: tag.number,
          layer: cap_d.layer,
          bus: cap_d.bus,
          count: cap_d.count,
          dropped: cap_d.dropped
      };
      cap_d.half[cap_d.capture_half] = HalfReady;
    end

    // Free the half whose last segment has gone
    if (send_release) begin
      cap_d.half[send_half] = HalfFree;
    end
  end

  hsl_tmr_reg #(
      .Width($bits(capture_t))
  ) u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cap_d),
      .q_o       (cap_q),
      .mismatch_o(mismatch[0])
  );

  // Encode and write the kept word
  logic                          write_q;
  logic                          write_half_q;
  logic      [ SpyAddrWidth-1:0] write_addr_q;
  logic      [  SpyRamWidth-1:0] write_data_q;
  logic      [SpyCheckWidth-1:0] check;
  hit_word_t                     sel_word;
  logic                          read_half_q;

  assign sel_word = raw_i[sel_layer][sel_bus];

  hsl_secded_enc #(
      .DataWidth(SpyDataWidth)
  ) u_encode (
      .data_i (sel_word),
      .check_o(check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_half_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
      read_half_q <= 1'b0;
    end else begin
      write_q <= keep_word;
      write_half_q <= start ? cap_q.next_half : cap_q.capture_half;
      write_addr_q <= (start ? '0 : cap_q.count[SpyAddrWidth-1:0]);
      write_data_q <= {check, sel_word};
      read_half_q <= send_half;
    end
  end

  // Buffer halves, one capture each
  logic [NumHalves-1:0][SpyRamWidth-1:0] ram_rdata;
  logic [NumHalves-1:0]                  ram_write;
  logic [NumHalves-1:0]                  ram_read;

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    assign ram_write[half] = write_q && (write_half_q == half[0]);
    assign ram_read[half]  = read_i && (send_half == half[0]);

    hsl_ram_sp #(
        .Depth(SpyCaptureWords),
        .Width(SpyRamWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_write[half] || ram_read[half]),
        .we_i   (ram_write[half]),
        .addr_i (ram_write[half] ? write_addr_q : send_addr),
        .wdata_i(write_data_q),
        .rdata_o(ram_rdata[half])
    );
  end

  // Decode the word read for the sender, which returns it two cycles after the read
  logic [SpyDataWidth-1:0] read_word;
  logic                    read_single;
  logic                    read_double;
  logic                    read_valid_q;

  hsl_secded_dec #(
      .DataWidth(SpyDataWidth)
  ) u_decode (
      .data_i  (ram_rdata[read_half_q][SpyDataWidth-1:0]),
      .check_i (ram_rdata[read_half_q][SpyRamWidth-1:SpyDataWidth]),
      .data_o  (read_word),
      .single_o(read_single),
      .double_o(read_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      word_o <= '0;
    end else begin
      read_valid_q <= read_i;
      word_o <= '0;
      if (read_valid_q) begin
        word_o <= '{word: read_word, single_error: read_single, double_error: read_double};
      end
    end
  end

  // Offer the segments of the ready half in order
  assign send_half = send_q.half;
  assign send_record = cap_q.record[send_q.half];
  assign send_base = SpyCountWidth'({send_q.segment, OffsetWidth'(0)});
  assign send_remaining = send_record.count - send_base;
  assign send_last = send_remaining <= SpyCountWidth'(SpySegmentWords);
  assign send_release = sent_i && send_last;
  assign send_addr = {send_q.segment, send_q.offset};

  assign ready_o = cap_q.half[send_q.half] == HalfReady;

  always_comb begin
    segment_o = '0;
    segment_o.frame_type = FrameTypeSpy;
    segment_o.last = send_last;
    segment_o.layer = send_record.layer;
    segment_o.bus = send_record.bus;
    segment_o.number = send_record.number;
    segment_o.segment = RawSegmentIndexWidth'(send_q.segment);
    segment_o.count = send_last ? RawWordCountWidth'(send_remaining)
                                : RawWordCountWidth'(SpySegmentWords);
    segment_o.field = send_record.dropped;
    segment_o.truncated = send_record.dropped != '0;
  end

  // Step the read offset per word and the segment per segment sent
  always_comb begin
    send_d = send_q;
    if (read_i) begin
      send_d.offset = send_q.offset + 1'b1;
    end
    if (sent_i) begin
      send_d.offset  = '0;
      send_d.segment = send_q.segment + 1'b1;
      if (send_last) begin
        send_d.segment = '0;
        send_d.half = !send_q.half;
      end
    end
  end

  hsl_tmr_reg #(
      .Width($bits(send_t))
  ) u_send (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (send_d),
      .q_o       (send_q),
      .mismatch_o(mismatch[1])
  );

  // Register the voter mismatch flag
  // The flag compares every copy of the capture and sender state, which left almost no margin as a
  // path to the port after layout, so it leaves from a flop and is counted one cycle late.
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= |mismatch;
    end
  end

  assign seu_o = seu_q;

  // Only the number and late mark of a crossing tag matter here
  logic unused_tag;
  always_comb begin
    unused_tag = ^{tag.bank_select, tag.calibration, tag.resync, tag.inserted, tag.late,
                   tag.id_mismatch};
    for (int slot = 0; slot < NumSlots; slot++) begin
      unused_tag ^= ^{tags_i[slot].bank_select, tags_i[slot].calibration, tags_i[slot].resync,
                      tags_i[slot].inserted, tags_i[slot].id_mismatch};
    end
  end

  // Status and events
  always_comb begin
    status_o.held = '0;
    for (int half = 0; half < NumHalves; half++) begin
      status_o.held = status_o.held + 2'(cap_q.half[half] != HalfFree);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '{
          captured: take,
          skipped: sampled && !take,
          dropped: drop_word,
          segment_sent: sent_i,
          single_error: read_valid_q && read_single,
          double_error: read_valid_q && read_double
      };
    end
  end

  `HSL_ASSERT_NEVER(ReadAndWriteOneHalf, |(ram_write & ram_read), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(ReleaseUnsent, send_release && (cap_q.half[send_half] != HalfReady), clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(CaptureOverBusyHalf,
                    start && take && (cap_q.half[cap_q.next_half] != HalfFree), clk_i, rst_ni)
  `HSL_ASSERT(CountBounded, cap_q.count <= SpyCountWidth'(SpyCaptureWords), clk_i, rst_ni)
  `HSL_ASSERT(ReadWithinCapture, read_i |-> {1'b0, send_addr} < send_record.count, clk_i, rst_ni)
  `HSL_ASSERT(ReadWhenReady, read_i || start_i || sent_i |-> ready_o, clk_i, rst_ni)
  `HSL_ASSERT(ReadWithinSegment, read_i |-> {1'b0, send_q.offset} < segment_o.count, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {ready_o, word_o, events_o}, clk_i, rst_ni)

endmodule
