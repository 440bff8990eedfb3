// Packer conservation, counts and crossing order

module packer_count_formal
  import hsl_pkg::*;
#(
    parameter int unsigned BufferStubs = 8,
    // Most stubs taken in one crossing
    parameter int unsigned MaxStubs = 4 * BufferStubs - 1,
    // Selects the count checks (0), the admission check (1), the drain check modulo 16 with
    // its inductive invariants (2), or the exact drain check and trailer balance (3)
    parameter int unsigned Checks = 0,
    // Deadlines short enough for the bounded proofs to reach the flush and the cut
    parameter int unsigned LateCycles = 2,
    parameter int unsigned CutCycles = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic  [NumRegions-1:0][ 1:0] stub_valid,
    input stub_t [NumRegions-1:0][ 1:0] stub,
    input logic                         end_valid,
    input logic  [  NumSlots-1:0][10:0] stub_limit,
    input front_slot_t                  slot,
    input logic                         out_ready,
    input logic                         out_end_ready
);

  localparam int unsigned SeqWidth = 3;
  localparam int unsigned NumSeq = 1 << SeqWidth;
  localparam int unsigned TallyWidth = $clog2(MaxStubs + 1);
  localparam int unsigned PosWidth = $clog2(BufferStubs) + 1;
  localparam int unsigned EndQueueDepth = NumSlots;

  // Add with saturation, as the trailer counts do
  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] a,
                                                    input logic [CountWidth-1:0] b);
    logic [CountWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  cfg_back_t   [  NumSlots-1:0]                 cfg_back;
  logic        [NumRegions-1:0][           1:0] stub_valid_in;
  logic        [NumRegions-1:0]                 stub_ready;
  back_stats_t                                  end_in;
  logic                                         end_ready;
  logic                                         out_valid;
  stub_t                                        out_stub;
  logic                                         out_end_valid;
  back_stats_t                                  out_end;
  logic        [           1:0]                 buffer_single;
  logic        [           1:0]                 buffer_double;
  logic                                         seu;

  // Crossings as seen at the ports
  logic        [  SeqWidth-1:0]                 in_seq_q;
  logic        [  SeqWidth-1:0]                 out_seq_q;
  logic        [TallyWidth-1:0]                 taken_q;
  logic        [TallyWidth-1:0]                 emitted_q;
  logic        [    NumSeq-1:0][TallyWidth-1:0] passed_q;
  logic        [TallyWidth-1:0]                 taken_now;
  logic        [TallyWidth-1:0]                 admitted_q;
  logic        [CountWidth-1:0]                 dropped_q;
  logic        [    NumSeq-1:0][TallyWidth-1:0] admitted_at_q;
  logic        [    NumSeq-1:0][CountWidth-1:0] truncated_at_q;
  logic                                         drop;
  logic        [TallyWidth-1:0]                 drop_tally_q;
  logic                                         skip;
  logic        [  PosWidth-1:0]                 skip_count;

  // Stream positions of admitted and emitted stubs, and the position where each crossing ends
  logic        [  PosWidth-1:0]                 admit_pos_q;
  logic        [  PosWidth-1:0]                 emit_pos_q;
  logic        [  PosWidth-1:0]                 last_end_pos_q;
  logic        [    NumSeq-1:0][  PosWidth-1:0] boundary_at_q;
  logic                                         end_fire;
  logic                                         out_fire;
  logic                                         out_end_fire;

  // Offer stubs only while the crossing stays within its stub count. A crossing past its
  // correlation deadline takes every lane at once, so then only the lanes that fit are offered.
  always_comb begin
    int unsigned budget;
    int unsigned offered;
    budget  = MaxStubs - int'(taken_q);
    offered = 0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      if (u_dut.flush_enable) begin
        stub_valid_in[lane] = (offered + 2 <= budget) ? stub_valid[lane] : '0;
        offered += 2;
      end else begin
        stub_valid_in[lane] = (taken_q <= TallyWidth'(MaxStubs - 2)) ? stub_valid[lane] : '0;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      cfg_back[slot] = '0;
      cfg_back[slot].stub_limit = stub_limit[slot];
    end
    end_in = '0;
    end_in.slot = in_seq_q[SlotWidth-1:0];
  end

  hsl_packer #(
      .BufferStubs(BufferStubs),
      .LateCycles (LateCycles),
      .CutCycles  (CutCycles)
  ) u_dut (
      .clk_i          (clk),
      .rst_tmr_ni     ({3{rst_n}}),
      .rst_ni         (rst_n),
      .cfg_back_i     (cfg_back),
      .slot_i         (slot),
      .stub_valid_i   (stub_valid_in),
      .stub_i         (stub),
      .stub_ready_o   (stub_ready),
      .end_valid_i    (end_valid),
      .end_i          (end_in),
      .end_ready_o    (end_ready),
      .out_valid_o    (out_valid),
      .out_stub_o     (out_stub),
      .out_ready_i    (out_ready),
      .out_end_valid_o(out_end_valid),
      .out_end_o      (out_end),
      .out_end_ready_i(out_end_ready),
      .buffer_single_o(buffer_single),
      .buffer_double_o(buffer_double),
      .seu_o          (seu)
  );

  // Count the stubs taken in this cycle
  always_comb begin
    taken_now = '0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      if (stub_ready[lane]) begin
        taken_now += TallyWidth'(stub_valid_in[lane][0]) + TallyWidth'(stub_valid_in[lane][1]);
      end
    end
  end

  assign end_fire = end_valid && end_ready;
  assign out_fire = out_valid && out_ready;
  assign out_end_fire = out_end_valid && out_end_ready;

  // Admissions and buffer double errors seen inside the packer
  assign drop = u_dut.emit && u_dut.emit_double;

  // A cut drops what is left of the oldest queued crossing
  assign skip = u_dut.skip;
  assign skip_count = skip ? boundary_at_q[out_seq_q] - emit_pos_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq_q <= '0;
      out_seq_q <= '0;
      taken_q <= '0;
      emitted_q <= '0;
      passed_q <= '0;
      admitted_q <= '0;
      dropped_q <= '0;
      admitted_at_q <= '0;
      truncated_at_q <= '0;
      admit_pos_q <= '0;
      emit_pos_q <= '0;
      last_end_pos_q <= '0;
      boundary_at_q <= '0;
      drop_tally_q <= '0;
    end else begin
      admit_pos_q <= admit_pos_q + PosWidth'(u_dut.keep_count);
      emit_pos_q  <= emit_pos_q + PosWidth'(u_dut.emit) + skip_count;
      if (end_fire) begin
        passed_q[in_seq_q] <= taken_q + taken_now;
        admitted_at_q[in_seq_q] <= admitted_q;
        boundary_at_q[in_seq_q] <= admit_pos_q;
        truncated_at_q[in_seq_q] <= u_dut.end_entry.stats.stubs_truncated;
        taken_q <= '0;
        admitted_q <= '0;
        in_seq_q <= in_seq_q + 1'b1;
      end else begin
        taken_q <= taken_q + taken_now;
        admitted_q <= admitted_q + TallyWidth'(u_dut.keep_count);
      end
      if (out_end_fire) begin
        emitted_q <= '0;
        dropped_q <= '0;
        out_seq_q <= out_seq_q + 1'b1;
        last_end_pos_q <= emit_pos_q;
        drop_tally_q <= '0;
      end else begin
        emitted_q <= emitted_q + TallyWidth'(out_fire);
        dropped_q <= add_sat(dropped_q, CountWidth'(drop) + CountWidth'(skip_count));
        drop_tally_q <= drop_tally_q + TallyWidth'(drop) + TallyWidth'(skip_count);
      end
    end
  end

  // Reset in the first cycle only
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    assume (rst_n == past_valid);
  end

  // Compare the triplicated copies and the end queue contents with the positions above
  logic copies_agree;
  logic queue_pointers_agree;
  logic queue_boundaries_agree;
  logic queued_admitted_agree;
  logic queue_stats_agree;

  assign copies_agree = (u_dut.u_write_reg.copy0_q == u_dut.u_write_reg.copy1_q)
      && (u_dut.u_write_reg.copy1_q == u_dut.u_write_reg.copy2_q)
      && (u_dut.u_read_reg.copy0_q == u_dut.u_read_reg.copy1_q)
      && (u_dut.u_read_reg.copy1_q == u_dut.u_read_reg.copy2_q)
      && (u_dut.u_crossing_reg.copy0_q == u_dut.u_crossing_reg.copy1_q)
      && (u_dut.u_crossing_reg.copy1_q == u_dut.u_crossing_reg.copy2_q)
      && (u_dut.u_end_queue.u_pointers.copy0_q == u_dut.u_end_queue.u_pointers.copy1_q)
      && (u_dut.u_end_queue.u_pointers.copy1_q == u_dut.u_end_queue.u_pointers.copy2_q)
      && (u_dut.u_word_queue.u_pointers.copy0_q == u_dut.u_word_queue.u_pointers.copy1_q)
      && (u_dut.u_word_queue.u_pointers.copy1_q == u_dut.u_word_queue.u_pointers.copy2_q);

  assign queue_pointers_agree = (u_dut.u_end_queue.pointers_q.count <= 3'(EndQueueDepth))
      && (u_dut.u_end_queue.pointers_q.write_ptr == 2'(u_dut.u_end_queue.pointers_q.read_ptr
          + u_dut.u_end_queue.pointers_q.count));

  back_stats_t entry_stats;

  always_comb begin
    entry_stats            = '0;
    queue_boundaries_agree = 1'b1;
    queued_admitted_agree  = 1'b1;
    queue_stats_agree      = 1'b1;
    for (int index = 0; index < EndQueueDepth; index++) begin
      if (3'(index) < u_dut.u_end_queue.pointers_q.count) begin
        entry_stats = back_stats_t'(u_dut.u_end_queue.storage_q[
            2'(u_dut.u_end_queue.pointers_q.read_ptr + 2'(index))][$bits(back_stats_t)+PosWidth-1:PosWidth]);
        if ((entry_stats.slot != SlotWidth'(out_seq_q + SeqWidth'(index)))
            || (entry_stats.stubs_passed != CountWidth'(passed_q[out_seq_q+SeqWidth'(index)]))
            || (entry_stats.stubs_truncated != truncated_at_q[out_seq_q+SeqWidth'(index)])) begin
          queue_stats_agree = 1'b0;
        end
        if (u_dut.u_end_queue.storage_q[2'(u_dut.u_end_queue.pointers_q.read_ptr + 2'(index))][PosWidth-1:0]
            != boundary_at_q[out_seq_q+SeqWidth'(index)]) begin
          queue_boundaries_agree = 1'b0;
        end
        if (admitted_at_q[out_seq_q+SeqWidth'(index)] != TallyWidth'(
            boundary_at_q[out_seq_q+SeqWidth'(index)]
            - boundary_at_q[out_seq_q+SeqWidth'(index)-1'b1])) begin
          queued_admitted_agree = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && Checks == 0) begin
      // No stub is taken in the cycle an end record is taken
      TakeOrEnd : assert (!end_fire || taken_now == '0);
      // An end record leaves only after it was taken in
      EndAfterTaken : assert (!out_end_valid || (out_seq_q != in_seq_q));
      // End records leave in crossing order
      EndInOrder : assert (!out_end_valid || (out_end.slot == out_seq_q[SlotWidth-1:0]));
      // The trailer count of passed stubs is the number taken in
      PassedCounted :
      assert (!out_end_valid || (out_end.stubs_passed == CountWidth'(passed_q[out_seq_q])));
      // Helper invariants that make the count checks inductive
      CopiesAgreeCounts : assert (copies_agree);
      QueueCountCounts : assert (u_dut.u_end_queue.pointers_q.count == 3'(in_seq_q - out_seq_q));
      QueuePointersCounts : assert (queue_pointers_agree);
      QueueStats : assert (queue_stats_agree);
      OpenPassed :
      assert (u_dut.crossing_q.passed + CountWidth'(u_dut.merge_count_q) == CountWidth'(taken_q));
      OpenSlot : assert (u_dut.crossing_q.slot == in_seq_q[SlotWidth-1:0]);
      DroppedTally : assert (u_dut.crossing_q.dropped == dropped_q);
      WritePositionCounts :
      assert (PosWidth'(u_dut.write_q.base + u_dut.write_q.count) == admit_pos_q);
      EmitPositionCounts : assert (u_dut.read_q.emit == emit_pos_q);
      QueueBoundariesCounts : assert (queue_boundaries_agree);
      // The trailer count of truncated stubs adds the double errors read from the buffer
      TruncatedCarried :
      assert (!out_end_valid || (out_end.stubs_truncated == add_sat(
          truncated_at_q[out_seq_q], dropped_q
      )));
    end
    if (past_valid && Checks == 1) begin
      // Every stub taken in is admitted or truncated
      AdmittedCounted :
      assert (!end_fire || (CountWidth'(taken_q) == CountWidth'(admitted_q)
          + u_dut.end_entry.stats.stubs_truncated));
    end
    if (past_valid && Checks == 2) begin
      // Every admitted stub has left or was dropped before its end record, modulo 16
      DrainedModulo :
      assert (!out_end_valid || (TallyWidth'(emitted_q) + drop_tally_q
          == admitted_at_q[out_seq_q]));
      // Helper invariants that make the drain check inductive
      CopiesAgree : assert (copies_agree);
      WritePosition : assert (PosWidth'(u_dut.write_q.base + u_dut.write_q.count) == admit_pos_q);
      EmitPosition : assert (u_dut.read_q.emit == emit_pos_q);
      QueueCount : assert (u_dut.u_end_queue.pointers_q.count == 3'(in_seq_q - out_seq_q));
      QueuePointers : assert (queue_pointers_agree);
      QueueBoundaries : assert (queue_boundaries_agree);
      LastEnd : assert (last_end_pos_q == boundary_at_q[out_seq_q-1'b1]);
      OpenAdmitted : assert (admitted_q == TallyWidth'(admit_pos_q - boundary_at_q[in_seq_q-1'b1]));
      QueuedAdmitted : assert (queued_admitted_agree);
      ExitTally :
      assert (TallyWidth'(emitted_q) + drop_tally_q + TallyWidth'(out_valid)
          == TallyWidth'(emit_pos_q - last_end_pos_q));
    end
    if (past_valid && Checks == 3) begin
      // Every admitted stub has left or was dropped before its end record
      Drained :
      assert (!out_end_valid
          || (CountWidth'(emitted_q) + dropped_q == CountWidth'(admitted_at_q[out_seq_q])));
      // Emitted plus truncated equals passed
      Conserved :
      assert (!out_end_valid
          || (CountWidth'(emitted_q) + out_end.stubs_truncated == out_end.stubs_passed));
    end
  end

endmodule
