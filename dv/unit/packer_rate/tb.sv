// Stub packer output rate

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  // Cycles from the take of a stub to the earliest cycle it can leave
  localparam int unsigned PackerLatency = 6;
  localparam int unsigned MaxBurst = 8;
  localparam int unsigned MaxRandomStubs = 600;
  localparam int unsigned RandomCrossings = 40;

  typedef enum logic [1:0] {
    PatternBursts,
    PatternRandomBursts,
    PatternEarlyGap
  } pattern_e;

  logic                              rst_n;

  cfg_back_t   [  NumSlots-1:0]      cfg_back;
  front_slot_t                       slot;
  logic        [NumRegions-1:0][1:0] stub_valid;
  stub_t       [NumRegions-1:0][1:0] stub;
  logic        [NumRegions-1:0]      stub_ready;
  logic                              end_valid;
  back_stats_t                       end_in;
  logic                              end_ready;
  logic                              out_valid;
  stub_t                             out_stub;
  logic                              out_ready;
  logic                              out_end_valid;
  back_stats_t                       out_end;
  logic                              out_end_ready;
  logic        [           1:0]      buffer_single;
  logic        [           1:0]      buffer_double;
  logic                              seu;

  // Frame model state
  int                                cycle;
  int                                take_cycle      [$];
  int                                first_offer;
  int                                end_out_cycle;
  int                                stalls;
  int                                emitted;
  stub_t                             expected_stub   [$];
  back_stats_t                       sent_end;
  bit                                end_seen;
  int                                crossings_run;
  int                                crossings_slow;
  int unsigned                       stream_position;
  int                                slow_by_offset  [4];

  hsl_packer u_dut (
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

  // Output that always takes a stub or an end record
  assign out_ready = 1'b1;
  assign out_end_ready = 1'b1;

  // Stubs carry the crossing and a running number, so each is unique
  function automatic stub_t make_stub(input int unsigned crossing, input int unsigned index);
    stub_t value;
    value = stub_t'(random_word(StreamData));
    value.col_half = ColHalfWidth'(index);
    value.row_half = RowHalfWidth'(crossing);
    return value;
  endfunction

  // Record takes, outputs and the end record cycle by cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int lane = 0; lane < NumRegions; lane++) begin
        if (|stub_valid[lane]) begin
          if (first_offer < 0) first_offer = cycle;
          if (stub_ready[lane]) begin
            for (int which = 0; which < 2; which++) begin
              if (stub_valid[lane][which]) take_cycle.push_back(cycle);
            end
          end else begin
            stalls++;
          end
        end
      end

      if (out_valid && out_ready) begin
        if (expected_stub.size() == 0) begin
          fail($sformatf("stub %h leaves with none outstanding", out_stub));
        end else begin
          if (out_stub !== expected_stub[0]) begin
            fail($sformatf("stub %h leaves in place of %h", out_stub, expected_stub[0]));
          end
          void'(expected_stub.pop_front());
        end
        emitted++;
      end

      if (out_end_valid && out_end_ready) begin
        back_stats_t expected;
        expected = sent_end;
        expected.stubs_passed = CountWidth'(emitted);
        expected.stubs_truncated = '0;
        expected.stub_buffer_double = 1'b0;
        if (out_end !== expected) begin
          fail($sformatf("end record %h, expected %h", out_end, expected));
        end
        end_out_cycle = cycle;
        end_seen = 1'b1;
      end

      if (|buffer_single || |buffer_double) fail("buffer error reported without upsets");
    end
  end

  // Idle cycles of the ideal packer: every stub leaves PackerLatency cycles after its take or one
  // cycle after the stub before it, and the end record leaves right after the last stub
  function automatic int ideal_idle(input int count);
    int out_cycle;
    int end_cycle;
    out_cycle = take_cycle[0] + int'(PackerLatency);
    for (int index = 1; index < count; index++) begin
      int earliest;
      earliest  = take_cycle[index] + int'(PackerLatency);
      out_cycle = (earliest > out_cycle + 1) ? earliest : out_cycle + 1;
    end
    end_cycle = out_cycle + 1;
    return end_cycle - first_offer - count;
  endfunction

  // One crossing: stubs from one lane, then its end record, then wait for the frame to close
  task automatic run_crossing(input pattern_e pattern, input int unsigned count,
                              input int unsigned burst, input int unsigned lane);
    int unsigned crossing;
    int unsigned sent;
    int unsigned run;
    int unsigned run_length;
    int unsigned cycles_offered;
    int idle;
    int ideal;
    int stalls_before;
    back_stats_t record;

    crossing = crossings_run;
    take_cycle.delete();
    emitted = 0;
    end_seen = 1'b0;
    stalls_before = stalls;
    run = 0;
    cycles_offered = 0;
    run_length = (pattern == PatternRandomBursts) ? random_range(StreamMain, MaxBurst, 1) : burst;

    // Offer the stubs in pairs with single empty cycles between runs
    first_offer = -1;
    sent = 0;
    while (sent < count) begin
      logic  [1:0] valid;
      stub_t [1:0] pair;
      bit          gap;
      case (pattern)
        PatternEarlyGap: gap = (cycles_offered == burst) && (run == burst);
        default:         gap = (run == run_length);
      endcase
      if (gap) begin
        stub_valid[lane] <= '0;
        @(posedge clk);
        if (pattern == PatternRandomBursts) run_length = random_range(StreamMain, MaxBurst, 1);
        run = (pattern == PatternEarlyGap) ? burst + 1 : 0;
        continue;
      end
      valid = (count - sent == 1) ? 2'b01 : 2'b11;
      for (int which = 0; which < 2; which++) begin
        pair[which] = make_stub(crossing, sent + which);
        if (valid[which]) expected_stub.push_back(pair[which]);
      end
      sent += (valid == 2'b11) ? 2 : 1;
      stub_valid[lane] <= valid;
      stub[lane] <= pair;
      @(negedge clk);
      while (!stub_ready[lane]) @(negedge clk);
      @(posedge clk);
      run++;
      cycles_offered++;
    end
    stub_valid[lane] <= '0;

    // End record right after the last stub
    record = back_stats_t'(random_bits(StreamMain, $bits(back_stats_t)));
    record.slot = SlotWidth'(crossing % NumSlots);
    sent_end = record;
    end_in <= record;
    end_valid <= 1'b1;
    @(negedge clk);
    while (!end_ready) @(negedge clk);
    @(posedge clk);
    end_valid <= 1'b0;
    while (!end_seen) @(posedge clk);
    #1;

    // Compare with the ideal packer
    idle  = end_out_cycle - first_offer - emitted;
    ideal = ideal_idle(take_cycle.size());
    if (take_cycle.size() != int'(count) || emitted != int'(count)) begin
      fail($sformatf(
           "crossing %0d: %0d stubs offered, %0d taken, %0d emitted",
           crossing,
           count,
           take_cycle.size(),
           emitted
           ));
    end
    if (expected_stub.size() != 0) begin
      fail($sformatf("crossing %0d: %0d stubs never left", crossing, expected_stub.size()));
      expected_stub.delete();
    end
    if (idle != ideal) begin
      crossings_slow++;
      slow_by_offset[stream_position%4]++;
      fail($sformatf(
           "crossing %0d: %s of %0d stubs, burst %0d, lane %0d, word offset %0d: %0d idle cycles, ideal %0d",
           crossing,
           pattern.name(),
           count,
           burst,
           lane,
           stream_position % 4,
           idle,
           ideal
           ));
    end
    if (stalls != stalls_before) begin
      $display("tb: crossing %0d held the intake %0d cycles", crossing, stalls - stalls_before);
    end
    stream_position += count;
    crossings_run++;
  endtask

  initial begin
    int seed;
    automatic
    int unsigned
    counts[] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 17, 31, 64, 255, 512, 513};
    automatic int unsigned early_counts[] = '{8, 9, 16, 17, 64, 512};
    automatic int unsigned early_gaps[] = '{2, 3, 4, 6};

    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: +seed is not given");
    random_seed(seed);

    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cfg_back = '0;
    for (int index = 0; index < NumSlots; index++) cfg_back[index].stub_limit = '1;
    slot = '0;
    stub_valid = '0;
    stub = '0;
    end_valid = 1'b0;
    end_in = '0;
    cycle = 0;
    stalls = 0;
    crossings_run = 0;
    crossings_slow = 0;
    stream_position = 0;
    slow_by_offset = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Fixed bursts between single gaps
    $display("tb: fixed bursts, seed %0d", seed);
    for (int burst = 1; burst <= MaxBurst; burst++) begin
      foreach (counts[index]) begin
        repeat (random_range(StreamTiming, 3)) @(posedge clk);
        run_crossing(PatternBursts, counts[index], burst, random_range(StreamMain, NumRegions - 1));
      end
    end

    // One gap after the first few cycles
    $display("tb: one early gap");
    foreach (early_gaps[gap]) begin
      foreach (early_counts[index]) begin
        repeat (random_range(StreamTiming, 3)) @(posedge clk);
        run_crossing(PatternEarlyGap, early_counts[index], early_gaps[gap], random_range(
                     StreamMain, NumRegions - 1));
      end
    end

    // Random burst lengths and sizes
    $display("tb: random bursts");
    repeat (RandomCrossings) begin
      repeat (random_range(StreamTiming, 3)) @(posedge clk);
      run_crossing(PatternRandomBursts, random_range(StreamMain, MaxRandomStubs, 1), 0,
                   random_range(StreamMain, NumRegions - 1));
    end

    $display("tb: %0d crossings, %0d slower than the ideal packer, intake held %0d cycles",
             crossings_run, crossings_slow, stalls);
    $display("tb: slower crossings by the word offset of their first stub: %0d %0d %0d %0d",
             slow_by_offset[0], slow_by_offset[1], slow_by_offset[2], slow_by_offset[3]);
    repeat (10) @(posedge clk);
    if (out_valid || out_end_valid) fail("output still busy after the last crossing");
    if (seu) fail("voter mismatch without upsets");
    finish_test(errors);
  end

  initial begin
    repeat (400000) @(posedge clk);
    time_out();
  end

endmodule
