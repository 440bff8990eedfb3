// Edge-column store error cases, included in module tb

  import "DPI-C" function void hm_edge_error(input int layer, input int bus, input int last, input int group,
                                             input int kind);

  localparam int EdgeBoundary = 5;
  localparam int EdgeRamDepth = 256;
  localparam int EdgeGroupRows = 4;
  localparam int EdgeGroupsPerSlot = 64;
  localparam int EdgeSlots = 4;
  localparam int EdgeFirstGroup = 2;

  // Rows of the fragments on each side of the boundary, in row order. Row 99 of the left side lies in
  // the column before the boundary column and joins rows 98 and 100 into one fragment. Row 200 has no
  // partner, and its hit makes the word of rows 120 to 123 be written before the column ends.
  localparam int EdgeLeftRows[13] = '{8, 37, 38, 39, 40, 58, 59, 60, 80, 98, 100, 120, 200};
  localparam int EdgeRightRows[7] = '{8, 39, 40, 61, 81, 101, 120};

  typedef struct {
    int layer;
    bit last;
    int group;
    int kind;
  } edge_error_t;

  // Six fragment pairs and a lone left fragment across boundary 5 in both layers, which leave as seven
  // clusters per layer.
  // The left fragment of rows 37 to 40 still pairs when row 40 is taken as empty, the one of rows 58
  // to 60 only with it, and the one of rows 98 and 100 only through row 100, as its run at row 98 is
  // too far from the right run at row 101. Hits of a column are eight cycles apart, so that a planted
  // error can wait for the write of one word after another.
  function automatic int edge_crossing();
    int handle;
    int left_col;
    handle = hm_xing_new();
    left_col = EdgeBoundary * 64 - 1;
    for (int layer = 0; layer < 2; layer++) begin
      push_hit(handle, layer, 30, left_col - 1, 99, 20, 6);
      foreach (EdgeLeftRows[index]) begin
        push_hit(handle, layer, 40 + 8 * index, left_col, EdgeLeftRows[index], 20, 6);
      end
      foreach (EdgeRightRows[index]) begin
        push_hit(handle, layer, 4 + 8 * index, left_col + 1, EdgeRightRows[index], 20, 6);
      end
    end
    return handle;
  endfunction

  // Flip bits in the word of one row group of an edge column of boundary 5 in the running crossing.
  // Until the crossing slot is known, the first word written is awaited, which is the top group's and
  // whose address gives the slot. A deeper group's word is then awaited by its address.
  task automatic edge_plant(input edge_error_t error, inout int slot, output bit planted);
    string path;
    string side;
    logic [511:0] mask;
    int bus;

    bus = error.last ? EdgeBoundary - 1 : EdgeBoundary;
    side = error.last ? string'("g_last") : string'("g_first");
    path = $sformatf("g_layer[%0d].,g_bus[%0d].,u_edges.,%s.u_column.u_rows.", error.layer, bus, side);
    mask = error.kind == 1 ? 512'(1) << (5 + error.group) : (512'(1) << 3) | (512'(1) << (20 + error.group));
    planted = 1'b0;

    // Wait for the top group's write
    if (slot < 0) begin
      ram_error(path, EdgeRamDepth, 0, -1, error.group == EdgeFirstGroup ? mask : '0, RamFlipAfterWrite, 1);
      for (int waited = 0; ram_applied == 0 && waited < 600; waited++) @(posedge clk);
      if (ram_applied != 1) begin
        fail($sformatf("no write to the edge store %s seen", path));
        ram_cancel();
        return;
      end
      if (ram_last_index % EdgeGroupsPerSlot != EdgeFirstGroup) begin
        fail($sformatf("first edge store write of %s at address %0d, expected group %0d", path, ram_last_index,
                       EdgeFirstGroup));
        return;
      end
      slot = ram_last_index / EdgeGroupsPerSlot;
      $display("tb: edge store %s: group %0d written at cycle %0d, slot %0d", path, EdgeFirstGroup, cycle,
               slot);
    end else if (error.group == EdgeFirstGroup) begin
      fail("a top group error must be the first of its crossing");
      return;
    end

    // Wait for the chosen group's write
    if (error.group != EdgeFirstGroup) begin
      ram_error(path, EdgeRamDepth, 0, slot * EdgeGroupsPerSlot + error.group, mask, RamFlipAfterWrite, 1);
      for (int waited = 0; ram_applied == 0 && waited < 600; waited++) @(posedge clk);
      if (ram_applied != 1) begin
        fail($sformatf("write of group %0d to the edge store %s not seen", error.group, path));
        ram_cancel();
        return;
      end
      $display("tb: edge store %s: group %0d written at cycle %0d", path, error.group, cycle);
    end
    planted = 1'b1;
  endtask

  // Single and double errors in edge-column store words of a crossing whose fragments merge across a
  // boundary. The model gives the frame and the counters, and the trailer's cluster counts, merges and
  // edge_double flag are also checked against the numbers worked out by hand for each step.
  task automatic test_edge_store_errors();
    int            addrs[$];
    string         names[$];
    edge_error_t   errors[$];
    string         labels[5];
    int            first_error[6];
    int            want_clusters[5][2];
    int            want_merged[5];
    bit            want_flag[5];
    int            want_single[5];
    int            want_double[5];
    int            singles;
    int            doubles;
    int            value;

    addrs = {RegCntEdgeSingle, RegCntEdgeDouble};
    names = {"CNT_EDGE_SINGLE", "CNT_EDGE_DOUBLE"};

    // Steps, each with its errors in the order their words are written
    labels[0] = "no error";
    labels[1] = "single error in the left word of rows 60 to 63, layer 1";
    labels[2] = "double error in the left word of rows 40 to 43, layer 1";
    labels[3] = {"single error in the right word of rows 8 to 11, double error in the left word of rows 100 ",
                 "to 103 and single error in the left word of rows 120 to 123 below it, layer 1"};
    labels[4] = {"double error in the right word of rows 40 to 43 and single error in the left word of rows ",
                 "36 to 39, layer 0"};
    errors = '{'{1, 1'b1, 15, 1},
               '{1, 1'b1, 10, 2},
               '{1, 1'b0, 2, 1}, '{1, 1'b1, 25, 2}, '{1, 1'b1, 30, 1},
               '{0, 1'b0, 10, 2}, '{0, 1'b1, 9, 1}};
    first_error = '{0, 0, 1, 2, 5, 7};
    want_clusters = '{'{7, 7}, '{7, 7}, '{7, 6}, '{7, 6}, '{7, 7}};
    want_merged = '{12, 12, 8, 10, 8};
    want_flag = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
    want_single = '{0, 1, 0, 1, 1};
    want_double = '{0, 0, 1, 1, 1};

    bring_up();
    seen_trailers.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
    join_none
    singles = 0;
    doubles = 0;

    for (int step = 0; step < 5; step++) begin
      int first;
      $display("tb: step %0d: %s", step, labels[step]);
      for (int index = first_error[step]; index < first_error[step + 1]; index++) begin
        hm_edge_error(errors[index].layer, errors[index].last ? EdgeBoundary - 1 : EdgeBoundary,
                      errors[index].last, errors[index].group, errors[index].kind);
      end
      first = seen_trailers.size();
      fork
        hits.run_crossing(edge_crossing(), xing_defaults(640));
        begin
          int slot;
          slot = -1;
          for (int index = first_error[step]; index < first_error[step + 1]; index++) begin
            bit planted;
            edge_plant(errors[index], slot, planted);
            if (!planted) break;
          end
        end
      join
      sb.drain();
      @(negedge clk);

      // Counters against the model and against the step's own count
      singles += want_single[step];
      doubles += want_double[step];
      check_counters(addrs, names);
      i2c.reg_read(RegCntEdgeSingle, value);
      if (value != singles) fail($sformatf("step %0d: CNT_EDGE_SINGLE = %0d, expected %0d", step, value, singles));
      i2c.reg_read(RegCntEdgeDouble, value);
      if (value != doubles) fail($sformatf("step %0d: CNT_EDGE_DOUBLE = %0d, expected %0d", step, value, doubles));

      // Trailer of the step's frame
      if (seen_trailers.size() != first + 1) begin
        fail($sformatf("step %0d: %0d frames seen, expected 1", step, seen_trailers.size() - first));
        continue;
      end
      $display("tb: step %0d: clusters %0d top, %0d bottom, %0d merged, flags 0x%04h", step,
               seen_trailers[first].field[16], seen_trailers[first].field[17], seen_trailers[first].field[18],
               seen_trailers[first].field[30]);
      if (seen_trailers[first].field[16] != want_clusters[step][1] ||
          seen_trailers[first].field[17] != want_clusters[step][0]) begin
        fail($sformatf("step %0d: clusters %0d top and %0d bottom, expected %0d and %0d", step,
                       seen_trailers[first].field[16], seen_trailers[first].field[17], want_clusters[step][1],
                       want_clusters[step][0]));
      end
      if (seen_trailers[first].field[18] != want_merged[step]) begin
        fail($sformatf("step %0d: fragments_merged = %0d, expected %0d", step, seen_trailers[first].field[18],
                       want_merged[step]));
      end
      if (((seen_trailers[first].field[30] >> 3) & 1) != int'(want_flag[step])) begin
        fail($sformatf("step %0d: edge_double = %0d, expected %0d", step, (seen_trailers[first].field[30] >> 3) & 1,
                       want_flag[step]));
      end
    end
    trailer_capture = 1'b0;

    // Random traffic afterwards reads intact words again
    run_random(2);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
  endtask

  // A double error in a left word of layer 1 and in a right word of layer 0, then four clean crossings
  // of the same hits. The last crossing takes the slot of the first again, where the fragments that
  // the bad words left unpassed had been written.
  task automatic test_edge_double_reuse();
    int          addrs[$];
    string       names[$];
    edge_error_t errors[2];
    int          value;

    addrs = {RegCntEdgeSingle, RegCntEdgeDouble};
    names = {"CNT_EDGE_SINGLE", "CNT_EDGE_DOUBLE"};
    errors = '{'{0, 1'b0, 10, 2}, '{1, 1'b1, 10, 2}};
    bring_up();
    seen_trailers.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
    join_none

    for (int step = 0; step < EdgeSlots + 1; step++) begin
      $display("tb: crossing %0d: %s", step, step == 0 ?
               "double errors in the words of rows 40 to 43, right in layer 0 and left in layer 1" : "no error");
      if (step == 0) begin
        foreach (errors[index]) begin
          hm_edge_error(errors[index].layer, errors[index].last ? EdgeBoundary - 1 : EdgeBoundary,
                        errors[index].last, errors[index].group, errors[index].kind);
        end
      end
      fork
        hits.run_crossing(edge_crossing(), xing_defaults(640));
        if (step == 0) begin
          int slot;
          slot = -1;
          foreach (errors[index]) begin
            bit planted;
            edge_plant(errors[index], slot, planted);
            if (!planted) break;
          end
        end
      join
      sb.drain();
      @(negedge clk);
      check_counters(addrs, names);
    end
    trailer_capture = 1'b0;

    // Only the first frame carries the flag
    if (seen_trailers.size() != EdgeSlots + 1) begin
      fail($sformatf("%0d frames seen, expected %0d", seen_trailers.size(), EdgeSlots + 1));
    end
    foreach (seen_trailers[index]) begin
      $display("tb: frame %0d: clusters %0d top, %0d bottom, %0d merged, flags 0x%04h", index,
               seen_trailers[index].field[16], seen_trailers[index].field[17], seen_trailers[index].field[18],
               seen_trailers[index].field[30]);
      if (((seen_trailers[index].field[30] >> 3) & 1) != (index == 0)) begin
        fail($sformatf("frame %0d: edge_double = %0d", index, (seen_trailers[index].field[30] >> 3) & 1));
      end
    end
    i2c.reg_read(RegCntEdgeDouble, value);
    if (value != 2) fail($sformatf("CNT_EDGE_DOUBLE = %0d, expected 2", value));
    sb.check_reject_counters();
  endtask

  task automatic run_edge_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "edge_store_errors": test_edge_store_errors();
      "edge_double_reuse": test_edge_double_reuse();
      default: found = 1'b0;
    endcase
  endtask
