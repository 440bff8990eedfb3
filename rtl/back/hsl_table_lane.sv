// Acceptance table lookup lane

module hsl_table_lane
  import hsl_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic       [               2:0]                          rst_tmr_ni,
    input  logic                                                     rst_ni,
    input  logic                                                     first_copy_i,
    input  logic                                                     lookup_enable_i,
    input  logic                                                     end_valid_i,
    input  logic       [               1:0]                          cand_valid_i,
    input  candidate_t [               1:0]                          cand_i,
    output logic                                                     room_o,
    input  logic       [     SlotWidth-1:0]                          cand_slot_i,
    input  logic       [      NumSlots-1:0]                          slot_bank_i,
    input  logic       [      NumSlots-1:0][                    3:0] default_decision_i,
    input  logic       [NumTableCopies-1:0][                    1:0] maint_req_i,
    input  logic       [NumTableCopies-1:0][                    1:0] maint_we_i,
    input  logic       [NumTableCopies-1:0][                    1:0] maint_repair_i,
    input  logic       [               1:0][TableMacroAddrWidth-1:0] maint_addr_i,
    input  logic       [ TableRamWidth-1:0]                          maint_wdata_i,
    input  logic                                                     scrub_capture_i,
    input  logic                                                     scrub_bank_i,
    input  logic                                                     scrub_keep_i,
    output logic       [               1:0]                          scrub_single_o,
    output logic       [               1:0]                          scrub_double_o,
    input  logic                                                     readback_capture_i,
    input  logic                                                     readback_bank_i,
    output logic       [NumTableCopies-1:0][                   15:0] readback_crc_o,
    output logic       [NumTableCopies-1:0]                          readback_single_o,
    output logic       [NumTableCopies-1:0]                          readback_double_o,
    output logic       [               1:0]                          stub_valid_o,
    output stub_t      [               1:0]                          stub_o,
    input  logic                                                     stub_ready_i,
    output logic                                                     busy_o,
    output logic       [               1:0]                          single_o,
    output logic       [               1:0]                          double_o,
    output logic                                                     seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumCands = 2;
  localparam int unsigned NumCopies = NumTableCopies;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned EntryIndexWidth = 4;

  typedef struct packed {
    logic [NumCands-1:0]  valid;
    stub_t [NumCands-1:0] stub;
  } stub_pair_t;

  localparam int unsigned PairWidth = $bits(stub_pair_t);

  logic fire;
  logic cand_bank;
  logic [NumCands-1:0][TableMacroAddrWidth-1:0] cand_word;

  // Request stage, RAM read in flight
  logic [NumCands-1:0] s1_valid_q;
  candidate_t [NumCands-1:0] s1_cand_q;
  logic [SlotWidth-1:0] s1_slot_q;
  logic s1_bank_q;

  // Read data stage, shared by lookups and the scrubber
  logic raw_load;
  logic raw_bank;
  logic [NumCands-1:0] s2_valid_q;
  candidate_t [NumCands-1:0] s2_cand_q;
  logic [SlotWidth-1:0] s2_slot_q;
  logic [NumCands-1:0][TableRamWidth-1:0] raw_q;

  // Decode results
  logic [NumCands-1:0][TableWordBits-1:0] word_data;
  logic [NumCands-1:0] word_single;
  logic [NumCands-1:0] word_double;
  table_entry_t [NumCands-1:0] entry;
  stub_pair_t result;
  logic [NumCands-1:0] single_q;
  logic [NumCands-1:0] double_q;

  // Scrub repair
  logic [NumCopies-1:0][TableWordBits-1:0] repair_data_q;
  logic [NumCopies-1:0][TableCheckWidth-1:0] repair_check;

  // Readback
  logic [NumCopies-1:0][TableRamWidth-1:0] readback_raw_q;
  logic [NumCopies-1:0][TableWordBits-1:0] readback_data;
  logic [NumCopies-1:0] readback_single;
  logic [NumCopies-1:0] readback_double;
  logic [NumCopies-1:0][15:0] readback_crc_q;
  logic [NumCopies-1:0] readback_single_q;
  logic [NumCopies-1:0] readback_double_q;

  // Output queue
  logic fifo_push;
  logic fifo_pop;
  logic fifo_full;
  logic fifo_empty;
  logic [FifoCountWidth-1:0] fifo_count;
  logic [FifoCountWidth-1:0] in_flight;
  logic room;
  stub_pair_t fifo_head;

  // RAM ports
  logic [NumCopies-1:0][NumBanks-1:0] lookup_req;
  logic [NumCopies-1:0][NumBanks-1:0] ram_req;
  logic [NumCopies-1:0][NumBanks-1:0] ram_we;
  logic [NumCopies-1:0][NumBanks-1:0][TableMacroAddrWidth-1:0] ram_addr;
  logic [NumCopies-1:0][NumBanks-1:0][TableRamWidth-1:0] ram_wdata;
  logic [NumCopies-1:0][NumBanks-1:0][TableRamWidth-1:0] rdata;

  // CRC-16 of one table word from a zero state, upper half first. The CRC is linear, so the shared
  // logic adds this to its own state shifted over 64 zero bits.
  function automatic logic [15:0] crc_table_word(input logic [TableWordBits-1:0] word);
    return crc16_word(crc16_word(16'h0000, word[63:32]), word[31:0]);
  endfunction

  // Reserve queue room for every lookup in flight. The free room is worked out from the queue
  // count and the valid bits of the RAM stages instead of kept in a credit counter, so an upset in
  // any of them is gone once the words in flight have left.
  assign in_flight = FifoCountWidth'(|s1_valid_q) + FifoCountWidth'(|s2_valid_q);
  assign room = (fifo_count + in_flight) < FifoCountWidth'(FifoDepth);
  assign room_o = room;
  assign fire = lookup_enable_i && !end_valid_i && room && (|cand_valid_i);
  assign cand_bank = slot_bank_i[cand_slot_i];

  for (genvar cand = 0; cand < NumCands; cand++) begin : g_word
    assign cand_word[cand] = cand_i[cand].addr[TableAddrWidth-RegionWidth-1:EntryIndexWidth];
  end

  // Issue lookups to the bank of the crossing. Candidate 0 reads copy first_copy_i.
  always_comb begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        lookup_req[copy][bank] = fire && cand_valid_i[copy[0]^first_copy_i]
            && (cand_bank == bank[0]);
        ram_req[copy][bank] = lookup_req[copy][bank] || maint_req_i[copy][bank];
        ram_we[copy][bank] = maint_req_i[copy][bank] && maint_we_i[copy][bank];
        ram_addr[copy][bank] = maint_req_i[copy][bank] ? maint_addr_i[bank]
                                                       : cand_word[copy[0]^first_copy_i];
        ram_wdata[copy][bank] = maint_repair_i[copy][bank] ? {repair_check[copy], repair_data_q[copy]}
                                                           : maint_wdata_i;
      end
    end
  end

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      hsl_ram_sp #(
          .Depth(TableWordsPerMacro),
          .Width(TableRamWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req[copy][bank]),
          .we_i   (ram_we[copy][bank]),
          .addr_i (ram_addr[copy][bank]),
          .wdata_i(ram_wdata[copy][bank]),
          .rdata_o(rdata[copy][bank])
      );
    end
  end

  // Track lookups through the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s2_valid_q <= '0;
    end else begin
      s1_valid_q <= fire ? cand_valid_i : '0;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Capture read words of a lookup or of the scrubber. The scrubber's slot keeps lookups out of
  // this lane in its read cycle, so both never reach the read data stage together.
  assign raw_load = (|s1_valid_q) || scrub_capture_i;
  assign raw_bank = scrub_capture_i ? scrub_bank_i : s1_bank_q;

  always_ff @(posedge clk_i) begin
    if (fire) begin
      s1_cand_q <= cand_i;
      s1_slot_q <= cand_slot_i;
      s1_bank_q <= cand_bank;
    end
    if (|s1_valid_q) begin
      s2_cand_q <= s1_cand_q;
      s2_slot_q <= s1_slot_q;
    end
    if (raw_load) begin
      for (int cand = 0; cand < NumCands; cand++) begin
        raw_q[cand] <= rdata[1'(cand)^first_copy_i][raw_bank];
      end
    end
  end

  // Correct the word and pick the entry
  for (genvar cand = 0; cand < NumCands; cand++) begin : g_decode
    hsl_secded_dec #(
        .DataWidth(TableWordBits)
    ) u_dec (
        .data_i  (raw_q[cand][TableWordBits-1:0]),
        .check_i (raw_q[cand][TableRamWidth-1:TableWordBits]),
        .data_o  (word_data[cand]),
        .single_o(word_single[cand]),
        .double_o(word_double[cand])
    );

    always_comb begin
      entry[cand] = word_data[cand][4*s2_cand_q[cand].addr[EntryIndexWidth-1:0]+:4];
      if (word_double[cand]) begin
        entry[cand] = default_decision_i[s2_slot_q];
      end
    end

    // Form the stub from the bottom cluster and the address fields
    always_comb begin
      result.valid[cand] = s2_valid_q[cand] && entry[cand].accept;
      result.stub[cand].col_half = s2_cand_q[cand].col_half;
      result.stub[cand].row_half = s2_cand_q[cand].row_half;
      result.stub[cand].bend = s2_cand_q[cand].addr.bend;
      result.stub[cand].dt_bin = s2_cand_q[cand].addr.dt_bin;
      result.stub[cand].rt_bin = s2_cand_q[cand].addr.rt_bin;
      result.stub[cand].quality = entry[cand].quality;
    end
  end

  // Count lookup errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q <= '0;
      double_q <= '0;
    end else begin
      single_q <= s2_valid_q & word_single;
      double_q <= s2_valid_q & word_double;
    end
  end

  assign single_o = single_q;
  assign double_o = double_q;

  // Report the scrubbed words by candidate, which keeps first_copy_i off the output paths
  assign scrub_single_o = word_single;
  assign scrub_double_o = word_double;

  // Keep the corrected scrub words for the repair
  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_repair
    always_ff @(posedge clk_i) begin
      if (scrub_keep_i) begin
        repair_data_q[copy] <= word_data[1'(copy)^first_copy_i];
      end
    end

    hsl_secded_enc #(
        .DataWidth(TableWordBits)
    ) u_repair_enc (
        .data_i (repair_data_q[copy]),
        .check_o(repair_check[copy])
    );
  end

  // Decode shadow words for the readback CRC
  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_readback
    always_ff @(posedge clk_i) begin
      if (readback_capture_i) begin
        readback_raw_q[copy] <= rdata[copy][readback_bank_i];
      end
    end

    hsl_secded_dec #(
        .DataWidth(TableWordBits)
    ) u_readback_dec (
        .data_i  (readback_raw_q[copy][TableWordBits-1:0]),
        .check_i (readback_raw_q[copy][TableRamWidth-1:TableWordBits]),
        .data_o  (readback_data[copy]),
        .single_o(readback_single[copy]),
        .double_o(readback_double[copy])
    );
  end

  // Register the CRC term of the decoded word, because the decoder and the CRC together leave too
  // little of the cycle for the shared logic. The shared logic takes it one stage later.
  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      readback_crc_q[copy] <= crc_table_word(readback_data[copy]);
      readback_single_q[copy] <= readback_single[copy];
      readback_double_q[copy] <= readback_double[copy];
    end
  end

  assign readback_crc_o = readback_crc_q;
  assign readback_single_o = readback_single_q;
  assign readback_double_o = readback_double_q;

  // Queue accepted stubs
  assign fifo_push = |result.valid;
  assign fifo_pop = stub_ready_i && !fifo_empty;

  hsl_fifo #(
      .Width(PairWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (fifo_push),
      .data_i    (result),
      .full_o    (fifo_full),
      .pop_i     (fifo_pop),
      .data_o    (fifo_head),
      .empty_o   (fifo_empty),
      .count_o   (fifo_count),
      .seu_o     (seu_o)
  );

  assign stub_valid_o = fifo_empty ? '0 : fifo_head.valid;
  assign stub_o = fifo_head.stub;
  assign busy_o = (|s1_valid_q) || (|s2_valid_q) || !fifo_empty || (|double_q);

  `HSL_ASSERT_NEVER(LookupMaintClash, |(lookup_req & maint_req_i), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(ScrubMeetsLookup, scrub_capture_i && (|s1_valid_q), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RepairWithoutWrite, |(maint_repair_i & ~(maint_req_i & maint_we_i)), clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(PushWhenFull, fifo_push && fifo_full, clk_i, rst_ni)
  `HSL_ASSERT(RoomKept, 32'(fifo_count) + 32'(in_flight) <= FifoDepth, clk_i, rst_ni)
  `HSL_ASSERT(StubHeld, (|stub_valid_o) && !stub_ready_i |=> $stable(stub_valid_o) && $stable
                        (stub_o), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(RoomKnown, room_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StubValidKnown, stub_valid_o, clk_i, rst_ni)

endmodule
