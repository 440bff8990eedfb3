// Stub packer test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned MaxCrossings = 64;
  localparam int unsigned CodeWidth = StubWidth + StubCheckWidth;
  localparam int unsigned StubsPerWord = 4;

  logic                                          rst_n;

  cfg_back_t   [              NumSlots-1:0]      cfg_back;
  front_slot_t                                   slot;
  logic        [            NumRegions-1:0][1:0] stub_valid;
  stub_t       [            NumRegions-1:0][1:0] stub;
  logic        [            NumRegions-1:0]      stub_ready;
  logic                                          end_valid;
  back_stats_t                                   end_in;
  logic                                          end_ready;
  logic                                          out_valid;
  stub_t                                         out_stub;
  logic                                          out_ready;
  logic                                          out_end_valid;
  back_stats_t                                   out_end;
  logic                                          out_end_ready;
  logic        [                       1:0]      buffer_single;
  logic        [                       1:0]      buffer_double;
  logic                                          seu;

  // Reference: stubs offered per crossing, and what each end record must carry
  int                                            offered           [MaxCrossings];
  int                                            emitted           [MaxCrossings];
  int                                            limit_of          [MaxCrossings];
  bit                                            exact             [MaxCrossings];
  bit                                            expect_double     [MaxCrossings];
  back_stats_t                                   sent_end          [MaxCrossings];
  int                                            pending           [MaxCrossings] [stub_t];
  int                                            crossing_out;
  int                                            single_events;
  int                                            double_events;
  int                                            taken_stubs;
  int                                            busy_cycles;
  bit                                            measure;
  int                                            ready_percent;
  int                                            end_ready_percent;

  // Buffer access from the testbench
  logic                                          inject_valid;
  int unsigned                                   inject_word;
  logic        [StubsPerWord*CodeWidth-1:0]      inject_mask;
  int unsigned                                   next_index;

  // Per-lane drivers, so that no two processes write one vector
  logic        [                       1:0]      stub_valid_lane   [  NumRegions];
  stub_t       [                       1:0]      stub_lane         [  NumRegions];

  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_lane
    assign stub_valid[lane] = stub_valid_lane[lane];
    assign stub[lane] = stub_lane[lane];
  end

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

  always @(negedge clk) begin
    if (inject_valid) u_dut.u_ram.mem[inject_word] ^= inject_mask;
  end

  // Stubs carry the crossing and a running number, so each is unique
  function automatic stub_t make_stub(input int stream, input int unsigned crossing,
                                      input int unsigned index);
    stub_t value;
    value = stub_t'(random_word(stream));
    value.col_half = ColHalfWidth'(index);
    value.row_half = RowHalfWidth'(crossing);
    return value;
  endfunction

  task automatic drive_lane(input int unsigned crossing, input int unsigned lane,
                            input int unsigned pairs, input bit gaps);
    int gap;
    for (int index = 0; index < pairs; index++) begin
      logic  [1:0] valid;
      stub_t [1:0] pair;
      gap = (gaps && random_range(StreamLane + lane, 3) == 0) ? random_range(StreamLane + lane, 3, 1) : 0;
      if (gap != 0) begin
        stub_valid_lane[lane] <= '0;
        repeat (gap) @(posedge clk);
      end
      valid = 2'(random_range(StreamLane + lane, 3, 1));
      for (int which = 0; which < 2; which++) begin
        pair[which] = make_stub(StreamLane + lane, crossing, next_index);
        if (valid[which]) begin
          pending[crossing][pair[which]] = 1;
          offered[crossing]++;
        end
        next_index++;
      end
      stub_valid_lane[lane] <= valid;
      stub_lane[lane] <= pair;
      @(negedge clk);
      while (!stub_ready[lane]) @(negedge clk);
      @(posedge clk);
    end
    stub_valid_lane[lane] <= '0;
  endtask

  task automatic run_crossing(input int unsigned crossing, input int unsigned pairs,
                              input int unsigned limit, input bit gaps);
    int unsigned slot;
    back_stats_t record;
    slot = crossing % NumSlots;
    cfg_back[slot].stub_limit = 11'(limit);
    limit_of[crossing] = (limit > StubBufferStubs) ? StubBufferStubs : limit;
    next_index = 0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      automatic int unsigned lane_index = lane;
      automatic int unsigned count = gaps ? random_range(StreamMain, pairs) : pairs;
      fork
        drive_lane(crossing, lane_index, count, gaps);
      join_none
    end
    wait fork;
    record = back_stats_t'(random_bits(StreamMain, $bits(back_stats_t)));
    record.slot = SlotWidth'(slot);
    sent_end[crossing] = record;
    end_in <= record;
    end_valid <= 1'b1;
    @(negedge clk);
    while (!end_ready) @(negedge clk);
    @(posedge clk);
    end_valid <= 1'b0;
  endtask

  // Check the output stream crossing by crossing
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (!pending[crossing_out].exists(out_stub)) begin
          errors++;
          $error("crossing %0d: stub %h not offered in this crossing or sent twice", crossing_out,
                 out_stub);
        end else begin
          pending[crossing_out].delete(out_stub);
        end
        emitted[crossing_out]++;
      end
      if (out_end_valid && out_end_ready) begin
        back_stats_t expected;
        int truncated;
        truncated = offered[crossing_out] - emitted[crossing_out];
        expected = sent_end[crossing_out];
        expected.stubs_passed = CountWidth'(offered[crossing_out]);
        expected.stubs_truncated = CountWidth'(truncated);
        expected.stub_buffer_double = expect_double[crossing_out];
        if (out_end !== expected) begin
          errors++;
          $error("crossing %0d: end record %h, expected %h", crossing_out, out_end, expected);
        end
        if (exact[crossing_out] && !expect_double[crossing_out]
            && truncated != ((offered[crossing_out] > limit_of[crossing_out])
                             ? offered[crossing_out] - limit_of[crossing_out] : 0)) begin
          errors++;
          $error("crossing %0d: %0d of %0d stubs truncated under limit %0d", crossing_out,
                 truncated, offered[crossing_out], limit_of[crossing_out]);
        end
        $display("tb: crossing %0d passed %0d, emitted %0d, truncated %0d, limit %0d", crossing_out,
                 offered[crossing_out], emitted[crossing_out], truncated, limit_of[crossing_out]);
        crossing_out++;
      end
      single_events += buffer_single;
      double_events += buffer_double;
      if (measure) begin
        busy_cycles++;
        for (int lane = 0; lane < NumRegions; lane++) begin
          if (stub_ready[lane]) taken_stubs += $countones(stub_valid[lane]);
        end
      end
    end
  end

  always @(posedge clk) begin
    out_ready <= (random_range(StreamReady, 99) < ready_percent);
    out_end_ready <= (random_range(StreamReady, 99) < end_ready_percent);
  end

  initial begin
    int crossing;
    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cfg_back = '0;
    slot = '0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      stub_valid_lane[lane] = '0;
      stub_lane[lane] = '0;
    end
    end_valid = 1'b0;
    end_in = '0;
    inject_valid = 1'b0;
    inject_word = 0;
    inject_mask = '0;
    errors = 0;
    crossing_out = 0;
    measure = 0;
    ready_percent = 100;
    end_ready_percent = 100;
    for (int index = 0; index < MaxCrossings; index++) begin
      offered[index] = 0;
      emitted[index] = 0;
      exact[index] = 1;
      expect_double[index] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    crossing = 0;

    // Double and single errors in stubs held in the buffer
    $display("tb: errors in buffered stubs");
    ready_percent = 0;
    run_crossing(crossing, 10, 1024, 0);
    repeat (4) @(posedge clk);
    inject_word = 5;
    inject_mask = '0;
    inject_mask[CodeWidth+3] = 1'b1;
    inject_mask[CodeWidth+20] = 1'b1;
    inject_mask[2*CodeWidth+7] = 1'b1;
    @(posedge clk);
    inject_valid = 1'b1;
    @(negedge clk);
    #1 inject_valid = 1'b0;
    expect_double[crossing] = 1;
    ready_percent = 100;
    crossing++;
    while (crossing_out < crossing) @(posedge clk);
    if (single_events != 1 || double_events != 1) begin
      errors++;
      $error("buffer errors counted single %0d double %0d, expected one each", single_events,
             double_events);
    end

    // Random traffic and limits with light backpressure
    $display("tb: random crossings with limits");
    ready_percent = 80;
    end_ready_percent = 50;
    repeat (16) begin
      run_crossing(crossing, 40, random_range(StreamMain, 300, 20), 1);
      crossing++;
    end

    // Empty crossings and a limit of zero
    $display("tb: empty crossings");
    run_crossing(crossing, 0, 600, 1);
    crossing++;
    run_crossing(crossing, 20, 0, 1);
    crossing++;

    // Full buffer: the output stops while a large crossing arrives
    $display("tb: full buffer");
    while (crossing_out < crossing) @(posedge clk);
    ready_percent   = 0;
    exact[crossing] = 0;
    run_crossing(crossing, 100, 2000, 0);
    crossing++;
    if (offered[crossing-1] <= StubBufferStubs) begin
      errors++;
      $error("full-buffer crossing offered only %0d stubs", offered[crossing-1]);
    end
    repeat (20) @(posedge clk);
    ready_percent = 100;
    while (crossing_out < crossing) @(posedge clk);
    if (emitted[crossing-1] > StubBufferStubs || emitted[crossing-1] < StubBufferStubs - 3) begin
      errors++;
      $error("full buffer held %0d stubs", emitted[crossing-1]);
    end

    // Intake rate with every lane offering pairs and the output draining
    $display("tb: intake rate");
    ready_percent = 100;
    end_ready_percent = 100;
    cfg_back[crossing%NumSlots].stub_limit = 11'd1024;
    limit_of[crossing] = 1024;
    measure = 1;
    taken_stubs = 0;
    busy_cycles = 0;
    fork
      begin
        for (int lane = 0; lane < NumRegions; lane++) begin
          automatic int unsigned lane_index = lane;
          fork
            begin
              for (int pair = 0; pair < 30; pair++) begin
                stub_t upper;
                stub_t lower;
                upper = make_stub(StreamLane + lane_index, crossing, 2 * (lane_index * 30 + pair) + 1);
                lower = make_stub(StreamLane + lane_index, crossing, 2 * (lane_index * 30 + pair));
                stub_valid_lane[lane_index] <= 2'b11;
                stub_lane[lane_index] <= {upper, lower};
                @(negedge clk);
                pending[crossing][stub_lane[lane_index][0]] = 1;
                pending[crossing][stub_lane[lane_index][1]] = 1;
                offered[crossing] += 2;
                while (!stub_ready[lane_index]) @(negedge clk);
                @(posedge clk);
              end
              stub_valid_lane[lane_index] <= '0;
            end
          join_none
        end
        wait fork;
      end
    join
    measure = 0;
    $display("tb: intake %0d stubs in %0d cycles", taken_stubs, busy_cycles);
    if (taken_stubs * 100 < busy_cycles * 190) begin
      errors++;
      $error("intake below 1.9 stubs per cycle");
    end
    begin
      back_stats_t record;
      record = '0;
      record.slot = SlotWidth'(crossing % NumSlots);
      sent_end[crossing] = record;
      end_in <= record;
      end_valid <= 1'b1;
      @(negedge clk);
      while (!end_ready) @(negedge clk);
      @(posedge clk);
      end_valid <= 1'b0;
    end
    crossing++;

    while (crossing_out < crossing) @(posedge clk);
    repeat (20) @(posedge clk);
    for (int index = 0; index < crossing; index++) begin
      if (offered[index] - emitted[index] == 0 && pending[index].size() != 0) begin
        errors++;
        $error("crossing %0d: %0d stubs never left", index, pending[index].size());
      end
    end
    if (out_valid || out_end_valid) begin
      errors++;
      $error("output still busy after the last crossing");
    end
    if (seu) begin
      errors++;
      $error("voter mismatch without upsets");
    end
    finish_test(errors);
  end

  initial begin
    repeat (500000) @(posedge clk);
    time_out();
  end

endmodule
