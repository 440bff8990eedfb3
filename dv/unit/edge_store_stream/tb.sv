// Edge-column store streaming test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;
  import hsl_pkg::*;
  import edge_store_plan_pkg::*;

  typedef int row_list_t[$];

  localparam int NumBanks = NumSlots;
  localparam int BankWidth = $clog2(NumBanks);
  localparam int RowsPerGroup = 4;
  localparam int NumGroups = NumRows / RowsPerGroup;
  localparam int QueueDepth = 32;
  // A read side with no word in flight reads on while its queue holds at most this many segments. Adjacent
  // rows of a column here never share a number, so every segment is one row.
  localparam int RestLimit = QueueDepth - RowsPerGroup;
  localparam int SettleCycles = 80;
  localparam int CaseTimeout = 3000;
  localparam int NumberRange = 64;

  logic                         rst_n = 1'b1;
  logic                         write = 1'b0;
  logic [        BankWidth-1:0] write_bank = '0;
  logic [         RowWidth-1:0] write_row = '0;
  logic [        TimeWidth-1:0] write_time = '0;
  logic [    LastFragWidth-1:0] write_number = '0;
  logic                         seal = 1'b0;
  logic [        BankWidth-1:0] stream_bank = '0;
  logic                         stream_start = 1'b0;
  logic                         stream_sealed = 1'b0;
  logic                         stream_clear = 1'b0;
  logic                         ready = 1'b0;

  logic [        NumStores-1:0] head_valid;
  logic [         RowWidth-1:0] head_row     [NumStores];
  logic [         RowWidth-1:0] head_last    [NumStores];
  logic [        TimeWidth-1:0] head_time    [NumStores];
  logic [    LastFragWidth-1:0] head_number  [NumStores];
  logic [        NumStores-1:0] pop;
  logic [           RowWidth:0] bound        [NumStores];
  logic [        NumStores-1:0] done;
  logic [        NumStores-1:0] single;
  logic [        NumStores-1:0] double;
  logic [        NumStores-1:0] seu;

  // One store of each column width, driven alike
  for (genvar s = 0; s < NumStores; s++) begin : g_store
    localparam int unsigned NumberWidth = (s == 0) ? FirstFragWidth : LastFragWidth;

    logic [NumberWidth-1:0] number;

    assign pop[s] = head_valid[s] && ready;
    assign head_number[s] = LastFragWidth'(number);

    hsl_cluster_edge_store #(
        .NumBanks   (NumBanks),
        .NumberWidth(NumberWidth)
    ) u_store (
        .clk_i          (clk),
        .rst_tmr_ni     ({3{rst_n}}),
        .rst_ni         (rst_n),
        .write_i        (write),
        .write_bank_i   (write_bank),
        .write_row_i    (write_row),
        .write_time_i   (write_time),
        .write_number_i (NumberWidth'(write_number)),
        .seal_i         (seal),
        .stream_bank_i  (stream_bank),
        .stream_start_i (stream_start),
        .stream_sealed_i(stream_sealed),
        .stream_clear_i (stream_clear),
        .head_valid_o   (head_valid[s]),
        .head_row_o     (head_row[s]),
        .head_last_o    (head_last[s]),
        .head_time_o    (head_time[s]),
        .head_number_o  (number),
        .pop_i          (pop[s]),
        .bound_o        (bound[s]),
        .done_o         (done[s]),
        .single_o       (single[s]),
        .double_o       (double[s]),
        .seu_o          (seu[s])
    );
  end

  // Expected stream and what was seen of it
  int cycle = 0;
  bit watching = 1'b0;
  bit streaming = 1'b0;
  int start_cycle = 0;
  int streamed_bank = 0;
  int row_time[NumBanks][NumRows];
  int row_number[NumBanks][NumRows];
  int expected_rows[NumStores][$];
  int pop_cycles[NumStores][$];
  bit done_seen[NumStores];
  int done_cycle[NumStores];
  int singles[NumStores];
  int doubles[NumStores];
  bit bound_failed[NumStores];
  string case_name = "reset";

  always @(posedge clk) begin
    cycle++;
    if (rst_n && watching) begin
      for (int s = 0; s < NumStores; s++) begin
        if (seu[s]) fail($sformatf("%s: store %0d reports an upset in cycle %0d", case_name, s, cycle));
        if (single[s]) singles[s]++;
        if (double[s]) doubles[s]++;
        if (done[s] && streaming && cycle > start_cycle && !done_seen[s]) begin
          done_seen[s] = 1'b1;
          done_cycle[s] = cycle;
        end

        // A row reported passed must already be at the head
        if (streaming && cycle > start_cycle && !bound_failed[s] && expected_rows[s].size() > 0 &&
            int'(bound[s]) > expected_rows[s][0] &&
            !(head_valid[s] && int'(head_row[s]) == expected_rows[s][0])) begin
          bound_failed[s] = 1'b1;
          fail($sformatf("%s: store %0d reports rows below %0d passed in cycle %0d, row %0d not at the head",
                         case_name, s, bound[s], cycle, expected_rows[s][0]));
        end

        if (pop[s]) begin
          int found;
          pop_cycles[s].push_back(cycle);
          found = -1;
          for (int k = 0; k < expected_rows[s].size(); k++) begin
            if (found < 0 && expected_rows[s][k] == int'(head_row[s])) found = k;
          end
          if (head_last[s] != head_row[s]) begin
            fail($sformatf("%s: store %0d delivers rows %0d to %0d as one segment in cycle %0d, their numbers differ",
                           case_name, s, head_row[s], head_last[s], cycle));
          end
          if (found < 0) begin
            fail($sformatf("%s: store %0d delivers row %0d in cycle %0d, not expected", case_name, s,
                           head_row[s], cycle));
          end else begin
            if (found > 0) begin
                fail($sformatf("%s: store %0d delivers row %0d in cycle %0d before %0d earlier rows from %0d",
                             case_name, s, head_row[s], cycle, found, expected_rows[s][0]));
            end
            if (int'(head_time[s]) != row_time[streamed_bank][head_row[s]] ||
                int'(head_number[s]) != row_number[streamed_bank][head_row[s]]) begin
                fail($sformatf("%s: store %0d row %0d has time %0d number %0d, expected %0d and %0d", case_name,
                             s, head_row[s], head_time[s], head_number[s],
                             row_time[streamed_bank][head_row[s]], row_number[streamed_bank][head_row[s]]));
            end
            for (int k = 0; k <= found; k++) void'(expected_rows[s].pop_front());
          end
        end
      end
    end
  end

  // Column patterns
  function automatic row_list_t one_row_groups(int count, int step);
    row_list_t rows;
    for (int k = 0; k < count; k++) rows.push_back(k * step * RowsPerGroup + (k % RowsPerGroup));
    return rows;
  endfunction

  function automatic row_list_t full_groups(int count);
    row_list_t rows;
    for (int row = 0; row < count * RowsPerGroup; row++) rows.push_back(row);
    return rows;
  endfunction

  function automatic row_list_t rows_per_group(int count, int per_group);
    row_list_t rows;
    for (int group = 0; group < count; group++) begin
      for (int k = 0; k < per_group; k++) rows.push_back(group * RowsPerGroup + (RowsPerGroup - per_group) + k);
    end
    return rows;
  endfunction

  // Each group present with a random number of rows
  function automatic row_list_t random_rows();
    row_list_t rows;
    for (int row = 0; row < NumRows; row++) begin
      if (random_range(StreamData, 99) < 45) rows.push_back(row);
    end
    if (rows.size() == 0) rows.push_back(0);
    return rows;
  endfunction

  // Present groups of a column and their row counts, in row order
  function automatic void groups_of(input row_list_t rows, output int groups[$], output int counts[$]);
    groups.delete();
    counts.delete();
    foreach (rows[k]) begin
      if (groups.size() > 0 && groups[$] == rows[k] / RowsPerGroup) begin
        counts[$]++;
      end else begin
        groups.push_back(rows[k] / RowsPerGroup);
        counts.push_back(1);
      end
    end
  endfunction

  // Set the data of a column and the rows that the stream must deliver
  task automatic prepare(string name, int bank, row_list_t rows, row_list_t delivered, int salt);
    case_name = name;
    foreach (rows[k]) begin
      row_time[bank][rows[k]] = (rows[k] * 37 + salt * 11) % (1 << TimeWidth);
      row_number[bank][rows[k]] = (rows[k] * 11 + salt) % NumberRange;
    end
    plan_reset();
    streamed_bank = bank;
    for (int s = 0; s < NumStores; s++) begin
      expected_rows[s] = delivered;
      pop_cycles[s].delete();
      done_seen[s] = 1'b0;
      singles[s] = 0;
      doubles[s] = 0;
      bound_failed[s] = 1'b0;
    end
  endtask

  // Write the rows one per cycle, then seal the column in the next cycle. The last word is written two
  // cycles after the seal.
  task automatic write_column(int bank, row_list_t rows, output int seal_at, input bit first_now = 1'b0);
    int groups[$];
    int counts[$];
    groups_of(rows, groups, counts);
    foreach (write_count[s]) write_count[s] = 0;
    foreach (rows[k]) begin
      if (k > 0 || !first_now) @(negedge clk);
      write = 1'b1;
      write_bank = BankWidth'(bank);
      write_row = RowWidth'(rows[k]);
      write_time = TimeWidth'(row_time[bank][rows[k]]);
      write_number = LastFragWidth'(row_number[bank][rows[k]]);
    end
    @(negedge clk);
    write = 1'b0;
    seal = 1'b1;
    seal_at = cycle + 1;
    @(negedge clk);
    seal = 1'b0;
    repeat (3) @(negedge clk);
    foreach (write_count[s]) begin
      if (write_count[s] != groups.size()) begin
        fail($sformatf("%s: store %0d wrote %0d words for %0d present groups", case_name, s,
                       write_count[s], groups.size()));
      end
    end
  endtask

  task automatic start_stream(int bank, bit sealed, output int start_at);
    @(negedge clk);
    stream_bank = BankWidth'(bank);
    stream_start = 1'b1;
    stream_sealed = sealed;
    streaming = 1'b1;
    foreach (done_seen[s]) done_seen[s] = 1'b0;
    start_at = cycle + 1;
    start_cycle = start_at;
  endtask

  // Start the stream before the column is written, and mark it sealed at the seal
  task automatic stream_while_writing(int bank, row_list_t rows, output int seal_at,
                                     output int start_at);
    start_stream(bank, 1'b0, start_at);
    fork
      write_column(bank, rows, seal_at);
      begin
        @(posedge seal);
        stream_sealed = 1'b1;
      end
    join
  endtask

  // Set the data of the bank written beside a stream, apart from the streamed one
  function automatic void set_other_bank(int bank, row_list_t rows, int salt);
    foreach (rows[k]) begin
      row_time[bank][rows[k]] = (rows[k] * 37 + salt * 13) % (1 << TimeWidth);
      row_number[bank][rows[k]] = (rows[k] * 11 + salt + 5) % NumberRange;
    end
  endfunction

  task automatic end_stream(int bank);
    @(negedge clk);
    stream_bank = BankWidth'(bank);
    stream_clear = 1'b1;
    stream_start = 1'b0;
    streaming = 1'b0;
    @(negedge clk);
    stream_clear = 1'b0;
    stream_sealed = 1'b0;
  endtask

  task automatic wait_done();
    int waited = 0;
    while (!(done_seen[0] && done_seen[1]) && waited < CaseTimeout) begin
      @(negedge clk);
      waited++;
    end
    foreach (done_seen[s]) begin
      if (!done_seen[s]) fail($sformatf("%s: store %0d not done after %0d cycles", case_name, s, waited));
    end
  endtask

  // Take every row, then look for one more
  task automatic wait_drained();
    int waited = 0;
    ready = 1'b1;
    while ((expected_rows[0].size() > 0 || expected_rows[1].size() > 0) && waited < CaseTimeout) begin
      @(negedge clk);
      waited++;
    end
    repeat (SettleCycles) @(negedge clk);
    foreach (expected_rows[s]) begin
      if (expected_rows[s].size() > 0) begin
        fail($sformatf("%s: store %0d never delivered %0d rows from row %0d", case_name, s,
                       expected_rows[s].size(), expected_rows[s][0]));
      end
      if (head_valid[s]) fail($sformatf("%s: store %0d still has a row at the head", case_name, s));
    end
  endtask

  // Every row from the given one on follows the row before it in the next cycle
  function automatic void check_intervals(int from);
    for (int s = 0; s < NumStores; s++) begin
      for (int k = from + 1; k < pop_cycles[s].size(); k++) begin
        if (pop_cycles[s][k] - pop_cycles[s][k-1] != 1) begin
          fail($sformatf("%s: store %0d delivers row %0d of the stream %0d cycles after the one before",
                         case_name, s, k, pop_cycles[s][k] - pop_cycles[s][k-1]));
          break;
        end
      end
    end
  endfunction

  function automatic void check_counts(int expected_single, int expected_double);
    for (int s = 0; s < NumStores; s++) begin
      if (singles[s] != expected_single || doubles[s] != expected_double) begin
        fail($sformatf("%s: store %0d counts %0d corrected and %0d double-error words, expected %0d and %0d",
                       case_name, s, singles[s], doubles[s], expected_single, expected_double));
      end
    end
  endfunction

  // The bound covers every row once the column is done
  function automatic void check_bound_at_done();
    for (int s = 0; s < NumStores; s++) begin
      if (int'(bound[s]) != NumRows) begin
        fail($sformatf("%s: store %0d bound %0d after done, expected %0d", case_name, s, bound[s], NumRows));
      end
    end
  endfunction

  function automatic void check_same_delay(string what, int measured[NumStores], inout int reference);
    for (int s = 0; s < NumStores; s++) begin
      if (reference < 0) reference = measured[s];
      if (measured[s] != reference) begin
        fail($sformatf("%s: store %0d %s %0d cycles, %0d in the first such column", case_name, s, what,
                       measured[s], reference));
      end
    end
  endfunction

  // Fixed delays of the read side, which every column of one-row groups must share
  int seal_delay = -1;
  int start_delay = -1;
  int first_row_delay = -1;

  // The stream runs while the column is written, and every row is taken at once
  task automatic stream_while_written(string name, int bank, row_list_t rows, int salt, bit one_row_groups);
    int seal_at;
    int start_at;
    int groups[$];
    int counts[$];
    int measured[NumStores];
    groups_of(rows, groups, counts);
    prepare(name, bank, rows, rows, salt);
    ready = 1'b1;
    stream_while_writing(bank, rows, seal_at, start_at);
    wait_done();
    wait_drained();
    foreach (measured[s]) measured[s] = done_cycle[s] - seal_at - groups.size();
    $display("tb: %s: %0d rows in %0d words of bank %0d, done %0d cycles after the seal", name, rows.size(),
             groups.size(), bank, done_cycle[0] - seal_at);
    if (one_row_groups) begin
      // Every word is read after the seal, one per cycle but for the seal's own write
      check_same_delay("done after the seal less one cycle per word", measured, seal_delay);
      check_intervals(1);
    end
    check_counts(0, 0);
    check_bound_at_done();
    end_stream(bank);
  endtask

  // The column is written and sealed before its stream starts, and every row is taken at once
  task automatic stream_after_seal(string name, int bank, row_list_t rows, int salt, bit one_row_groups);
    int seal_at;
    int start_at;
    int groups[$];
    int counts[$];
    int measured[NumStores];
    groups_of(rows, groups, counts);
    prepare(name, bank, rows, rows, salt);
    ready = 1'b1;
    write_column(bank, rows, seal_at);
    repeat (4) @(negedge clk);
    start_stream(bank, 1'b1, start_at);
    wait_done();
    wait_drained();
    $display("tb: %s: %0d rows in %0d words of bank %0d, first row %0d and done %0d cycles after the start",
             name, rows.size(), groups.size(), bank, pop_cycles[0][0] - start_at, done_cycle[0] - start_at);
    check_intervals(0);
    if (one_row_groups) begin
      foreach (measured[s]) measured[s] = done_cycle[s] - start_at - groups.size();
      check_same_delay("done after the start less one cycle per word", measured, start_delay);
      foreach (measured[s]) measured[s] = pop_cycles[s][0] - start_at;
      check_same_delay("first row after the start", measured, first_row_delay);
    end
    check_counts(0, 0);
    check_bound_at_done();
    end_stream(bank);
  endtask

  // With nothing in flight and no pop, the read side has read every word up to the first one that
  // finds more than RestLimit rows in the queue
  function automatic void check_rest(int groups[$], int counts[$], int pops);
    int words;
    int rows_read;
    int expected_bound;
    bit expected_done;
    words = 0;
    rows_read = 0;
    while (words < counts.size() && rows_read - pops <= RestLimit) begin
      rows_read += counts[words];
      words++;
    end
    expected_done = words == counts.size();
    expected_bound = expected_done ? NumRows : groups[words] * RowsPerGroup;
    for (int s = 0; s < NumStores; s++) begin
      if (done_seen[s] != expected_done) begin
        fail($sformatf("%s: store %0d done %0d after %0d pops, expected %0d with %0d of %0d words read",
                       case_name, s, done_seen[s], pops, expected_done, words, counts.size()));
      end
      if (int'(bound[s]) != expected_bound) begin
        fail($sformatf("%s: store %0d bound %0d after %0d pops, expected %0d with %0d of %0d words read",
                       case_name, s, bound[s], pops, expected_bound, words, counts.size()));
      end
      if (head_valid[s] != (rows_read > pops)) begin
        fail($sformatf("%s: store %0d head valid %0d after %0d pops with %0d rows read", case_name, s,
                       head_valid[s], pops, rows_read));
      end
    end
  endfunction

  // The consumer stalls from the start, takes single rows with pauses, then takes the rest at once
  task automatic stream_stalled(string name, int bank, row_list_t rows, int salt, int max_steps);
    int seal_at;
    int start_at;
    int groups[$];
    int counts[$];
    int resumed;
    int pops;
    groups_of(rows, groups, counts);
    prepare(name, bank, rows, rows, salt);
    ready = 1'b0;
    write_column(bank, rows, seal_at);
    start_stream(bank, 1'b1, start_at);
    pops = 0;
    forever begin
      repeat (SettleCycles) @(negedge clk);
      check_rest(groups, counts, pops);
      if (done_seen[0] || pops >= max_steps || pops >= rows.size()) break;
      ready = 1'b1;
      @(negedge clk);
      ready = 1'b0;
      pops++;
      if (pop_cycles[0].size() != pops) fail($sformatf("%s: %0d rows taken, %0d meant", name, pop_cycles[0].size(), pops));
    end
    resumed = pops;
    $display("tb: %s: %0d rows in %0d words of bank %0d, %0d single pops, done %0d", name, rows.size(),
             groups.size(), bank, pops, done_seen[0]);
    wait_drained();
    wait_done();
    check_intervals(resumed);
    check_counts(0, 0);
    check_bound_at_done();
    end_stream(bank);
  endtask

  // A consumer that takes rows on random cycles
  task automatic stream_random_ready(string name, int bank, row_list_t rows, int salt);
    int seal_at;
    int start_at;
    bit running;
    prepare(name, bank, rows, rows, salt);
    ready = 1'b0;
    running = 1'b1;
    fork
      begin
        stream_while_writing(bank, rows, seal_at, start_at);
        wait_done();
        running = 1'b0;
      end
      while (running) begin
        @(negedge clk);
        if (running) ready = random_range(StreamReady, 99) < 60;
      end
    join
    wait_drained();
    $display("tb: %s: %0d rows of bank %0d with a random consumer", name, rows.size(), bank);
    check_counts(0, 0);
    check_bound_at_done();
    end_stream(bank);
  endtask

  // Rows of one bank stream while the bank of the crossing two slots later is written with full
  // groups, one row per cycle
  task automatic stream_beside_writes(string name, int bank, int salt);
    int seal_at;
    int other_seal_at;
    int start_at;
    int groups[$];
    int counts[$];
    int span;
    int other;
    row_list_t rows;
    row_list_t other_rows;
    other = (bank + 2) % NumBanks;
    rows = one_row_groups(NumGroups, 1);
    other_rows = full_groups(NumGroups);
    prepare(name, bank, rows, rows, salt);
    ready = 1'b1;
    write_column(bank, rows, seal_at);
    set_other_bank(other, other_rows, salt);
    fork
      write_column(other, other_rows, other_seal_at);
      begin
        repeat (16) @(negedge clk);
        start_stream(bank, 1'b1, start_at);
        wait_done();
      end
    join
    wait_drained();
    // A write every fourth cycle leaves three reads, so 63 words after the first take 21 writes more
    for (int s = 0; s < NumStores; s++) begin
      span = pop_cycles[s][$] - pop_cycles[s][0];
      if (span != (NumGroups - 1) + (NumGroups - 1) / 3) begin
        fail($sformatf("%s: store %0d delivers its %0d rows over %0d cycles beside the writes, expected %0d",
                       name, s, rows.size(), span, (NumGroups - 1) + (NumGroups - 1) / 3));
      end
    end
    $display("tb: %s: %0d rows of bank %0d over %0d cycles beside the writes of bank %0d", name, rows.size(),
             bank, pop_cycles[0][$] - pop_cycles[0][0], other);
    check_counts(0, 0);
    end_stream(bank);

    // The other bank then streams its full groups at one row per cycle
    prepare({name, "_other_bank"}, other, other_rows, other_rows, salt);
    set_other_bank(other, other_rows, salt);
    start_stream(other, 1'b1, start_at);
    wait_done();
    wait_drained();
    check_intervals(0);
    check_counts(0, 0);
    end_stream(other);
  endtask

  // Errors planted by word write index: the rows before the first double error are delivered and
  // the singles before it counted, and nothing from that word on
  task automatic stream_errors(string name, int bank, row_list_t rows, int salt, int plan[int], bit stalled,
                               bit while_written);
    int seal_at;
    int start_at;
    int groups[$];
    int counts[$];
    int first_double;
    int expected_single;
    int expected_double;
    row_list_t delivered;
    groups_of(rows, groups, counts);
    first_double = groups.size();
    foreach (plan[index]) if (plan[index] > 1 && index < first_double) first_double = index;
    expected_single = 0;
    foreach (plan[index]) if (plan[index] == 1 && index < first_double) expected_single++;
    expected_double = (first_double < groups.size()) ? 1 : 0;
    foreach (rows[k]) if (rows[k] / RowsPerGroup < (first_double < groups.size() ? groups[first_double] : NumGroups))
      delivered.push_back(rows[k]);
    prepare(name, bank, rows, delivered, salt);
    error_plan = plan;
    ready = !stalled;
    if (while_written) begin
      stream_while_writing(bank, rows, seal_at, start_at);
    end else begin
      write_column(bank, rows, seal_at);
      start_stream(bank, 1'b1, start_at);
    end
    if (stalled) begin
      // The read side must stop and report done with its queue still held
      repeat (SettleCycles) @(negedge clk);
      foreach (done_seen[s]) begin
        if (!done_seen[s]) fail($sformatf("%s: store %0d not done with the consumer stalled", name, s));
      end
    end
    wait_done();
    wait_drained();
    foreach (planted[s]) begin
      if (planted[s] != plan.size()) fail($sformatf("%s: %0d of %0d errors planted in store %0d", name,
                                                    planted[s], plan.size(), s));
    end
    $display("tb: %s: %0d of %0d rows delivered from bank %0d, %0d corrected and %0d double counted, done %0d cycles after the seal",
             name, delivered.size(), rows.size(), bank, singles[0], doubles[0], done_cycle[0] - seal_at);
    check_counts(expected_single, expected_double);
    check_bound_at_done();
    end_stream(bank);
  endtask

  // A reset under traffic leaves the store idle, and a column written from the first cycle after it
  // streams alone
  task automatic reset_mid_stream(string name, int salt);
    int seal_at;
    int start_at;
    row_list_t rows;
    row_list_t new_rows;
    rows = one_row_groups(NumGroups, 1);
    new_rows = rows_per_group(NumGroups / 2, 2);
    prepare(name, 0, rows, rows, salt);
    ready = 1'b1;
    write_column(0, rows, seal_at);
    start_stream(0, 1'b1, start_at);
    while (pop_cycles[0].size() < 20) @(negedge clk);
    watching = 1'b0;
    rst_n = 1'b0;
    stream_start = 1'b0;
    stream_sealed = 1'b0;
    streaming = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (head_valid != '0 || done != '0) fail($sformatf("%s: head valid %b and done %b in reset", name,
                                                         head_valid, done));
    end
    prepare({name, "_after"}, 1, new_rows, new_rows, salt);

    // Release the reset with the first row on the pins
    @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    fork
      write_column(1, new_rows, seal_at, 1'b1);
      end_stream(0);
    join
    start_stream(1, 1'b1, start_at);
    wait_done();
    wait_drained();
    $display("tb: %s: reset after 20 rows of bank 0, then %0d rows of bank 1 from the first cycle after it", name,
             new_rows.size());
    check_intervals(0);
    check_counts(0, 0);
    check_bound_at_done();
    end_stream(1);
  endtask

  initial begin
    int plan[int];
    row_list_t rows;

    // A reset starts with a falling edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    // The scan clears each bank's present rows when it ends
    for (int bank = 0; bank < NumBanks; bank++) end_stream(bank);
    watching = 1'b1;

    // Dense columns with the stream running while they are written
    stream_while_written("one_row_every_group_while_written", 0, one_row_groups(NumGroups, 1), 1, 1'b1);
    stream_while_written("one_row_every_group_while_written_bank1", 1, one_row_groups(NumGroups, 1), 2, 1'b1);
    stream_while_written("one_row_every_other_group_while_written", 1, one_row_groups(NumGroups / 2, 2), 3, 1'b1);
    stream_while_written("one_row_every_fourth_group_while_written", 0, one_row_groups(NumGroups / 4, 4), 4,
                         1'b1);
    stream_while_written("full_groups_while_written", 0, full_groups(NumGroups), 5, 1'b0);
    stream_while_written("full_groups_while_written_bank1", 1, full_groups(NumGroups), 6, 1'b0);

    // Sealed columns streamed from the start
    stream_after_seal("one_row_every_group", 1, one_row_groups(NumGroups, 1), 7, 1'b1);
    stream_after_seal("one_row_every_group_bank0", 0, one_row_groups(NumGroups, 1), 8, 1'b1);
    stream_after_seal("one_row_every_other_group", 0, one_row_groups(NumGroups / 2, 2), 9, 1'b1);
    stream_after_seal("one_row_every_other_group_bank1", 1, one_row_groups(NumGroups / 2, 2), 10, 1'b1);
    stream_after_seal("one_row_in_40_groups", 1, one_row_groups(40, 1), 11, 1'b1);
    stream_after_seal("two_rows_every_group", 0, rows_per_group(NumGroups, 2), 12, 1'b0);
    stream_after_seal("three_rows_every_group", 1, rows_per_group(NumGroups, 3), 13, 1'b0);
    stream_after_seal("full_groups", 0, full_groups(NumGroups), 14, 1'b0);
    stream_after_seal("full_groups_bank1", 1, full_groups(NumGroups), 15, 1'b0);
    stream_after_seal("one_row_every_group_bank2", 2, one_row_groups(NumGroups, 1), 60, 1'b1);
    stream_after_seal("full_groups_bank3", 3, full_groups(NumGroups), 61, 1'b0);

    // Stalled consumers
    stream_stalled("one_row_stalled", 0, one_row_groups(NumGroups, 1), 16, 6);
    stream_stalled("one_row_stalled_bank1", 1, one_row_groups(NumGroups, 1), 17, 6);
    stream_stalled("full_groups_stalled", 1, full_groups(NumGroups), 18, 10);
    stream_stalled("full_groups_stalled_bank0", 0, full_groups(NumGroups), 19, 10);
    stream_stalled("twenty_nine_one_row_groups_stalled", 0, one_row_groups(RestLimit + 1, 1), 20, 4);
    stream_stalled("thirty_one_row_groups_stalled", 1, one_row_groups(RestLimit + 2, 1), 21, 4);
    stream_stalled("eight_full_groups_stalled", 1, full_groups(RestLimit / RowsPerGroup + 1), 22, 8);
    stream_stalled("nine_full_groups_stalled", 0, full_groups(RestLimit / RowsPerGroup + 2), 23, 8);
    stream_stalled("two_rows_stalled", 1, rows_per_group(NumGroups, 2), 24, 8);
    stream_stalled("random_rows_stalled", 0, random_rows(), 25, 12);

    // The bank of the crossing two slots later is written meanwhile
    stream_beside_writes("one_row_beside_writes", 0, 26);
    stream_beside_writes("one_row_beside_writes_bank1", 1, 27);
    stream_beside_writes("one_row_beside_writes_bank2", 2, 62);
    stream_beside_writes("one_row_beside_writes_bank3", 3, 63);

    // Random columns and consumers
    for (int k = 0; k < 4; k++) stream_random_ready($sformatf("random_consumer_%0d", k), k % NumBanks,
                                                    random_rows(), 28 + k);

    // Single errors are corrected and counted once per word
    plan.delete();
    plan[3] = 1;
    plan[10] = 1;
    plan[40] = 1;
    stream_errors("single_errors", 1, one_row_groups(NumGroups, 1), 40, plan, 1'b0, 1'b0);

    // A double error drops its rows and every later row, and later errors go uncounted
    plan.delete();
    plan[5] = 1;
    plan[9] = 2;
    plan[10] = 1;
    plan[11] = 1;
    plan[12] = 1;
    plan[13] = 2;
    stream_errors("double_full_groups", 0, full_groups(NumGroups), 41, plan, 1'b0, 1'b0);

    // The words in flight behind a double error in a dense stream
    plan.delete();
    plan[2] = 1;
    plan[20] = 2;
    plan[21] = 1;
    plan[22] = 1;
    plan[23] = 1;
    plan[25] = 2;
    stream_errors("double_in_dense_stream", 1, one_row_groups(NumGroups, 1), 42, plan, 1'b0, 1'b0);

    plan.delete();
    plan[0] = 2;
    plan[1] = 1;
    plan[2] = 1;
    stream_errors("double_in_first_word", 0, full_groups(NumGroups), 43, plan, 1'b0, 1'b0);

    plan.delete();
    plan[30] = 1;
    plan[NumGroups-1] = 2;
    stream_errors("double_in_last_word", 1, one_row_groups(NumGroups, 1), 44, plan, 1'b0, 1'b0);

    // With the consumer stalled, the column is done once the words in flight have drained
    plan.delete();
    plan[1] = 1;
    plan[2] = 2;
    plan[3] = 1;
    stream_errors("double_stalled", 0, full_groups(NumGroups), 45, plan, 1'b1, 1'b0);

    plan.delete();
    plan[4] = 2;
    plan[5] = 1;
    stream_errors("double_stalled_one_row", 1, one_row_groups(NumGroups, 1), 46, plan, 1'b1, 1'b0);

    // A double error found while the column is still written
    plan.delete();
    plan[0] = 1;
    plan[3] = 2;
    plan[8] = 1;
    stream_errors("double_while_written", 1, full_groups(NumGroups), 47, plan, 1'b0, 1'b1);

    // Reset in the middle of a stream
    reset_mid_stream("reset_mid_stream", 51);
    stream_after_seal("one_row_after_reset", 0, one_row_groups(NumGroups, 1), 52, 1'b1);

    // Clean columns in both banks after the errors
    stream_after_seal("one_row_after_errors", 0, one_row_groups(NumGroups, 1), 48, 1'b1);
    stream_after_seal("one_row_after_errors_bank1", 1, one_row_groups(NumGroups, 1), 49, 1'b1);
    stream_while_written("full_groups_after_errors", 1, full_groups(NumGroups), 50, 1'b0);

    $display("tb: read side delays: done %0d cycles after the seal and %0d after the start past one per word, first row %0d after the start",
             seal_delay, start_delay, first_row_delay);
    finish_test(errors);
  end

  initial begin
    #5ms;
    time_out();
  end

endmodule
