// Stub packer

module hsl_packer
  import hsl_pkg::*;
#(
    parameter int unsigned BufferStubs = StubBufferStubs,
    parameter int unsigned LateCycles = CorrelationCutCycles,
    parameter int unsigned CutCycles = FrameCutCycles
) (
    input  logic                              clk_i,
    input  logic        [           2:0]      rst_tmr_ni,
    input  logic                              rst_ni,
    input  cfg_back_t   [  NumSlots-1:0]      cfg_back_i,
    input  front_slot_t                       slot_i,
    input  logic        [NumRegions-1:0][1:0] stub_valid_i,
    input  stub_t       [NumRegions-1:0][1:0] stub_i,
    output logic        [NumRegions-1:0]      stub_ready_o,
    input  logic                              end_valid_i,
    input  back_stats_t                       end_i,
    output logic                              end_ready_o,
    output logic                              out_valid_o,
    output stub_t                             out_stub_o,
    input  logic                              out_ready_i,
    output logic                              out_end_valid_o,
    output back_stats_t                       out_end_o,
    input  logic                              out_end_ready_i,
    output logic        [           1:0]      buffer_single_o,
    output logic        [           1:0]      buffer_double_o,
    output logic                              seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned StubsPerWord = 4;
  localparam int unsigned BufferWords = BufferStubs / StubsPerWord;
  localparam int unsigned WordAddrWidth = $clog2(BufferWords);
  localparam int unsigned PtrWidth = $clog2(BufferStubs) + 1;
  localparam int unsigned LaneIndexWidth = $clog2(StubsPerWord);
  localparam int unsigned CodeWidth = StubWidth + StubCheckWidth;
  localparam int unsigned RamWidth = StubsPerWord * CodeWidth;
  localparam int unsigned StageSlots = 2 * StubsPerWord;
  localparam int unsigned StageCountWidth = $clog2(StageSlots + 1);
  localparam int unsigned FillWidth = $clog2(StubsPerWord + 1);
  localparam int unsigned LimitWidth = ColHalfWidth + 1;
  localparam int unsigned SpaceWidth = $clog2(BufferStubs + 1);
  localparam int unsigned WordQueueDepth = 2;
  localparam int unsigned EndQueueDepth = NumSlots;
  localparam int unsigned FlushCountWidth = $clog2(2 * NumRegions + 1);

  // Write side: staging slots in front of the RAM
  typedef struct packed {
    logic [PtrWidth-1:0]        base;
    logic [StageCountWidth-1:0] count;
    logic [FillWidth-1:0]       written;
    logic [PtrWidth-1:0]        committed;
  } write_state_t;

  // Read side: fetch and emit pointers and free space
  typedef struct packed {
    logic [PtrWidth-1:0]   fetch;
    logic [PtrWidth-1:0]   emit;
    logic [SpaceWidth-1:0] space;
    logic                  in_flight;
    logic [LaneIndexWidth-1:0] last;
  } read_state_t;

  // Counts of the crossing being taken in and of the one being emitted
  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [CountWidth-1:0] passed;
    logic [LimitWidth-1:0] kept;
    logic [LimitWidth-1:0] kept_next;
    logic [CountWidth-1:0] truncated;
    logic [CountWidth-1:0] dropped;
    logic                  dropped_double;
  } crossing_state_t;

  typedef struct packed {
    logic [RamWidth-1:0]       word;
    logic [LaneIndexWidth-1:0] last;
  } word_entry_t;

  typedef struct packed {
    back_stats_t         stats;
    logic [PtrWidth-1:0] boundary;
  } end_entry_t;

  write_state_t                                                       write_q;
  write_state_t                                                       write_d;
  read_state_t                                                        read_q;
  read_state_t                                                        read_d;
  crossing_state_t                                                    crossing_q;
  crossing_state_t                                                    crossing_d;
  logic            [                         6:0]                     mismatch;

  // Merge
  logic            [               LaneWidth-1:0]                     next_lane_q;
  logic                                                               first_found;
  logic                                                               second_found;
  logic            [               LaneWidth-1:0]                     first_lane;
  logic            [               LaneWidth-1:0]                     second_lane;
  logic                                                               first_pair;
  logic                                                               take_enable;
  logic            [                         1:0]                     take_count;
  stub_t           [                         1:0]                     take_stub;
  logic            [                         1:0]                     merge_count_q;
  stub_t           [                         1:0]                     merge_stub_q;
  logic            [         StageCountWidth-1:0]                     stage_after_write;

  // Admission
  logic            [              LimitWidth-1:0]                     limit;
  logic                                                               keep_first;
  logic                                                               keep_second;
  logic            [                         1:0]                     keep_count;
  logic            [                         1:0]                     truncate_count;
  logic            [                         1:0][StubCheckWidth-1:0] merge_check;

  // Staging and RAM
  logic            [              StageSlots-1:0][     CodeWidth-1:0] stage_q;
  logic            [               FillWidth-1:0]                     stage_fill;
  logic                                                               ram_write;
  logic                                                               ram_read;
  logic                                                               ram_req;
  logic            [           WordAddrWidth-1:0]                     ram_addr;
  logic            [                RamWidth-1:0]                     ram_wdata;
  logic            [                RamWidth-1:0]                     ram_rdata;

  // Read side
  logic                                                               want_read;
  logic                                                               reader_short;
  logic                                                               fetch_same_word;
  logic            [          LaneIndexWidth-1:0]                     fetch_last;
  logic            [              SpaceWidth-1:0]                     space_step;
  logic                                                               full_word_write;
  logic                                                               stage_room;
  logic                                                               word_push;
  logic                                                               word_pop;
  logic                                                               word_full;
  logic                                                               word_empty;
  logic            [$clog2(WordQueueDepth+1)-1:0]                     word_count;
  logic                                                               word_room;
  word_entry_t                                                        word_entry;
  word_entry_t                                                        word_head;
  logic            [               CodeWidth-1:0]                     emit_code;
  stub_t                                                              emit_stub;
  logic                                                               emit_single;
  logic                                                               emit_double;
  logic                                                               emit_blocked;
  logic                                                               emit;
  logic                                                               release_word;
  logic                                                               out_valid_q;
  stub_t                                                              out_stub_q;
  logic                                                               single_q;
  logic                                                               double_q;

  // End records
  logic                                                               end_fire;
  logic                                                               end_push_full;
  logic                                                               end_empty;
  logic            [ $clog2(EndQueueDepth+1)-1:0]                     end_count;
  end_entry_t                                                         end_entry;
  end_entry_t                                                         end_head;
  logic                                                               out_end_fire;

  // Deadlines, frame cut and flush
  logic            [                NumSlots-1:0]                     cut;
  logic            [                NumSlots-1:0]                     late;
  logic                                                               flush_enable;
  logic            [         FlushCountWidth-1:0]                     flush_count;
  logic                                                               boundary_written;
  logic                                                               skip;
  logic            [                PtrWidth-1:0]                     skip_count;
  logic            [              SpaceWidth-1:0]                     skip_space;

  // Add with saturation at the counter range
  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] a,
                                                    input logic [CountWidth-1:0] b);
    logic [CountWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Sequencing registers
  hsl_tmr_reg #(
      .Width($bits(write_state_t))
  ) u_write_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (write_d),
      .q_o       (write_q),
      .mismatch_o(mismatch[0])
  );

  hsl_tmr_reg #(
      .Width($bits(read_state_t)),
      .ResetValue({PtrWidth'(0), PtrWidth'(0), SpaceWidth'(BufferStubs), 1'b0, LaneIndexWidth'(0)})
  ) u_read_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_q),
      .mismatch_o(mismatch[1])
  );

  hsl_tmr_reg #(
      .Width($bits(crossing_state_t)),
      .ResetValue({SlotWidth'(0), CountWidth'(0), LimitWidth'(0), LimitWidth'(1), CountWidth'(0),
                   CountWidth'(0), 1'b0})
  ) u_crossing_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (crossing_d),
      .q_o       (crossing_q),
      .mismatch_o(mismatch[2])
  );

  assign seu_o = |mismatch;

  // Slot deadlines. From its correlation deadline on, a crossing's stubs are all taken and
  // truncated, so that its correlation drains at once. At its frame deadline its unsent stubs are
  // skipped. The crossing four starts later takes the slot at least 61 cycles after that.
  hsl_slot_deadline #(
      .Cycles(LateCycles)
  ) u_late (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .rst_ni    (rst_ni),
      .slot_i    (slot_i),
      .expired_o (late),
      .seu_o     (mismatch[5])
  );

  hsl_slot_deadline #(
      .Cycles(CutCycles)
  ) u_cut (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .rst_ni    (rst_ni),
      .slot_i    (slot_i),
      .expired_o (cut),
      .seu_o     (mismatch[6])
  );

  // Take lanes round-robin, two stubs at most, only with staging room for two. A full word
  // written this cycle always leaves that room, otherwise the staged and merged stubs must
  // leave two slots, which is checked against a limit per merge count instead of a sum.
  assign full_word_write = ram_write && (write_q.count >= StageCountWidth'(StubsPerWord));
  assign stage_after_write = full_word_write ? write_q.count - StageCountWidth'(StubsPerWord)
                                             : write_q.count;

  always_comb begin
    case (merge_count_q)
      2'd0: stage_room = (write_q.count <= StageCountWidth'(StageSlots - 2));
      2'd1: stage_room = (write_q.count <= StageCountWidth'(StageSlots - 3));
      default: stage_room = (write_q.count <= StageCountWidth'(StageSlots - 4));
    endcase
  end

  assign flush_enable = !end_valid_i && late[crossing_q.slot];
  assign take_enable = !end_valid_i && !late[crossing_q.slot] && (full_word_write || stage_room);

  always_comb begin
    logic [LaneWidth-1:0] lane;
    first_found  = 1'b0;
    second_found = 1'b0;
    first_lane   = '0;
    second_lane  = '0;
    first_pair   = 1'b0;
    for (int step = 0; step < NumRegions; step++) begin
      lane = next_lane_q + LaneWidth'(step);
      if (!first_found) begin
        if (|stub_valid_i[lane]) begin
          first_found = 1'b1;
          first_lane  = lane;
          first_pair  = &stub_valid_i[lane];
        end
      end else if (!second_found && !first_pair && (^stub_valid_i[lane])) begin
        second_found = 1'b1;
        second_lane  = lane;
      end
    end
  end

  always_comb begin
    stub_ready_o = '0;
    take_count = '0;
    take_stub = '0;
    flush_count = '0;
    if (flush_enable) begin
      for (int lane = 0; lane < NumRegions; lane++) begin
        stub_ready_o[lane] = |stub_valid_i[lane];
        flush_count = flush_count + FlushCountWidth'(stub_valid_i[lane][0])
            + FlushCountWidth'(stub_valid_i[lane][1]);
      end
    end else if (take_enable && first_found) begin
      stub_ready_o[first_lane] = 1'b1;
      if (first_pair) begin
        take_count = 2'd2;
        take_stub  = stub_i[first_lane];
      end else begin
        take_count   = 2'd1;
        take_stub[0] = stub_valid_i[first_lane][0] ? stub_i[first_lane][0] : stub_i[first_lane][1];
        if (second_found) begin
          stub_ready_o[second_lane] = 1'b1;
          take_count = 2'd2;
          take_stub[1] = stub_valid_i[second_lane][0] ? stub_i[second_lane][0] : stub_i[second_lane][1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lane_q   <= '0;
      merge_count_q <= '0;
    end else begin
      merge_count_q <= take_count;
      if (take_count != '0) begin
        next_lane_q <= (second_found && !first_pair ? second_lane : first_lane) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_count != '0) begin
      merge_stub_q <= take_stub;
    end
  end

  // Admit stubs under the crossing limit and the free space
  assign limit = (cfg_back_i[crossing_q.slot].stub_limit > LimitWidth'(BufferStubs))
      ? LimitWidth'(BufferStubs) : cfg_back_i[crossing_q.slot].stub_limit;
  assign keep_first = (merge_count_q != '0) && (crossing_q.kept < limit) && (read_q.space != '0);
  assign keep_second = (merge_count_q == 2'd2) && keep_first && (crossing_q.kept_next < limit)
      && (read_q.space > SpaceWidth'(1));
  assign keep_count = 2'(keep_first) + 2'(keep_second);
  assign truncate_count = merge_count_q - keep_count;

  for (genvar index = 0; index < 2; index++) begin : g_enc
    hsl_secded_enc #(
        .DataWidth(StubWidth)
    ) u_enc (
        .data_i (merge_stub_q[index]),
        .check_o(merge_check[index])
    );
  end

  // Share the RAM port between the staging word and the reader
  assign stage_fill = (write_q.count > StageCountWidth'(StubsPerWord)) ? FillWidth'(StubsPerWord)
                                                                       : FillWidth'(write_q.count);
  assign fetch_same_word = read_q.fetch[PtrWidth-1:LaneIndexWidth]
      == write_q.committed[PtrWidth-1:LaneIndexWidth];
  assign fetch_last = fetch_same_word ? write_q.committed[LaneIndexWidth-1:0] - 1'b1 : '1;

  // The reader runs short when at most two stubs are left ahead of the emit pointer, so a read
  // granted now still returns before the emitter waits. A partly written word is fetched only
  // then, because every such entry holds a word queue place for fewer than four stubs and forces
  // another read of the same word. The reader also wins the port over a write, except when it is
  // not short and staging holds more than a word, so the intake keeps two stubs per cycle.
  assign reader_short = (word_count == '0)
      || (word_head.last - read_q.emit[LaneIndexWidth-1:0] < LaneIndexWidth'(2));
  assign want_read = (read_q.fetch != write_q.committed) && word_room && !skip
      && (!fetch_same_word || reader_short);
  assign ram_write = (stage_fill != write_q.written)
      && (!want_read || (!reader_short && write_q.count > StageCountWidth'(StubsPerWord)));
  assign ram_read = want_read && !ram_write;
  assign ram_req = ram_write || ram_read;
  assign ram_addr = ram_write ? write_q.base[PtrWidth-2:LaneIndexWidth]
                              : read_q.fetch[PtrWidth-2:LaneIndexWidth];

  always_comb begin
    for (int index = 0; index < StubsPerWord; index++) begin
      ram_wdata[index*CodeWidth+:CodeWidth] = stage_q[index];
    end
  end

  hsl_ram_sp #(
      .Depth(BufferWords),
      .Width(RamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Step the write side
  always_comb begin
    write_d = write_q;
    if (ram_write) begin
      write_d.committed = {write_q.base[PtrWidth-1:LaneIndexWidth], LaneIndexWidth'(0)}
          + PtrWidth'(stage_fill);
      if (stage_fill == FillWidth'(StubsPerWord)) begin
        write_d.base = write_q.base + PtrWidth'(StubsPerWord);
        write_d.written = '0;
      end else begin
        write_d.written = stage_fill;
      end
    end
    write_d.count = stage_after_write + StageCountWidth'(keep_count);
  end

  always_ff @(posedge clk_i) begin
    if (ram_write && stage_fill == FillWidth'(StubsPerWord)) begin
      for (int index = 0; index < StubsPerWord; index++) begin
        stage_q[index] <= stage_q[index+StubsPerWord];
      end
    end
    if (keep_first) begin
      stage_q[stage_after_write] <= {merge_check[0], merge_stub_q[0]};
    end
    if (keep_second) begin
      stage_q[stage_after_write+1'b1] <= {merge_check[1], merge_stub_q[1]};
    end
  end

  // Fetch words into a two-entry queue, then emit one stub per cycle. A read needs a free queue
  // place for its word, which is worked out from the voted count and read flag, so no separate
  // credit can drift after an upset.
  assign word_room = (32'(word_count) + 32'(read_q.in_flight)) < WordQueueDepth;
  assign word_push = read_q.in_flight;
  assign word_entry.word = ram_rdata;
  assign word_entry.last = read_q.last;

  hsl_fifo #(
      .Width($bits(word_entry_t)),
      .Depth(WordQueueDepth)
  ) u_word_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (skip),
      .push_i    (word_push),
      .data_i    (word_entry),
      .full_o    (word_full),
      .pop_i     (word_pop),
      .data_o    (word_head),
      .empty_o   (word_empty),
      .count_o   (word_count),
      .seu_o     (mismatch[3])
  );

  assign emit_code = word_head.word[read_q.emit[LaneIndexWidth-1:0]*CodeWidth+:CodeWidth];

  hsl_secded_dec #(
      .DataWidth(StubWidth)
  ) u_dec (
      .data_i  (emit_code[StubWidth-1:0]),
      .check_i (emit_code[CodeWidth-1:StubWidth]),
      .data_o  (emit_stub),
      .single_o(emit_single),
      .double_o(emit_double)
  );

  assign emit_blocked = !end_empty && (read_q.emit == end_head.boundary);
  assign emit = !word_empty && !emit_blocked && (!out_valid_q || out_ready_i) && !skip;
  assign word_pop = emit && (read_q.emit[LaneIndexWidth-1:0] == word_head.last);
  assign release_word = emit && (read_q.emit[LaneIndexWidth-1:0] == '1);

  // Net change of the free space, as one add
  always_comb begin
    case ({
      release_word, keep_count
    })
      {1'b0, 2'd1}: space_step = '1;
      {1'b0, 2'd2}: space_step = {{(SpaceWidth - 1) {1'b1}}, 1'b0};
      {1'b1, 2'd0}: space_step = SpaceWidth'(StubsPerWord);
      {1'b1, 2'd1}: space_step = SpaceWidth'(StubsPerWord - 1);
      {1'b1, 2'd2}: space_step = SpaceWidth'(StubsPerWord - 2);
      default: space_step = '0;
    endcase
  end

  // Skip the unsent stubs of a cut crossing in one step, once no read is in flight and its last
  // stub is in the RAM. The words passed return their space.
  assign boundary_written = (write_q.committed - end_head.boundary) <= PtrWidth'(BufferStubs);
  assign skip = !end_empty && cut[end_head.stats.slot] && (read_q.emit != end_head.boundary)
      && !read_q.in_flight && boundary_written;
  assign skip_count = end_head.boundary - read_q.emit;
  assign skip_space = SpaceWidth'({end_head.boundary[PtrWidth-1:LaneIndexWidth]
      - read_q.emit[PtrWidth-1:LaneIndexWidth], LaneIndexWidth'(0)});

  always_comb begin
    read_d = read_q;
    read_d.in_flight = ram_read;
    if (ram_read) begin
      read_d.last = fetch_last;
      read_d.fetch = fetch_same_word ? write_q.committed
          : {read_q.fetch[PtrWidth-1:LaneIndexWidth] + 1'b1, LaneIndexWidth'(0)};
    end
    if (emit) begin
      read_d.emit = read_q.emit + 1'b1;
    end
    read_d.space = read_q.space + space_step;
    if (skip) begin
      read_d.emit  = end_head.boundary;
      read_d.fetch = end_head.boundary;
      read_d.space = read_q.space + space_step + skip_space;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      if (emit) begin
        out_valid_q <= !emit_double;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      single_q <= emit && emit_single;
      double_q <= emit && emit_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && !emit_double) begin
      out_stub_q <= emit_stub;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_stub_o = out_stub_q;
  assign buffer_single_o = {1'b0, single_q};
  assign buffer_double_o = {1'b0, double_q};

  // Queue end records with the stream position where their crossing ends
  assign end_ready_o = !end_push_full && (merge_count_q == '0);
  assign end_fire = end_valid_i && end_ready_o;

  always_comb begin
    end_entry.stats = end_i;
    end_entry.stats.stubs_passed = crossing_q.passed;
    end_entry.stats.stubs_truncated = crossing_q.truncated;
    end_entry.stats.stub_buffer_double = 1'b0;
    end_entry.boundary = write_q.base + PtrWidth'(write_q.count);
  end

  hsl_fifo #(
      .Width($bits(end_entry_t)),
      .Depth(EndQueueDepth)
  ) u_end_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (end_fire),
      .data_i    (end_entry),
      .full_o    (end_push_full),
      .pop_i     (out_end_fire),
      .data_o    (end_head),
      .empty_o   (end_empty),
      .count_o   (end_count),
      .seu_o     (mismatch[4])
  );

  // Stubs lost to a double error or a cut count as truncated, so the trailer still balances
  assign out_end_valid_o = emit_blocked && !out_valid_q;
  assign out_end_fire = out_end_valid_o && out_end_ready_i;

  always_comb begin
    out_end_o = end_head.stats;
    out_end_o.stubs_truncated = add_sat(end_head.stats.stubs_truncated, crossing_q.dropped);
    out_end_o.stub_buffer_double = crossing_q.dropped_double;
  end

  // Step the per-crossing counts
  always_comb begin
    crossing_d = crossing_q;
    if (end_fire) begin
      crossing_d.slot = crossing_q.slot + 1'b1;
      crossing_d.passed = '0;
      crossing_d.kept = '0;
      crossing_d.kept_next = LimitWidth'(1);
      crossing_d.truncated = '0;
    end else begin
      crossing_d.passed = add_sat(crossing_q.passed,
                                  CountWidth'(merge_count_q) + CountWidth'(flush_count));
      crossing_d.kept = crossing_q.kept + LimitWidth'(keep_count);
      crossing_d.kept_next = crossing_q.kept_next + LimitWidth'(keep_count);
      crossing_d.truncated = add_sat(crossing_q.truncated,
                                     CountWidth'(truncate_count) + CountWidth'(flush_count));
    end
    if (out_end_fire) begin
      crossing_d.dropped = '0;
      crossing_d.dropped_double = 1'b0;
    end else if (skip) begin
      crossing_d.dropped = add_sat(crossing_q.dropped, CountWidth'(skip_count));
    end else if (emit && emit_double) begin
      crossing_d.dropped = add_sat(crossing_q.dropped, CountWidth'(1));
      crossing_d.dropped_double = 1'b1;
    end
  end

  `HSL_ASSERT_INIT(BufferPowerOfTwo,
                   BufferStubs >= 2 * StubsPerWord && (BufferStubs & (BufferStubs - 1)) == 0)
  `HSL_ASSERT_NEVER(EndWithStubs, end_fire && (merge_count_q != '0), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FlushAndTake, (flush_count != '0) && (take_count != '0), clk_i, rst_ni)
  `HSL_ASSERT(EndSlotInOrder, end_fire |-> end_i.slot == crossing_q.slot, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(StageOverflow, write_d.count > StageCountWidth'(StageSlots), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(WordQueueOverflow, word_push && word_full, clk_i, rst_ni)
  `HSL_ASSERT(WordRoomKept, 32'(word_count) + 32'(read_q.in_flight) <= WordQueueDepth, clk_i,
              rst_ni)
  `HSL_ASSERT(KeptNextInStep, crossing_q.kept_next == crossing_q.kept + 1'b1, clk_i, rst_ni)
  `HSL_ASSERT(SpaceInRange, read_q.space <= SpaceWidth'(BufferStubs), clk_i, rst_ni)
  `HSL_ASSERT(FetchBehindCommit, (write_q.committed - read_q.fetch) <= PtrWidth'(BufferStubs),
              clk_i, rst_ni)
  `HSL_ASSERT(EmitBehindFetch, (read_q.fetch - read_q.emit) <= PtrWidth'(BufferStubs), clk_i,
              rst_ni)
  `HSL_ASSERT(KeptInLimit, crossing_q.kept <= LimitWidth'(BufferStubs), clk_i, rst_ni)
  `HSL_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_stub_o), clk_i,
              rst_ni)
  `HSL_ASSERT(EndHeld, out_end_valid_o && !out_end_ready_i |=> out_end_valid_o && $stable(out_end_o
                                                                                             ),
              clk_i, rst_ni)
  `HSL_ASSERT(EndQueueBound, end_count <= $bits(end_count)'(EndQueueDepth), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(StubAndEnd, out_valid_o && out_end_valid_o, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FrameLeftBeforeReuse,
                    slot_i.first && !end_empty && end_head.stats.slot == slot_i.index, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(AdmittingAtReuse, slot_i.first && crossing_q.slot == slot_i.index
                    && crossing_q.passed != '0, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutValidKnown, {out_valid_o, out_end_valid_o}, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(ReadyKnown, {stub_ready_o, end_ready_o}, clk_i, rst_ni)
  `HSL_COVER(TruncatedByLimit, (merge_count_q != '0) && !keep_first && read_q.space != '0, clk_i,
             rst_ni)
  `HSL_COVER(TruncatedBySpace, (merge_count_q != '0) && read_q.space == '0, clk_i, rst_ni)
  `HSL_COVER(TruncatedLate, flush_count != '0, clk_i, rst_ni)

endmodule
