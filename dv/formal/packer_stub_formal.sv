// Packer conservation, one watched stub

module packer_stub_formal
  import hsl_pkg::*;
#(
    parameter int unsigned BufferStubs = 8,
    // Low stub bits that identify a stub
    parameter int unsigned TagBits = 1,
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
    input logic                         out_end_ready,
    // Low bits of the watched stub, held from the first cycle
    input logic  [   TagBits-1:0]       watch
);

  localparam int unsigned SeqWidth = 3;
  localparam int unsigned PosWidth = $clog2(BufferStubs) + 1;

  typedef logic [TagBits-1:0] tag_t;

  // The packer moves stubs whole and never looks at their bits, so the low bits alone can
  // tell the watched stub from every other one
  function automatic tag_t tag_of(input stub_t value);
    return value[TagBits-1:0];
  endfunction

  cfg_back_t   [  NumSlots-1:0] cfg_back;
  logic        [NumRegions-1:0] stub_ready;
  back_stats_t                  end_in;
  logic                         end_ready;
  logic                         out_valid;
  stub_t                        out_stub;
  logic                         out_end_valid;
  back_stats_t                  out_end;
  logic        [           1:0] buffer_single;
  logic        [           1:0] buffer_double;
  logic                         seu;

  // Crossings and the watched stub
  logic        [  SeqWidth-1:0] in_seq_q;
  logic        [  SeqWidth-1:0] out_seq_q;
  logic        [  SeqWidth-1:0] watch_seq_q;
  logic                         watch_taken_q;
  logic                         watch_admitted_q;
  logic                         watch_out_q;
  logic                         watch_dropped_q;
  logic                         watch_emitted_q;
  logic                         watch_skipped_q;
  logic        [  PosWidth-1:0] watch_pos_q;
  logic                         end_fire;
  logic                         out_end_fire;
  logic                         watch_out;
  logic                         watch_admit;
  logic                         watch_drop;
  logic                         watch_emit;
  logic                         watch_pending;
  logic                         watch_covered;
  logic                         watch_skip;
  logic        [  PosWidth-1:0] admit_pos;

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
      .stub_valid_i   (stub_valid),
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

  // Reset in the first cycle only, and hold the watched value
  logic past_valid = 1'b0;
  tag_t watch_q;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    watch_q <= watch;
  end

  // The buffer decoder passes clean data through, which the SECDED proofs cover
  always_comb begin
    assume (rst_n == past_valid);
    assume (!past_valid || (watch == watch_q));
    assume (u_dut.emit_double || (tag_of(u_dut.emit_stub) == u_dut.emit_code[TagBits-1:0]));
  end

  // Count copies of the watched stub taken in this cycle
  logic [1:0] watch_taken_now;

  always_comb begin
    watch_taken_now = '0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      for (int index = 0; index < 2; index++) begin
        if (stub_ready[lane] && stub_valid[lane][index] && (tag_of(
                stub[lane][index]
            ) == watch)) begin
          watch_taken_now += 2'd1;
        end
      end
    end
  end

  // Follow the watched stub through admission, output and the end records
  assign end_fire = end_valid && end_ready;
  assign out_end_fire = out_end_valid && out_end_ready;
  assign watch_out = out_valid && out_ready && (tag_of(out_stub) == watch);
  assign watch_admit = (u_dut.keep_first && (tag_of(
      u_dut.merge_stub_q[0]
  ) == watch)) || (u_dut.keep_second && (tag_of(
      u_dut.merge_stub_q[1]
  ) == watch));
  assign watch_drop = u_dut.emit && u_dut.emit_double && (u_dut.emit_code[TagBits-1:0] == watch);
  assign watch_emit = u_dut.emit && !u_dut.emit_double && (u_dut.emit_code[TagBits-1:0] == watch);

  // Stream position of the stubs admitted this cycle, and whether a cut skips the watched stub
  assign admit_pos = PosWidth'(u_dut.write_q.base + u_dut.write_q.count);
  assign watch_pending = watch_admitted_q && !watch_emitted_q && !watch_dropped_q
      && !watch_skipped_q;
  assign watch_covered = PosWidth'(watch_pos_q - u_dut.read_q.emit) < PosWidth'(u_dut.skip_count);
  assign watch_skip = u_dut.skip && watch_pending && watch_covered;

  // The watched stub is taken in at most once
  always_comb begin
    assume (watch_taken_now <= 2'(!watch_taken_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq_q         <= '0;
      out_seq_q        <= '0;
      watch_seq_q      <= '0;
      watch_taken_q    <= 1'b0;
      watch_admitted_q <= 1'b0;
      watch_out_q      <= 1'b0;
      watch_dropped_q  <= 1'b0;
      watch_emitted_q  <= 1'b0;
      watch_skipped_q  <= 1'b0;
      watch_pos_q      <= '0;
    end else begin
      if (end_fire) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (out_end_fire) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      if (watch_taken_now != '0) begin
        watch_taken_q <= 1'b1;
        watch_seq_q   <= in_seq_q;
      end
      if (watch_admit) begin
        watch_admitted_q <= 1'b1;
        watch_pos_q <= (u_dut.keep_first && (tag_of(u_dut.merge_stub_q[0]) == watch)) ? admit_pos
            : admit_pos + 1'b1;
      end
      if (watch_emit) begin
        watch_emitted_q <= 1'b1;
      end
      if (watch_skip) begin
        watch_skipped_q <= 1'b1;
      end
      if (watch_out) begin
        watch_out_q <= 1'b1;
      end
      if (watch_drop) begin
        watch_dropped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // Only an admitted stub leaves, once, inside its own crossing
      OutAdmitted : assert (!watch_out || watch_admitted_q);
      OutOnce : assert (!watch_out || !watch_out_q);
      OutInCrossing : assert (!watch_out || (out_seq_q == watch_seq_q));
      // An admitted stub has left, or was dropped as a double error, before its end record
      OutBeforeEnd :
      assert (!out_end_valid || !watch_admitted_q || (out_seq_q != watch_seq_q)
          || watch_out_q || watch_dropped_q || watch_skipped_q);
      // A cut skips the unsent stubs of the oldest queued crossing and no other
      SkipInCrossing :
      assert (!u_dut.skip || !watch_pending || (watch_covered == (out_seq_q == watch_seq_q)));
      // A skipped stub never leaves
      SkippedStaysOut : assert (!watch_out || !watch_skipped_q);
    end
  end

endmodule
