// Acceptance table lookup lane

module hsl_table_lane
  import hsl_pkg::*;
#(
    parameter int unsigned Region = 0
) (
    input  logic                                                          clk_i,
    input  logic       [               2:0]                               rst_tmr_ni,
    input  logic                                                          rst_ni,
    input  logic                                                          lookup_enable_i,
    input  logic       [               1:0]                               cand_valid_i,
    input  candidate_t [               1:0]                               cand_i,
    output logic                                                          cand_ready_o,
    input  logic       [     SlotWidth-1:0]                               cand_slot_i,
    input  logic                                                          cand_bank_i,
    input  logic       [      NumSlots-1:0][3:0]                          default_decision_i,
    input  logic       [NumTableCopies-1:0][1:0]                          maint_req_i,
    input  logic       [NumTableCopies-1:0][1:0]                          maint_we_i,
    input  logic       [NumTableCopies-1:0][1:0][TableMacroAddrWidth-1:0] maint_addr_i,
    input  logic       [NumTableCopies-1:0][1:0][      TableRamWidth-1:0] maint_wdata_i,
    output logic       [NumTableCopies-1:0][1:0][      TableRamWidth-1:0] rdata_o,
    output logic       [               1:0]                               stub_valid_o,
    output stub_t      [               1:0]                               stub_o,
    input  logic                                                          stub_ready_i,
    output logic                                                          busy_o,
    output logic       [               1:0]                               single_o,
    output logic       [               1:0]                               double_o,
    output logic                                                          seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumCands = 2;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned EntryIndexWidth = 4;
  localparam int unsigned FirstCopy = (Region >= NumRegions / 2) ? 1 : 0;

  typedef struct packed {
    logic [NumCands-1:0]  valid;
    stub_t [NumCands-1:0] stub;
  } stub_pair_t;

  localparam int unsigned PairWidth = $bits(stub_pair_t);

  logic                                                                                fire;
  logic         [      NumCands-1:0][TableMacroAddrWidth-1:0]                          cand_word;

  // Request stage, RAM read in flight
  logic         [      NumCands-1:0]                                                   s1_valid_q;
  candidate_t   [      NumCands-1:0]                                                   s1_cand_q;
  logic         [     SlotWidth-1:0]                                                   s1_slot_q;
  logic                                                                                s1_bank_q;

  // Read data stage
  logic         [      NumCands-1:0]                                                   s2_valid_q;
  candidate_t   [      NumCands-1:0]                                                   s2_cand_q;
  logic         [     SlotWidth-1:0]                                                   s2_slot_q;
  logic         [      NumCands-1:0][      TableRamWidth-1:0]                          raw_q;

  // Decode results
  logic         [      NumCands-1:0][      TableWordBits-1:0]                          word_data;
  logic         [      NumCands-1:0]                                                   word_single;
  logic         [      NumCands-1:0]                                                   word_double;
  table_entry_t [      NumCands-1:0]                                                   entry;
  stub_pair_t                                                                          result;
  logic         [      NumCands-1:0]                                                   single_q;
  logic         [      NumCands-1:0]                                                   double_q;

  // Output queue
  logic                                                                                fifo_push;
  logic                                                                                fifo_pop;
  logic                                                                                fifo_full;
  logic                                                                                fifo_empty;
  logic         [FifoCountWidth-1:0]                                                   fifo_count;
  logic         [FifoCountWidth-1:0]                                                   in_flight;
  logic                                                                                room;
  stub_pair_t                                                                          fifo_head;

  // RAM ports
  logic         [NumTableCopies-1:0][           NumBanks-1:0]                          lookup_req;
  logic         [NumTableCopies-1:0][           NumBanks-1:0]                          ram_req;
  logic         [NumTableCopies-1:0][           NumBanks-1:0]                          ram_we;
  logic         [NumTableCopies-1:0][           NumBanks-1:0][TableMacroAddrWidth-1:0] ram_addr;
  logic         [NumTableCopies-1:0][           NumBanks-1:0][      TableRamWidth-1:0] ram_wdata;

  // Reserve queue room for every lookup in flight. The free room is worked out from the queue
  // count and the valid bits of the RAM stages instead of kept in a credit counter, so an upset in
  // any of them is gone once the words in flight have left.
  assign in_flight = FifoCountWidth'(|s1_valid_q) + FifoCountWidth'(|s2_valid_q);
  assign room = (fifo_count + in_flight) < FifoCountWidth'(FifoDepth);
  assign cand_ready_o = lookup_enable_i && room;
  assign fire = cand_ready_o && (|cand_valid_i);

  for (genvar cand = 0; cand < NumCands; cand++) begin : g_word
    assign cand_word[cand] = cand_i[cand].addr[TableAddrWidth-RegionWidth-1:EntryIndexWidth];
  end

  // Issue lookups to the bank of the crossing
  always_comb begin
    for (int copy = 0; copy < NumTableCopies; copy++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        lookup_req[copy][bank] = fire && cand_valid_i[copy^FirstCopy] && (cand_bank_i == bank[0]);
        ram_req[copy][bank] = lookup_req[copy][bank] || maint_req_i[copy][bank];
        ram_we[copy][bank] = maint_req_i[copy][bank] && maint_we_i[copy][bank];
        ram_addr[copy][bank] = maint_req_i[copy][bank] ? maint_addr_i[copy][bank]
                                                       : cand_word[copy ^ FirstCopy];
        ram_wdata[copy][bank] = maint_wdata_i[copy][bank];
      end
    end
  end

  for (genvar copy = 0; copy < NumTableCopies; copy++) begin : g_copy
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
          .rdata_o(rdata_o[copy][bank])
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

  always_ff @(posedge clk_i) begin
    if (fire) begin
      s1_cand_q <= cand_i;
      s1_slot_q <= cand_slot_i;
      s1_bank_q <= cand_bank_i;
    end
    if (|s1_valid_q) begin
      s2_cand_q <= s1_cand_q;
      s2_slot_q <= s1_slot_q;
      for (int cand = 0; cand < NumCands; cand++) begin
        raw_q[cand] <= rdata_o[cand^FirstCopy][s1_bank_q];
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

  assign single_o  = single_q;
  assign double_o  = double_q;

  // Queue accepted stubs
  assign fifo_push = |result.valid;
  assign fifo_pop  = stub_ready_i && !fifo_empty;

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
  `HSL_ASSERT_NEVER(PushWhenFull, fifo_push && fifo_full, clk_i, rst_ni)
  `HSL_ASSERT(RoomKept, 32'(fifo_count) + 32'(in_flight) <= FifoDepth, clk_i, rst_ni)
  `HSL_ASSERT(
      CandRegion,
      fire |-> (cand_i[0].addr.region == RegionWidth'(Region) || !cand_valid_i[0]) && (cand_i[1].addr.region == RegionWidth'(Region) || !cand_valid_i[1]),
      clk_i, rst_ni)
  `HSL_ASSERT(StubHeld, (|stub_valid_o) && !stub_ready_i |=> $stable(stub_valid_o) && $stable
                        (stub_o), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(ReadyKnown, cand_ready_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StubValidKnown, stub_valid_o, clk_i, rst_ni)

endmodule
