// Spy segment sender

module hsl_spy_sender
  import hsl_pkg::*;
(
    input  logic                    clk_i,
    input  logic [             2:0] rst_tmr_ni,
    input  logic                    rst_ni,
    input  logic                    ready_i,
    input  spy_record_t             record_i,
    output logic                    half_o,
    output logic                    release_o,
    output logic                    read_o,
    output logic [SpyAddrWidth-1:0] read_addr_o,
    input  logic [ SpyRamWidth-1:0] read_data_i,
    output logic                    request_o,
    input  logic                    grant_i,
    output logic                    word_valid_o,
    output logic [            31:0] word_o,
    output logic                    word_ctrl_o,
    output logic                    word_last_o,
    output logic                    segment_sent_o,
    output logic                    single_o,
    output logic                    double_o,
    output logic                    seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned SegmentCountWidth = $clog2(SpySegmentWords + 1);
  localparam int unsigned FlagDoubleError = 15;
  localparam int unsigned FlagTruncated = 14;

  typedef enum logic [2:0] {
    SendIdle,
    SendHeader,
    SendWords,
    SendTrailerHeader,
    SendBody1,
    SendBody2
  } send_state_e;

  typedef struct packed {
    send_state_e                  state;
    logic                         half;
    logic [SpySegmentWidth-1:0]   segment;
    logic [SpyCountWidth-1:0]     index;
    logic [SegmentCountWidth-1:0] words;
    logic [SegmentCountWidth-1:0] left;
  } sequencer_t;

  typedef enum logic [1:0] {
    KindFixed,
    KindHeader,
    KindRam,
    KindBody2
  } word_kind_e;

  sequencer_t                         seq_q;
  sequencer_t                         seq_d;
  logic       [    SpyCountWidth-1:0] remaining;
  logic       [SegmentCountWidth-1:0] segment_words;
  logic                               last_segment;
  logic                               issue;
  word_kind_e                         issue_kind;
  logic       [                 31:0] issue_word;
  logic                               issue_ctrl;

  // Words still to send and the size of the next segment
  assign remaining = record_i.count - seq_q.index;
  assign last_segment = remaining <= SpyCountWidth'(SpySegmentWords);
  assign segment_words = last_segment ? SegmentCountWidth'(remaining)
                                      : SegmentCountWidth'(SpySegmentWords);

  // Step through the words of a segment, one per cycle once granted
  always_comb begin
    seq_d = seq_q;
    request_o = 1'b0;
    release_o = 1'b0;
    issue = 1'b0;
    issue_kind = KindFixed;
    issue_word = '0;
    issue_ctrl = 1'b1;
    read_o = 1'b0;
    segment_sent_o = 1'b0;
    case (seq_q.state)
      SendIdle: begin
        request_o = ready_i;
        if (ready_i && grant_i) begin
          seq_d.state = SendHeader;
        end
      end
      SendHeader: begin
        issue = 1'b1;
        issue_kind = KindHeader;
        issue_word = {
          WordTypeHeader,
          FrameTypeSpy,
          last_segment,
          record_i.layer,
          record_i.bus,
          3'b000,
          record_i.number
        };
        seq_d.words = segment_words;
        seq_d.left = segment_words;
        seq_d.state = (segment_words != '0) ? SendWords : SendTrailerHeader;
      end
      SendWords: begin
        issue = 1'b1;
        issue_kind = KindRam;
        issue_ctrl = 1'b0;
        read_o = 1'b1;
        seq_d.index = seq_q.index + 1'b1;
        seq_d.left = seq_q.left - 1'b1;
        if (seq_q.left == SegmentCountWidth'(1)) begin
          seq_d.state = SendTrailerHeader;
        end
      end
      SendTrailerHeader: begin
        issue = 1'b1;
        issue_word = {WordTypeTrailer, 12'h000, record_i.number};
        seq_d.state = SendBody1;
      end
      SendBody1: begin
        issue = 1'b1;
        issue_ctrl = 1'b0;
        issue_word = {
          3'b000,
          seq_q.segment,
          3'b000,
          SpySegmentWidth'(seq_q.words),
          record_i.dropped
        };
        seq_d.state = SendBody2;
      end
      SendBody2: begin
        issue = 1'b1;
        issue_kind = KindBody2;
        issue_ctrl = 1'b0;
        issue_word[16+FlagTruncated] = record_i.dropped != '0;
        segment_sent_o = 1'b1;
        seq_d.state = SendIdle;
        seq_d.segment = seq_q.segment + 1'b1;
        if (remaining == '0) begin
          release_o = 1'b1;
          seq_d.half = !seq_q.half;
          seq_d.segment = '0;
          seq_d.index = '0;
        end
      end
      default: begin
        seq_d.state = SendIdle;
      end
    endcase
  end

  hsl_tmr_reg #(
      .Width($bits(sequencer_t))
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .mismatch_o(seu_o)
  );

  assign half_o = seq_q.half;
  assign read_addr_o = seq_q.index[SpyAddrWidth-1:0];

  // Word pipeline: issue, buffer read, output
  logic                              s1_valid_q;
  word_kind_e                        s1_kind_q;
  logic       [                31:0] s1_word_q;
  logic                              s1_ctrl_q;
  logic                              s2_valid_q;
  word_kind_e                        s2_kind_q;
  logic       [                31:0] s2_word_q;
  logic                              s2_ctrl_q;
  logic                              segment_double_q;
  logic       [                15:0] crc_q;
  logic       [    SpyDataWidth-1:0] ram_data;
  logic                              ram_single;
  logic                              ram_double;
  logic       [                31:0] s2_word;
  logic                              ram_word;

  hsl_secded_dec #(
      .DataWidth(SpyDataWidth)
  ) u_decode (
      .data_i  (read_data_i[SpyDataWidth-1:0]),
      .check_i (read_data_i[SpyRamWidth-1:SpyDataWidth]),
      .data_o  (ram_data),
      .single_o(ram_single),
      .double_o(ram_double)
  );

  assign ram_word = s1_valid_q && (s1_kind_q == KindRam);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= KindFixed;
      s1_word_q <= '0;
      s1_ctrl_q <= 1'b1;
      s2_valid_q <= 1'b0;
      s2_kind_q <= KindFixed;
      s2_word_q <= '0;
      s2_ctrl_q <= 1'b1;
      segment_double_q <= 1'b0;
      single_o <= 1'b0;
      double_o <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s1_kind_q <= issue_kind;
      s1_word_q <= issue_word;
      s1_ctrl_q <= issue_ctrl;
      s2_valid_q <= s1_valid_q;
      s2_kind_q <= s1_kind_q;
      s2_ctrl_q <= s1_ctrl_q;
      s2_word_q <= s1_word_q;
      if (ram_word) begin
        s2_word_q <= ram_data;
      end else if (s1_kind_q == KindBody2) begin
        s2_word_q[16+FlagDoubleError] <= segment_double_q;
      end
      if (s1_valid_q && (s1_kind_q == KindHeader)) begin
        segment_double_q <= 1'b0;
      end else if (ram_word && ram_double) begin
        segment_double_q <= 1'b1;
      end
      single_o <= ram_word && ram_single;
      double_o <= ram_word && ram_double;
    end
  end

  // CRC over the words as they leave; the last half word carries it
  assign s2_word = (s2_kind_q == KindBody2) ? {s2_word_q[31:16], crc16_half(crc_q, s2_word_q[31:16])}
                                            : s2_word_q;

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

  `HSL_ASSERT(GrantOnRequest, grant_i |-> request_o, clk_i, rst_ni)
  `HSL_ASSERT(ReadWithinCapture, read_o |-> seq_q.index < record_i.count, clk_i, rst_ni)
  `HSL_ASSERT(ReleaseWhenSent, release_o |-> seq_q.index == record_i.count, clk_i, rst_ni)
  `HSL_ASSERT(SegmentBounded, seq_q.words <= SegmentCountWidth'(SpySegmentWords), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {word_valid_o, word_last_o, request_o, release_o, read_o}, clk_i,
                    rst_ni)

endmodule
