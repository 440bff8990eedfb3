// Raw segment sender

module hsl_raw_sender
  import hsl_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic         [             2:0]                        rst_tmr_ni,
    input  logic                                                   rst_ni,
    input  logic         [  RawSources-1:0]                        ready_i,
    input  raw_segment_t [  RawSources-1:0]                        segment_i,
    input  logic         [TriggerLanes-1:0][TriggerCountWidth-1:0] counts_i,
    output logic         [  RawSources-1:0]                        start_o,
    output logic         [  RawSources-1:0]                        read_o,
    input  raw_word_t    [  RawSources-1:0]                        word_i,
    output logic         [  RawSources-1:0]                        sent_o,
    output logic                                                   request_o,
    input  logic                                                   grant_i,
    output logic                                                   word_valid_o,
    output logic         [            31:0]                        word_o,
    output logic                                                   word_ctrl_o,
    output logic                                                   word_last_o,
    output logic                                                   seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned CountIndexWidth = $clog2(TriggerCountWords);
  localparam int unsigned FlagDoubleError = 15;
  localparam int unsigned FlagTruncated = 14;
  localparam int unsigned HalfWidth = 16;

  typedef enum logic [2:0] {
    SendIdle,
    SendHeader,
    SendWords,
    SendCounts,
    SendTrailerHeader,
    SendBody1,
    SendBody2
  } send_state_e;

  typedef struct packed {
    send_state_e                  state;
    logic                         request;
    logic [RawSources-1:0]        start;
    raw_segment_t                 segment;
    logic                         source;
    logic                         previous;
    logic [RawWordCountWidth-1:0] left;
    logic [CountIndexWidth-1:0]   count_index;
  } sequencer_t;

  typedef enum logic [1:0] {
    KindFixed,
    KindHeader,
    KindRaw,
    KindBody2
  } word_kind_e;

  // Spy first after reset: the trigger readout counts as the previous sender
  localparam sequencer_t SequencerReset = '{
      state: SendIdle,
      source: 1'(RawSourceSpy),
      previous: 1'(RawSourceTrigger),
      default: '0
  };

  sequencer_t                   seq_q;
  sequencer_t                   seq_d;
  raw_segment_t                 segment;
  raw_segment_t                 source_segment;
  logic                         both_ready;
  logic                         pick;
  logic                         issue;
  word_kind_e                   issue_kind;
  logic         [         31:0] issue_word;
  logic                         issue_ctrl;
  logic                         read;
  logic                         sent;
  logic         [HalfWidth-1:0] count_high;
  logic         [HalfWidth-1:0] count_low;

  assign segment = seq_q.segment;
  assign source_segment = segment_i[seq_q.source];
  assign both_ready = &ready_i;
  assign pick = both_ready ? !seq_q.previous : ready_i[RawSourceTrigger];

  // Count words pair the kept counts of two lanes
  assign count_high = HalfWidth'(counts_i[2*seq_q.count_index]);
  assign count_low = HalfWidth'(counts_i[2*seq_q.count_index+1]);

  // Step through the words of a segment, one per cycle once granted
  always_comb begin
    seq_d = seq_q;
    seq_d.request = 1'b0;
    seq_d.start = '0;
    issue = 1'b0;
    issue_kind = KindFixed;
    issue_word = '0;
    issue_ctrl = 1'b1;
    read = 1'b0;
    sent = 1'b0;
    case (seq_q.state)
      // Request and start from flops, and take the descriptor with the grant, so that no path
      // runs from a source's port through this unit to the framer or back
      SendIdle: begin
        seq_d.request = |ready_i;
        if (seq_q.request && grant_i) begin
          seq_d.request = 1'b0;
          seq_d.state = SendHeader;
          seq_d.source = pick;
          seq_d.start[pick] = 1'b1;
          seq_d.segment = segment_i[pick];
        end
      end
      // Read the first hit word with the header, so that it returns in time for its slot
      SendHeader: begin
        issue = 1'b1;
        issue_kind = KindHeader;
        issue_word = {
          WordTypeHeader,
          segment.frame_type,
          segment.last,
          segment.layer,
          segment.bus,
          3'b000,
          segment.number
        };
        seq_d.left = segment.count;
        seq_d.count_index = '0;
        if (segment.count != '0) begin
          read = 1'b1;
          seq_d.state = SendWords;
        end else if (segment.count_words) begin
          seq_d.state = SendCounts;
        end else begin
          seq_d.state = SendTrailerHeader;
        end
      end
      SendWords: begin
        issue = 1'b1;
        issue_kind = KindRaw;
        issue_ctrl = 1'b0;
        read = seq_q.left != RawWordCountWidth'(1);
        seq_d.left = seq_q.left - 1'b1;
        if (seq_q.left == RawWordCountWidth'(1)) begin
          seq_d.state = segment.count_words ? SendCounts : SendTrailerHeader;
        end
      end
      SendCounts: begin
        issue = 1'b1;
        issue_ctrl = 1'b0;
        issue_word = {count_high, count_low};
        seq_d.count_index = seq_q.count_index + 1'b1;
        if (seq_q.count_index == '1) begin
          seq_d.state = SendTrailerHeader;
        end
      end
      SendTrailerHeader: begin
        issue = 1'b1;
        issue_word = {WordTypeTrailer, 12'h000, segment.number};
        seq_d.state = SendBody1;
      end
      SendBody1: begin
        issue = 1'b1;
        issue_ctrl = 1'b0;
        issue_word = {3'b000, segment.segment, 3'b000, segment.count, segment.field};
        seq_d.state = SendBody2;
      end
      SendBody2: begin
        issue = 1'b1;
        issue_kind = KindBody2;
        issue_ctrl = 1'b0;
        issue_word[HalfWidth+FlagTruncated] = segment.truncated;
        sent = 1'b1;
        seq_d.previous = seq_q.source;
        seq_d.state = SendIdle;
      end
      default: begin
        seq_d.state = SendIdle;
      end
    endcase
  end

  hsl_tmr_reg #(
      .Width     ($bits(sequencer_t)),
      .ResetValue(SequencerReset)
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .mismatch_o(seu_o)
  );

  assign request_o = seq_q.request;
  assign start_o   = seq_q.start;

  // Route the read and the end of the segment to the source being sent
  always_comb begin
    read_o = '0;
    sent_o = '0;
    read_o[seq_q.source] = read;
    sent_o[seq_q.source] = sent;
  end

  // Word pipeline: issue, source word, output
  logic              s1_valid_q;
  word_kind_e        s1_kind_q;
  logic              s1_source_q;
  logic       [31:0] s1_word_q;
  logic              s1_ctrl_q;
  logic              s2_valid_q;
  word_kind_e        s2_kind_q;
  logic       [31:0] s2_word_q;
  logic              s2_ctrl_q;
  logic              segment_double_q;
  logic       [15:0] crc_q;
  logic       [31:0] s2_word;
  logic              raw_word;
  logic       [31:0] returned_word;
  logic              returned_double;

  assign returned_word = word_i[s1_source_q].word;
  assign returned_double = word_i[s1_source_q].double_error;
  assign raw_word = s1_valid_q && (s1_kind_q == KindRaw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= KindFixed;
      s1_source_q <= 1'b0;
      s1_word_q <= '0;
      s1_ctrl_q <= 1'b1;
      s2_valid_q <= 1'b0;
      s2_kind_q <= KindFixed;
      s2_word_q <= '0;
      s2_ctrl_q <= 1'b1;
      segment_double_q <= 1'b0;
    end else begin
      s1_valid_q  <= issue;
      s1_kind_q   <= issue_kind;
      s1_source_q <= seq_q.source;
      s1_word_q   <= issue_word;
      s1_ctrl_q   <= issue_ctrl;
      s2_valid_q  <= s1_valid_q;
      s2_kind_q   <= s1_kind_q;
      s2_ctrl_q   <= s1_ctrl_q;
      s2_word_q   <= s1_word_q;
      if (raw_word) begin
        s2_word_q <= returned_word;
      end else if (s1_kind_q == KindBody2) begin
        s2_word_q[HalfWidth+FlagDoubleError] <= segment_double_q;
      end
      if (s1_valid_q && (s1_kind_q == KindHeader)) begin
        segment_double_q <= 1'b0;
      end else if (raw_word && returned_double) begin
        segment_double_q <= 1'b1;
      end
    end
  end

  // CRC over the words as they leave; the last half word carries it
  assign s2_word = (s2_kind_q == KindBody2) ? {s2_word_q[31:16], crc16_half(
      crc_q, s2_word_q[31:16]
  )} : s2_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (s2_valid_q) begin
      crc_q <= crc16_word((s2_kind_q == KindHeader) ? CrcInit : crc_q, s2_word_q);
    end
  end

  assign word_valid_o = s2_valid_q;
  assign word_o = s2_word;
  assign word_ctrl_o = s2_ctrl_q;
  assign word_last_o = s2_valid_q && (s2_kind_q == KindBody2);

  // Single errors are counted by the source
  logic unused_single;
  assign unused_single = ^{word_i[0].single_error, word_i[1].single_error};

  `HSL_ASSERT(GrantOnRequest, grant_i |-> request_o, clk_i, rst_ni)
  `HSL_ASSERT(StartWhenReady, |start_o |-> |(start_o & ready_i), clk_i, rst_ni)
  `HSL_ASSERT(RequestWhileReady, request_o |-> |ready_i, clk_i, rst_ni)
  `HSL_ASSERT(SegmentHeld, (seq_q.state != SendIdle) && !sent |=> $stable(source_segment), clk_i,
              rst_ni)
  `HSL_ASSERT(SegmentBounded, segment.count <= RawWordCountWidth'(RawSegmentWords), clk_i, rst_ni)
  `HSL_ASSERT(SpyHasNoCounts, seq_q.source == 1'(RawSourceSpy) |-> !segment.count_words, clk_i,
              rst_ni)
  `HSL_ASSERT(TakeTurnsWhenBothReady,
              request_o && grant_i && both_ready |-> (pick != seq_q.previous), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {word_valid_o, word_last_o, request_o, start_o, read_o, sent_o},
                    clk_i, rst_ni)

endmodule
