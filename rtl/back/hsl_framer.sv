// Output framer

module hsl_framer
  import hsl_pkg::*;
(
    input  logic                           clk_i,
    input  logic           [          2:0] rst_tmr_ni,
    input  logic                           rst_ni,
    input  crossing_tag_t  [ NumSlots-1:0] tags_i,
    input  front_stats_t   [NumLayers-1:0] front_stats_i,
    input  logic           [NumLayers-1:0] front_stats_valid_i,
    input  cluster_stats_t [NumLayers-1:0] cluster_stats_i,
    input  logic           [NumLayers-1:0] cluster_stats_valid_i,
    input  store_stats_t   [NumLayers-1:0] store_stats_i,
    input  logic           [NumLayers-1:0] store_stats_valid_i,
    input  logic                           stub_valid_i,
    input  stub_t                          stub_i,
    output logic                           stub_ready_o,
    input  logic                           end_valid_i,
    input  back_stats_t                    end_i,
    output logic                           end_ready_o,
    input  front_slot_t                    slot_i,
    input  logic                           raw_request_i,
    output logic                           raw_grant_o,
    input  logic                           raw_valid_i,
    input  logic           [         31:0] raw_word_i,
    input  logic                           raw_ctrl_i,
    input  logic                           raw_last_i,
    output logic           [         31:0] out_data_o,
    output logic                           out_ctrl_o,
    output logic                           frame_sent_o,
    output logic                           seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned BodyWidth = $bits(trailer_body_t);
  localparam int unsigned BodyIndexWidth = $clog2(TrailerBodyWords);
  localparam int unsigned RecordKinds = 3;
  localparam int unsigned RecordBits = RecordKinds * NumLayers;

  typedef enum logic [2:0] {
    FrameIdle,
    FrameStubs,
    FrameWait,
    FrameTrailerHeader,
    FrameTrailerBody,
    FrameRawGrant,
    FrameRaw
  } frame_state_e;

  typedef struct packed {
    frame_state_e              state;
    logic [SlotWidth-1:0]      slot;
    logic [BodyIndexWidth-1:0] word;
  } sequencer_t;

  // Crossings whose window has ended and whose stub frame has not yet been sent
  typedef struct packed {
    logic [NumSlots-1:0] pending;
    logic                overlap;
  } cutoff_t;

  // Arrived records per slot: store, cluster and front stats of each layer
  typedef logic [NumSlots-1:0][RecordBits-1:0] record_valid_t;

  sequencer_t                                     seq_q;
  sequencer_t                                     seq_d;
  record_valid_t                                  records_q;
  record_valid_t                                  records_d;
  cutoff_t                                        cutoff_q;
  cutoff_t                                        cutoff_d;
  logic           [           2:0]                mismatch;

  // Per-slot records
  front_stats_t   [  NumSlots-1:0][NumLayers-1:0] front_q;
  cluster_stats_t [  NumSlots-1:0][NumLayers-1:0] cluster_q;
  store_stats_t   [  NumSlots-1:0][NumLayers-1:0] store_q;
  record_valid_t                                  arrivals;

  // Frame being sent
  back_stats_t                                    end_q;
  logic           [CountWidth-1:0]                emitted_q;
  trailer_body_t                                  body;
  trailer_body_t                                  body_q;
  logic           [          15:0]                crc_q;
  logic           [          15:0]                crc_d;
  crossing_tag_t                                  tag;
  frame_header_t                                  header;
  logic           [          31:0]                trailer_header;
  logic           [          31:0]                body_word;
  logic           [BodyWidth+15:0]                body_words;
  logic           [          15:0]                final_crc;
  logic                                           records_complete;
  logic                                           last_word;
  logic                                           stub_fire;
  logic                                           end_fire;
  logic                                           trailer_now;
  back_stats_t                                    end_view;

  // Next output word
  logic                                           word_valid;
  logic                                           word_ctrl;
  logic           [          31:0]                word_data;
  logic           [          31:0]                out_data_q;
  logic                                           out_ctrl_q;
  logic                                           frame_sent_q;

  // Raw segment words bypass the frame CRC
  logic                                           pass_raw;
  logic                                           raw_allowed;
  logic                                           raw_end;
  logic           [  NumSlots-1:0]                window_end;

  // Add with saturation at the counter range
  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] a,
                                                    input logic [CountWidth-1:0] b);
    logic [CountWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Sequencer and record bookkeeping
  hsl_tmr_reg #(
      .Width($bits(sequencer_t)),
      .ResetValue({FrameIdle, SlotWidth'(0), BodyIndexWidth'(0)})
  ) u_seq_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .mismatch_o(mismatch[0])
  );

  hsl_tmr_reg #(
      .Width($bits(record_valid_t))
  ) u_records_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (records_d),
      .q_o       (records_q),
      .mismatch_o(mismatch[1])
  );

  assign seu_o = |mismatch;

  // Hold raw segments back from the last cycle of a window until that crossing's frame has gone
  always_comb begin
    window_end = '0;
    window_end[slot_i.index] = slot_i.last;
  end

  assign raw_allowed = (cutoff_q.pending == '0) && !slot_i.last;

  always_comb begin
    cutoff_d = cutoff_q;
    cutoff_d.pending = cutoff_q.pending | window_end;
    if (last_word) begin
      cutoff_d.pending[seq_q.slot] = window_end[seq_q.slot];
    end

    // Note a window end that passes while a segment is going out
    if (raw_end || (seq_q.state == FrameIdle)) begin
      cutoff_d.overlap = 1'b0;
    end
    if (slot_i.last && ((seq_q.state == FrameRawGrant) || (seq_q.state == FrameRaw)) && !raw_end) begin
      cutoff_d.overlap = 1'b1;
    end
  end

  hsl_tmr_reg #(
      .Width($bits(cutoff_t))
  ) u_cutoff_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cutoff_d),
      .q_o       (cutoff_q),
      .mismatch_o(mismatch[2])
  );

  // Collect the records of each slot as they arrive
  always_comb begin
    arrivals = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (front_stats_valid_i[layer]) begin
        arrivals[front_stats_i[layer].slot][RecordKinds*layer] = 1'b1;
      end
      if (cluster_stats_valid_i[layer]) begin
        arrivals[cluster_stats_i[layer].slot][RecordKinds*layer+1] = 1'b1;
      end
      if (store_stats_valid_i[layer]) begin
        arrivals[store_stats_i[layer].slot][RecordKinds*layer+2] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (front_stats_valid_i[layer]) begin
        front_q[front_stats_i[layer].slot][layer] <= front_stats_i[layer];
      end
      if (cluster_stats_valid_i[layer]) begin
        cluster_q[cluster_stats_i[layer].slot][layer] <= cluster_stats_i[layer];
      end
      if (store_stats_valid_i[layer]) begin
        store_q[store_stats_i[layer].slot][layer] <= store_stats_i[layer];
      end
    end
  end

  assign records_complete = &records_q[seq_q.slot];
  assign last_word = (seq_q.state == FrameTrailerBody) && (seq_q.word == '1);

  always_comb begin
    records_d = records_q | arrivals;
    if (last_word) begin
      records_d[seq_q.slot] = arrivals[seq_q.slot];
    end
  end

  // Assemble the trailer body of the current slot, from the end record as it is taken
  assign end_view = end_fire ? end_i : end_q;

  always_comb begin
    front_stats_t   [NumLayers-1:0] front;
    cluster_stats_t [NumLayers-1:0] cluster;
    store_stats_t   [NumLayers-1:0] store;
    front = front_q[seq_q.slot];
    cluster = cluster_q[seq_q.slot];
    store = store_q[seq_q.slot];
    body = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      body.layer[layer] = front[layer].counts;
      body.clusters[layer] = cluster[layer].clusters;
    end
    body.fragments_merged = add_sat(cluster[0].fragments_merged, cluster[1].fragments_merged);
    body.wide_clusters = add_sat(cluster[0].wide_clusters, cluster[1].wide_clusters);
    body.table_full_clusters =
        add_sat(cluster[0].table_full_clusters, cluster[1].table_full_clusters);
    body.clusters_discarded = add_sat(store[0].clusters_discarded, store[1].clusters_discarded);
    body.store_region_full = add_sat(store[0].store_region_full, store[1].store_region_full);
    body.store_double = end_view.store_double;
    body.window_dropped = end_view.window_dropped;
    body.bottoms_unprocessed = end_view.bottoms_unprocessed;
    body.stubs_passed = end_view.stubs_passed;
    body.stubs_emitted = emitted_q;
    body.stubs_truncated = end_view.stubs_truncated;
    body.table_double = end_view.table_double;
    body.flags.stub_buffer_double = end_view.stub_buffer_double;
    body.flags.mask_double = front[0].mask_double || front[1].mask_double;
    body.flags.stub_truncated = end_view.stubs_truncated != '0;
    body.flags.table_double = end_view.table_double != '0;
    body.flags.correlation_aborted = end_view.bottoms_unprocessed != '0;
    body.flags.window_overflow = end_view.window_dropped != '0;
    body.flags.store_double = end_view.store_double != '0;
    body.flags.store_region_full = (store[0].store_region_full != '0)
        || (store[1].store_region_full != '0);
    body.flags.cluster_table_full = (cluster[0].table_full_clusters != '0)
        || (cluster[1].table_full_clusters != '0);
    body.flags.hit_cap_reached = front[0].hit_cap_reached || front[1].hit_cap_reached;
    body.flags.fragment_double = cluster[0].fragment_double || cluster[1].fragment_double;
    body.flags.queue_double = cluster[0].queue_double || cluster[1].queue_double;
    body.flags.edge_double = cluster[0].edge_double || cluster[1].edge_double;
  end

  // Frame words
  assign tag = tags_i[seq_q.slot];

  always_comb begin
    header = '0;
    header.word_type = WordTypeHeader;
    header.frame_type = FrameTypeStub;
    header.bank_select = tag.bank_select;
    header.calibration = tag.calibration;
    header.resync = tag.resync;
    header.inserted = tag.inserted;
    header.late = tag.late;
    header.id_mismatch = tag.id_mismatch;
    header.number = tag.number;
  end

  // Pad the body to whole words; the last word's lower half is the CRC
  assign body_words = {body_q, 16'h0000};
  assign trailer_header = {WordTypeTrailer, 12'h000, tag.number};
  assign final_crc = crc16_half(crc_q, body_q.flags);
  assign body_word = last_word ? {body_q.flags, final_crc} : body_words[BodyWidth+15-32*seq_q.word-:32];

  // Step the frame sequencer
  always_comb begin
    seq_d = seq_q;
    word_valid = 1'b0;
    word_ctrl = 1'b1;
    word_data = IdleWord;
    stub_ready_o = 1'b0;
    end_ready_o = 1'b0;
    raw_grant_o = 1'b0;
    case (seq_q.state)
      FrameIdle: begin
        if (stub_valid_i || end_valid_i) begin
          word_valid  = 1'b1;
          word_data   = header;
          seq_d.state = FrameStubs;
        end else if (raw_request_i && raw_allowed) begin
          seq_d.state = FrameRawGrant;
        end
      end
      // Grant from the state, one cycle after the request, so that no port of the framer
      // answers another port in the same cycle. A stub frame that arrives meanwhile waits.
      FrameRawGrant: begin
        raw_grant_o = 1'b1;
        seq_d.state = raw_request_i ? FrameRaw : FrameIdle;
      end
      // Pass one raw segment through; a stub frame waits for its end
      FrameRaw: begin
        if (raw_end) begin
          seq_d.state = FrameIdle;
        end
      end
      // Stubs and the end are never offered together, so both are ready in this state
      FrameStubs: begin
        stub_ready_o = 1'b1;
        end_ready_o  = 1'b1;
        if (stub_valid_i) begin
          word_valid = 1'b1;
          word_ctrl  = 1'b0;
          word_data  = stub_i;
        end else if (end_valid_i) begin
          if (records_complete) begin
            word_valid  = 1'b1;
            word_data   = trailer_header;
            seq_d.state = FrameTrailerBody;
            seq_d.word  = '0;
          end else begin
            seq_d.state = FrameWait;
          end
        end
      end
      FrameWait: begin
        if (records_complete) begin
          seq_d.state = FrameTrailerHeader;
        end
      end
      FrameTrailerHeader: begin
        word_valid  = 1'b1;
        word_data   = trailer_header;
        seq_d.state = FrameTrailerBody;
        seq_d.word  = '0;
      end
      FrameTrailerBody: begin
        word_valid = 1'b1;
        word_ctrl  = 1'b0;
        word_data  = body_word;
        seq_d.word = seq_q.word + 1'b1;
        if (last_word) begin
          seq_d.state = FrameIdle;
          seq_d.slot  = seq_q.slot + 1'b1;
        end
      end
      default: begin
        seq_d.state = FrameIdle;
      end
    endcase
  end

  assign pass_raw = (seq_q.state == FrameRaw) && raw_valid_i;
  assign raw_end = pass_raw && raw_last_i;
  assign stub_fire = stub_valid_i && stub_ready_o;
  assign end_fire = end_valid_i && end_ready_o;
  assign trailer_now = end_fire && records_complete;

  // CRC over every frame word from the header on
  always_comb begin
    crc_d = crc_q;
    if (seq_q.state == FrameIdle) begin
      crc_d = crc16_word(CrcInit, word_data);
    end else if (word_valid) begin
      crc_d = crc16_word(crc_q, word_data);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= IdleWord;
      out_ctrl_q <= 1'b1;
      frame_sent_q <= 1'b0;
      crc_q <= CrcInit;
      emitted_q <= '0;
    end else begin
      out_data_q <= pass_raw ? raw_word_i : word_data;
      out_ctrl_q <= pass_raw ? raw_ctrl_i : word_ctrl;
      frame_sent_q <= last_word;
      crc_q <= crc_d;
      if (seq_q.state == FrameIdle) begin
        emitted_q <= '0;
      end else if (stub_fire) begin
        emitted_q <= add_sat(emitted_q, CountWidth'(1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_fire) begin
      end_q <= end_i;
    end
    if ((seq_q.state == FrameWait) || trailer_now) begin
      body_q <= body;
    end
  end

  // The slot of an end record is only checked, and only window ends matter in the slot view
  logic unused_end_slot;
  assign unused_end_slot = ^{end_view.slot, slot_i.open, slot_i.first};

  assign out_data_o = out_data_q;
  assign out_ctrl_o = out_ctrl_q;
  assign frame_sent_o = frame_sent_q;

  `HSL_ASSERT(EndInSlotOrder, end_fire |-> end_i.slot == seq_q.slot, clk_i, rst_ni)
  `HSL_ASSERT(EndOfSlot, seq_q.state == FrameWait |-> end_q.slot == seq_q.slot, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RecordOverrun, |(arrivals & records_q), clk_i, rst_ni)
  `HSL_ASSERT(
      SlotHeldToTrailer,
      (seq_q.state == FrameStubs) || (seq_q.state == FrameWait) || (seq_q.state == FrameTrailerHeader) |-> $stable
      (tag), clk_i, rst_ni)
  `HSL_ASSERT(
      StubsBalance,
      (seq_q.state == FrameTrailerBody) && (seq_q.word == '0) && (body_q.stubs_passed != '1) |-> {1'b0, body_q.stubs_emitted} + {1'b0, body_q.stubs_truncated} == {1'b0, body_q.stubs_passed},
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(StubAndEnd, stub_valid_i && end_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {out_ctrl_o, out_data_o, frame_sent_o}, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(ReadyKnown, {stub_ready_o, end_ready_o, raw_grant_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RawOutsideSegment, raw_valid_i && (seq_q.state != FrameRaw), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      RawStartAtCutoff,
      (seq_q.state == FrameIdle) && (seq_d.state == FrameRawGrant) && ((cutoff_q.pending != '0) || slot_i.last),
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(StubBehindOldSegment, stub_valid_i && cutoff_q.overlap, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PendingFrameOverrun, |(window_end & cutoff_q.pending), clk_i, rst_ni)

endmodule
