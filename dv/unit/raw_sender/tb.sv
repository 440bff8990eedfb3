// Raw segment sender test

module tb;

  `include "hsl_unit_tb.svh"
  `include "hsl_unit_crc16.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Segments = 400;
  localparam int unsigned MaxWords = 16;
  localparam int unsigned CountWords = 8;
  localparam int unsigned Lanes = 16;
  localparam int unsigned TimeOut = 200000;

  logic                                                   rst_n;
  logic         [             2:0]                        rst_tmr_n;
  logic         [  RawSources-1:0]                        ready;
  raw_segment_t [  RawSources-1:0]                        segment;
  logic         [TriggerLanes-1:0][TriggerCountWidth-1:0] counts;
  logic         [  RawSources-1:0]                        start;
  logic         [  RawSources-1:0]                        read;
  raw_word_t    [  RawSources-1:0]                        word;
  logic         [  RawSources-1:0]                        sent;
  logic                                                   request;
  logic                                                   grant;
  logic                                                   out_valid;
  logic         [            31:0]                        out_word;
  logic                                                   out_ctrl;
  logic                                                   out_last;
  logic                                                   seu;

  `include "hsl_unit_reset.svh"

hsl_raw_sender u_dut (
      .clk_i       (clk),
      .rst_tmr_ni  (rst_tmr_n),
      .rst_ni      (rst_n),
      .ready_i     (ready),
      .segment_i   (segment),
      .counts_i    (counts),
      .start_o     (start),
      .read_o      (read),
      .word_i      (word),
      .sent_o      (sent),
      .request_o   (request),
      .grant_i     (grant),
      .word_valid_o(out_valid),
      .word_o      (out_word),
      .word_ctrl_o (out_ctrl),
      .word_last_o (out_last),
      .seu_o       (seu)
  );

  // One segment as a source offers it
  typedef struct {
    int unsigned                                    source;
    raw_segment_t                                   header;
    logic [31:0]                                    words[$];
    bit                                             double[$];
    logic [TriggerLanes-1:0][TriggerCountWidth-1:0] counts;
  } offer_t;

  offer_t      offers      [RawSources] [$];
  offer_t      sending     [         $];
  int unsigned made = 0;
  int unsigned checked = 0;
  int unsigned turns = 0;
  int unsigned reads_left  [RawSources];
  bit          taken       [RawSources];
  int          previous;
  logic        grant_state;
  logic        busy;

  // Draw a segment of one source
  function automatic offer_t draw_offer(input int unsigned source);
    offer_t offer;
    int unsigned count;
    offer.source = source;
    count = random_range(StreamData, MaxWords);
    offer.header = '0;
    offer.header.frame_type = (source == RawSourceSpy) ? FrameTypeSpy : FrameTypeTrigger;
    offer.header.last = random_range(StreamData, 3) == 0;
    offer.header.layer = 1'(random_range(StreamData, 1));
    offer.header.bus = LaneWidth'(random_range(StreamData, 7));
    offer.header.number = CrossingNumWidth'(random_word(StreamData));
    offer.header.segment = RawSegmentIndexWidth'(random_range(StreamData, 31));
    offer.header.count = RawWordCountWidth'(count);
    offer.header.field = CountWidth'(random_word(StreamData));
    offer.header.truncated = random_range(StreamData, 4) == 0;
    offer.header.count_words = (source == RawSourceTrigger) && offer.header.last;
    for (int index = 0; index < count; index++) begin
      offer.words.push_back(random_word(StreamData));
      offer.double.push_back(random_range(StreamData, 15) == 0);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      offer.counts[lane] = TriggerCountWidth'(random_range(StreamData, TriggerSlotWords));
    end
    return offer;
  endfunction

  // Offer the head segment of each source, updated between clock edges
  always @(negedge clk) begin
    for (int source = 0; source < RawSources; source++) begin
      ready[source]   = offers[source].size() != 0;
      segment[source] = ready[source] ? offers[source][0].header : raw_segment_t'('x);
    end
    counts = (offers[RawSourceTrigger].size() != 0) ? offers[RawSourceTrigger][0].counts : '0;
  end

  // Grant a request one cycle later on some cycles, as the framer does
  assign grant = grant_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_state <= 1'b0;
      busy <= 1'b0;
    end else begin
      grant_state <= 1'b0;
      if (!busy && !grant_state && request && (random_range(StreamReady, 2) != 0)) begin
        grant_state <= 1'b1;
        busy <= 1'b1;
      end
      if (out_valid && out_last) begin
        busy <= 1'b0;
      end
    end
  end

  // Return each read word two cycles after the read, with noise in the other cycles. The sender
  // picks its source in the cycle of the grant and starts it in the next one.
  raw_word_t return_q[RawSources];
  bit        grant_both;

  always @(posedge clk) begin
    for (int source = 0; source < RawSources; source++) begin
      word[source] <= return_q[source];
      return_q[source] <= '{
          word: random_word(StreamStray),
          single_error: 1'bx,
          double_error: 1'bx
      };
    end
    if (rst_n) begin
      for (int source = 0; source < RawSources; source++) begin
        if (start[source]) begin
          if (!ready[source]) fail($sformatf("source %0d started while not ready", source));
          if (grant_both && (source == previous)) begin
            fail($sformatf("source %0d started twice in turn while both were ready", source));
          end
          if (grant_both) turns++;
          taken[source] = 1'b1;
          reads_left[source] = offers[source][0].header.count;
          previous = source;
          sending.push_back(offers[source][0]);
        end
        if (read[source]) begin
          automatic offer_t offer = offers[source][0];
          automatic int index = offer.header.count - reads_left[source];
          if (!taken[source] || (reads_left[source] == 0)) begin
            fail($sformatf("source %0d read outside its segment", source));
          end else begin
            return_q[source] <= '{
                word: offer.words[index],
                single_error: 1'b0,
                double_error: offer.double[index]
            };
            reads_left[source]--;
          end
        end
        if (sent[source]) begin
          if (!taken[source]) fail($sformatf("source %0d sent without a start", source));
          if (reads_left[source] != 0) begin
            fail($sformatf("source %0d sent with %0d words unread", source, reads_left[source]));
          end
          taken[source] = 1'b0;
          void'(offers[source].pop_front());
        end
      end
    end
    grant_both = rst_n && grant && request && ready[0] && ready[1];
  end

  // Compare every output segment with the segment started
  logic [31:0] words_seen[$];
  logic        ctrl_seen [$];

  task automatic check_segment();
    offer_t        offer;
    logic   [31:0] expected     [$];
    logic          expected_ctrl[$];
    logic   [15:0] crc;
    bit            double;
    if (sending.size() == 0) begin
      fail("segment on the output without a start");
      return;
    end
    offer  = sending.pop_front();
    double = 1'b0;
    expected.push_back({
                       WordTypeHeader,
                       offer.header.frame_type,
                       offer.header.last,
                       offer.header.layer,
                       offer.header.bus,
                       3'b000,
                       offer.header.number
                       });
    expected_ctrl.push_back(1'b1);
    foreach (offer.words[index]) begin
      expected.push_back(offer.words[index]);
      expected_ctrl.push_back(1'b0);
      double |= offer.double[index];
    end
    if (offer.header.count_words) begin
      for (int index = 0; index < CountWords; index++) begin
        expected.push_back({16'(offer.counts[2*index]), 16'(offer.counts[2*index+1])});
        expected_ctrl.push_back(1'b0);
      end
    end
    expected.push_back({WordTypeTrailer, 12'h000, offer.header.number});
    expected_ctrl.push_back(1'b1);
    expected.push_back({3'b000, offer.header.segment, 3'b000, offer.header.count, offer.header.field
                       });
    expected_ctrl.push_back(1'b0);
    crc = 16'hFFFF;
    foreach (expected[index]) crc = crc_step(crc, expected[index], 32);
    crc = crc_step(crc, {double, offer.header.truncated, 14'h0000, 16'h0000}, 16);
    expected.push_back({double, offer.header.truncated, 14'h0000, crc});
    expected_ctrl.push_back(1'b0);
    if (words_seen.size() != expected.size()) begin
      fail($sformatf(
           "segment %0d of source %0d has %0d words, expected %0d",
           checked,
           offer.source,
           words_seen.size(),
           expected.size()
           ));
    end else begin
      foreach (expected[index]) begin
        if ((words_seen[index] !== expected[index]) || (ctrl_seen[index] !== expected_ctrl[index])) begin
          fail($sformatf(
               "segment %0d of source %0d word %0d: %h/%0b, expected %h/%0b",
               checked,
               offer.source,
               index,
               words_seen[index],
               ctrl_seen[index],
               expected[index],
               expected_ctrl[index]
               ));
        end
      end
    end
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      words_seen.push_back(out_word);
      ctrl_seen.push_back(out_ctrl);
      if (out_last) begin
        check_segment();
        words_seen.delete();
        ctrl_seen.delete();
      end
    end
  end

  // Make segments at random times, often on both sources at once
  task automatic make_segments(input int unsigned source);
    while (made < Segments) begin
      repeat (random_range(StreamLane + source, 40)) @(negedge clk);
      if (offers[source].size() < 2) begin
        offers[source].push_back(draw_offer(source));
        made++;
      end
    end
  endtask

  initial begin
    previous = RawSourceTrigger;
    foreach (taken[source]) taken[source] = 1'b0;
    reset();
    $display("tb: both sources ready at reset release");
    offers[RawSourceSpy].push_back(draw_offer(RawSourceSpy));
    offers[RawSourceTrigger].push_back(draw_offer(RawSourceTrigger));
    made = 2;
    fork
      make_segments(RawSourceSpy);
      make_segments(RawSourceTrigger);
    join
    $display("tb: %0d segments offered, waiting for the last", made);
    fork
      wait ((checked == made) && (offers[0].size() == 0) && (offers[1].size() == 0));
      begin
        repeat (TimeOut) @(posedge clk);
        time_out();
      end
    join_any
    disable fork;
    repeat (5) @(posedge clk);
    if (turns == 0) fail("both sources were never ready at once");
    if (seu) fail("voter mismatch without an upset");
    $display("tb: %0d segments checked, %0d starts with both sources ready", checked, turns);
    finish_test(errors);
  end

endmodule
