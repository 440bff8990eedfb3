// Top-level tests of flow control under upsets

  // Upsets in every queue pointer and credit counter under traffic
  task automatic test_seu_flow_control();
    string groups[$] = '{"u_table.g_lane", "u_packer.u_word_queue", "u_packer.u_end_queue",
                         "u_body_fifo", "u_merger.u_out_fifo", "u_bottom_credit", "u_top_credit",
                         "u_out_queue"};
    int targets[$];
    int rounds;
    int done;
    int seu_count;

    if (!$value$plusargs("seu_rounds=%d", rounds)) rounds = 2;
    bring_up();

    // Collect the queue pointers and credits among the triplicated registers
    foreach (seu_paths[index]) begin
      if (text_contains(seu_paths[index], ".u_pointers.") ||
          text_contains(seu_paths[index], "_credit.")) begin
        targets.push_back(index);
      end
    end
    $display("tb: %0d of %0d triplicated registers hold queue pointers or credits", targets.size(),
             seu_registered);
    foreach (groups[group]) begin
      int members = 0;
      foreach (targets[index]) begin
        if (text_contains(seu_paths[targets[index]], groups[group])) members++;
      end
      $display("tb: %0d of them in %s", members, groups[group]);
      if (members == 0) fail($sformatf("no triplicated queue pointer or credit in %s", groups[group]));
    end

    // Flip one bit of one copy of each, in random order, while crossings run back to back
    done = 0;
    fork
      begin
        while (!done) begin
          int handle;
          handle = gen_crossing(60, 15, 15, 4, 120);
          hits.run_crossing(handle, xing_defaults(640));
        end
      end
      begin
        for (int round = 0; round < rounds; round++) begin
          targets.shuffle();
          foreach (targets[index]) begin
            int seen_before;
            repeat ($urandom_range(10, 60)) @(posedge clk);
            seen_before = seu_done;
            seu_target = targets[index];
            seu_copy = $urandom_range(0, 2);
            seu_bit = $urandom_range(0, 1023);
            ->seu_fire;
            while (seu_done == seen_before) @(posedge clk);
          end
          $display("tb: round %0d, %0d upsets injected, last %s", round + 1, targets.size(), seu_last_path);
        end
        done = 1;
      end
    join
    sb.drain();
    i2c.reg_read(RegCntSeu, seu_count);
    $display("tb: CNT_SEU = %0d after %0d upsets", seu_count, rounds * targets.size());
    if (seu_count < rounds * targets.size()) fail("CNT_SEU counted fewer cycles than upsets");
    sb.check_reject_counters();
  endtask

  task automatic run_fixes_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "seu_flow_control": test_seu_flow_control();
      default: found = 1'b0;
    endcase
  endtask
