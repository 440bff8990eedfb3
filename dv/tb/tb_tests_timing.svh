// Request timing, histogram read and I2C rate cases, included in module tb

  // Pin events seen at falling clock edges, so that all of them share one time base
  bit     pin_record = 1'b0;
  logic   pin_scl_last = 1'b1;
  longint scl_rise_cycles[$];
  longint start_cmd_cycles[$];
  longint lane0_hit_cycles[$];

  always @(negedge clk) begin
    if (pin_record) begin
      if (scl === 1'b1 && pin_scl_last === 1'b0) scl_rise_cycles.push_back(cycle);
      if (fast_cmd[7:5] == FcmdStart && ^fast_cmd == 1'b0) start_cmd_cycles.push_back(cycle);
      if (hit_valid[0][0] === 1'b1) lane0_hit_cycles.push_back(cycle);
    end
    pin_scl_last = scl;
  end

  task automatic pins_clear();
    scl_rise_cycles.delete();
    start_cmd_cycles.delete();
    lane0_hit_cycles.delete();
    pin_record = 1'b1;
  endtask

  // Write one register and give the cycle of the SCL rise of the last data bit
  task automatic write_last_bit(input int addr, input int data, output longint last_bit);
    int first;
    first = scl_rise_cycles.size();
    i2c.reg_write(addr, data);
    if (scl_rise_cycles.size() < first + WriteLastBitRise) begin
      fail($sformatf("write to 0x%04h gave %0d SCL rises, expected %0d", addr,
                     scl_rise_cycles.size() - first, WriteLastBitRise));
      last_bit = cycle;
    end else begin
      last_bit = scl_rise_cycles[first+WriteLastBitRise-1];
    end
  endtask

  // Watchdog enabled between two crossing starts

  localparam int WdLimit = 960 + 16;
  // Cycles allowed from the last data bit on SCL to the write taking effect
  localparam int WriteLatencyMax = 24;
  localparam int WdStreamWords = 240;
  localparam int WdStreamLead = 100;

  // One word per cycle on layer 0 bus 0 in column-then-row order
  function automatic int lane0_stream(input int words);
    int handle;
    handle = hm_xing_new();
    for (int index = 0; index < words; index++) push_hit(handle, 0, index, index / 200, index % 200, 40, 5);
    return handle;
  endfunction

  task automatic wait_trailers(input int count, input string label);
    int waited;
    waited = 0;
    while (seen_trailers.size() < count && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (seen_trailers.size() < count) fail($sformatf("%s: %0d stub frames seen, expected %0d", label,
                                                     seen_trailers.size(), count));
  endtask

  // The watchdog count stays zero while the watchdog is disabled, so an enable written between two starts
  // inserts a start WD_PERIOD + WD_TOLERANCE + 1 cycles after the write. The first enable comes later than
  // that after the previous start and the second one earlier, so a count from the previous start would
  // insert at once or too early.
  task automatic test_watchdog_enable_between();
    int       handle;
    int       frames_before;
    int       received;
    int       watchdog_count;
    int       lead;
    int       delay;
    longint   previous_start;
    longint   last_bit;
    longint   inserted;
    longint   predicted;
    xing_opts_t opts;

    bring_up();
    trailers_keep(1'b1);
    pins_clear();

    $display("tb: enable written %0d or more cycles after the previous start", WdLimit + 100);
    hits.run_crossing(gen_crossing(30, 5, 5, 2, 50), xing_defaults(640));
    previous_start = start_cmd_cycles[$];
    sb.drain();
    frames_before = seen_trailers.size();
    monitor.enable = 1'b0;
    while (cycle < previous_start + 1200) @(posedge clk);
    write_last_bit(RegControl, 3, last_bit);
    $display("tb: enable's last data bit %0d cycles after the previous start", last_bit - previous_start);

    // Hits one per cycle around the expected insertion give its cycle through the received count
    while (cycle < last_bit + WdLimit - WdStreamLead - 2) @(posedge clk);
    opts = xing_defaults(WdStreamWords + 60);
    opts.send_start = 1'b0;
    opts.model = 1'b0;
    opts.follows = 1'b0;
    opts.resync_at = WdStreamWords + 30;
    lane0_hit_cycles.delete();
    handle = lane0_stream(WdStreamWords);
    hits.run_crossing(handle, opts);
    hm_xing_discard(handle, 0);
    set_control(1'b1, 1'b0);
    hm_fcmd_resync();
    wait_trailers(frames_before + 1, "inserted crossing");
    repeat (100) @(posedge clk);
    if (seen_trailers.size() != frames_before + 1) begin
      fail($sformatf("%0d stub frames after the enable, expected 1", seen_trailers.size() - frames_before));
    end
    received = seen_trailers[frames_before].field[8];
    if (received < 1 || received > WdStreamWords || lane0_hit_cycles.size() != WdStreamWords) begin
      fail($sformatf("inserted crossing received %0d of %0d words", received, lane0_hit_cycles.size()));
      inserted = last_bit;
    end else begin
      inserted = lane0_hit_cycles[WdStreamWords-received];
    end
    lead = int'(inserted - last_bit);
    $display("tb: start inserted %0d cycles after the enable's last data bit, %0d after the previous start",
             lead, inserted - previous_start);
    if (lead < WdLimit + 1 || lead > WdLimit + 1 + WriteLatencyMax) begin
      fail($sformatf("start inserted %0d cycles after the enable's last data bit, expected %0d to %0d", lead,
                     WdLimit + 1, WdLimit + 1 + WriteLatencyMax));
    end
    monitor.enable = 1'b1;

    // Second enable less than the limit after a real start, with the model following the inserted crossing
    $display("tb: enable written about 700 cycles after the previous start");
    opts = xing_defaults(640);
    opts.follows = 1'b0;
    fork
      write_last_bit(RegControl, 3, last_bit);
      begin
        repeat (1100 - 700) @(posedge clk);
        hits.run_crossing(gen_crossing(30, 5, 5, 2, 50), opts);
      end
    join
    previous_start = start_cmd_cycles[$];
    delay = int'(last_bit - previous_start);
    $display("tb: enable's last data bit %0d cycles after the previous start", delay);
    if (delay < 400 || delay > WdLimit - 100) fail("the second enable is not placed between the starts");
    predicted = last_bit + lead;
    $display("tb: inserted start expected at cycle %0d, %0d cycles after the previous start", predicted,
             predicted - previous_start);

    // Start the driven crossing so that its first cycle is the inserted start
    handle = hm_xing_new();
    for (int offset = 0; offset < 4; offset++) push_hit(handle, 0, offset, 1, 3 + offset, 30, 5);
    for (int region = 1; region < 8; region++) push_pair(handle, 10 + region, 64 * region + 20, 40 * region);
    opts = xing_defaults(700);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    opts.follows = 1'b0;
    opts.resync_at = 400;
    while (cycle < predicted - 2) @(posedge clk);
    lane0_hit_cycles.delete();
    hits.run_crossing(handle, opts);
    if (lane0_hit_cycles.size() == 0 || lane0_hit_cycles[0] != predicted) begin
      fail($sformatf("the driven crossing began at cycle %0d, not at the expected insertion %0d",
                     lane0_hit_cycles.size() > 0 ? lane0_hit_cycles[0] : -1, predicted));
    end
    set_control(1'b1, 1'b0);
    sb.drain();

    i2c.reg_read(RegCntWatchdog, watchdog_count);
    if (watchdog_count != 2) fail($sformatf("CNT_WATCHDOG reads %0d, expected 2", watchdog_count));
    $display("tb: CNT_WATCHDOG = %0d", watchdog_count);
    run_random(2);
    sb.drain();
    trailers_keep(1'b0);
  endtask

  // Histogram read while a crossing is counted

  localparam int HistSampleEarly = 50;
  // Cycles between the samples of two words of one read transfer
  localparam int HistWordCycles = 432;

  typedef struct {
    int col;
    int first;
    int last;
    int step;
  } hist_run_t;

  // Words of one column of layer 0 from one offset to another, rows rising
  function automatic int hist_run_words(input int handle, input hist_run_t run);
    int row;
    int count;
    row = 1;
    count = 0;
    for (int offset = run.first; offset <= run.last; offset += run.step) begin
      push_hit(handle, 0, offset, run.col, row, 60, 5);
      row++;
      count++;
    end
    return count;
  endfunction

  // Read two bins so that the first is sampled HistSampleEarly cycles after the crossing starts, and
  // compare each with the bin before the crossing plus the words that the specification says are added
  task automatic hist_read_during(input string label, input int first_bin, input hist_run_t runs[$],
                                  input bit added[2]);
    int     handle;
    int     words[$];
    int     counts[int];
    int     prior[2];
    int     sample_offset;
    bit     acked;
    longint started;

    i2c.reg_write(RegHistAddr, first_bin);
    handle = hm_xing_new();
    foreach (runs[index]) counts[runs[index].col] = hist_run_words(handle, runs[index]);
    for (int index = 0; index < 2; index++) prior[index] = hm_hist_bin(first_bin + index);
    fork
      begin
        i2c.read(RegHistData, 2, words, acked);
        if (!acked || words.size() != 2) fail($sformatf("%s: histogram read not acknowledged", label));
        void'(hm_hist_data_read());
        void'(hm_hist_data_read());
      end
      begin
        hits.idle_cycles(read_lead - HistSampleEarly - 2);
        started = cycle + 2;
        hits.run_crossing(handle, xing_defaults(640));
      end
    join
    sample_offset = int'(i2c.data_cycle - started);
    $display("tb: %s: first bin sampled %0d cycles after the crossing start, second %0d", label,
             sample_offset, sample_offset + HistWordCycles);
    if (sample_offset < HistSampleEarly - 8 || sample_offset > HistSampleEarly + 8) begin
      fail($sformatf("%s: read sampled %0d cycles after the start, expected about %0d", label, sample_offset,
                     HistSampleEarly));
    end
    for (int index = 0; index < 2 && index < words.size(); index++) begin
      int col;
      int expected;
      col = first_bin + index;
      expected = prior[index] + (added[index] && counts.exists(col) ? counts[col] : 0);
      if (words[index] != expected) begin
        fail($sformatf("%s: bin %0d reads %0d, expected %0d (%0d before the crossing, its %0d words %s)",
                       label, col, words[index], expected, prior[index], counts.exists(col) ? counts[col] : 0,
                       added[index] ? "added" : "not yet added"));
      end else begin
        $display("tb: %s: bin %0d = %0d, its words %s", label, col, words[index],
                 added[index] ? "added" : "not yet added");
      end
    end
    hist_settle();
  endtask

  task automatic test_hist_read_counting();
    hist_run_t runs[$];

    options_to_model();
    bring_up();
    measure_read_lead();
    i2c.reg_write(RegHistControl, HistControlEnable);
    hits.run_crossing(hist_column_crossing(0), xing_defaults(640));
    runs = '{'{63, 0, 0, 1}, '{64, 2, 2, 1}, '{126, 4, 4, 1}, '{127, 6, 6, 1}};
    hits.run_crossing(light_crossing(), xing_defaults(640));
    begin
      int handle;
      handle = hm_xing_new();
      foreach (runs[index]) void'(hist_run_words(handle, runs[index]));
      hits.run_crossing(handle, xing_defaults(640));
    end
    hist_settle();

    // Bus 0 still receives column 63 at the first sample; bus 1 has left column 64 before the second
    runs = '{'{62, 2, 10, 4}, '{63, 20, 300, 7}, '{64, 3, 200, 9}, '{65, 260, 420, 8}};
    hist_read_during("across buses", 63, runs, '{1'b0, 1'b1});

    // Bus 1 has left column 126 before the first sample and still receives column 127 at the second
    runs = '{'{126, 2, 14, 3}, '{127, 20, 500, 10}};
    hist_read_during("one bus", 126, runs, '{1'b1, 1'b0});

    hist_freeze();
    hist_read_bins(62, 4, "after the counted crossings, columns 62 to 65");
    hist_read_bins(126, 2, "after the counted crossings, columns 126 and 127");
    sb.check_reject_counters();
  endtask

  // Spy and histogram writes near a crossing start

  typedef enum int {
    MeetSpyEnable,
    MeetSpySelect,
    MeetSpyRatio,
    MeetHistEnable,
    MeetHistCrossings
  } meet_kind_e;

  typedef struct {
    meet_kind_e kind;
    int         number;
    int         offset;
    int         old_value;
    int         new_value;
    int         count_before;
    int         count_after;
  } meet_trial_t;

  localparam int MeetOffsetLast = 24;
  localparam int MeetSpyLayer = 0;
  localparam int MeetSpyRatioHigh = 15;

  meet_trial_t meet_trials[$];
  int          meet_number;
  // Spied bus of each crossing's segments, -1 for none, and stub frames per crossing number
  int          spy_bus_seen[int];
  int          stub_frames_seen[int];
  bit          meet_watch = 1'b0;

  task automatic watch_meet_headers();
    while (meet_watch) begin
      @(negedge clk);
      if (rst_n !== 1'b1 || out_ctrl !== 1'b1 || out_data[31:28] != 4'h1) continue;
      if (out_data[27:24] == 4'h0) begin
        int number;
        number = int'(out_data[15:0]);
        stub_frames_seen[number] = stub_frames_seen.exists(number) ? stub_frames_seen[number] + 1 : 1;
      end else if (out_data[27:24] == 4'h1) begin
        int number;
        int bus;
        number = int'(out_data[15:0]);
        bus = int'(out_data[22:19]);
        if (spy_bus_seen.exists(number) && spy_bus_seen[number] != bus) begin
          fail($sformatf("crossing %0d has spy segments of buses %0d and %0d", number, spy_bus_seen[number], bus));
        end
        spy_bus_seen[number] = bus;
      end
    end
  endtask

  // Two words on every bus, so that any spied bus has a capture and every layer has hits
  function automatic int meet_crossing();
    int handle;
    handle = hm_xing_new();
    for (int lane = 0; lane < 16; lane++) begin
      for (int index = 0; index < 2; index++) begin
        push_hit(handle, lane / 8, 10 + 10 * index, (lane % 8) * 64 + 5 + index, 30, 50, 5);
      end
    end
    return handle;
  endfunction

  // Drive the next crossing, which the model does not follow
  task automatic meet_run(input int cycles);
    int handle;
    xing_opts_t opts;
    opts = xing_defaults(cycles);
    opts.model = 1'b0;
    opts.follows = 1'b0;
    opts.payload = meet_number & 15;
    handle = meet_crossing();
    hits.run_crossing(handle, opts);
    hm_xing_discard(handle, 0);
    meet_number++;
  endtask

  // Write the register and start a crossing the given number of cycles after the write's last data bit
  task automatic meet_trial(input meet_kind_e kind, input int addr, input int old_value, input int new_value,
                            input int delay);
    meet_trial_t trial;
    longint last_bit;
    int rise_target;
    trial.kind = kind;
    trial.number = meet_number;
    trial.old_value = old_value;
    trial.new_value = new_value;
    trial.count_before = -1;
    trial.count_after = -1;
    if (kind == MeetHistEnable || kind == MeetHistCrossings) i2c.reg_read(RegHistCount, trial.count_before);
    next_start_cycle = -1;
    start_cmd_cycles.delete();
    rise_target = scl_rise_cycles.size() + WriteLastBitRise;
    fork
      write_last_bit(addr, new_value, last_bit);
      begin
        while (scl_rise_cycles.size() < rise_target) @(posedge clk);
        repeat (delay) @(posedge clk);
        meet_run(640);
      end
    join
    if (start_cmd_cycles.size() != 1) begin
      fail($sformatf("%0d crossing starts seen in a trial, expected 1", start_cmd_cycles.size()));
      trial.offset = 0;
    end else begin
      trial.offset = int'(start_cmd_cycles[0] - last_bit);
    end
    if (kind == MeetHistEnable || kind == MeetHistCrossings) i2c.reg_read(RegHistCount, trial.count_after);
    meet_trials.push_back(trial);
  endtask

  // 1 when the trial's crossing used the new value, 0 when it used the old one, -1 when neither fits
  function automatic int meet_outcome(input meet_trial_t trial);
    bit sampled;
    bit counted;
    sampled = spy_bus_seen.exists(trial.number);
    counted = trial.count_after == trial.count_before + 1;
    case (trial.kind)
      MeetSpyEnable: return sampled == trial.new_value[0] ? 1 : 0;
      MeetSpySelect: begin
        if (!sampled) return -1;
        if (spy_bus_seen[trial.number] == trial.new_value) return 1;
        return spy_bus_seen[trial.number] == trial.old_value ? 0 : -1;
      end
      MeetSpyRatio: return sampled == (trial.new_value == 0) ? 1 : 0;
      MeetHistEnable: begin
        if (trial.count_after != trial.count_before && !counted) return -1;
        return counted == trial.new_value[0] ? 1 : 0;
      end
      default: begin
        if (trial.count_after != trial.count_before && !counted) return -1;
        return counted == (trial.new_value == 0) ? 1 : 0;
      end
    endcase
  endfunction

  // The write's own cycle lies an unknown but fixed number of cycles after its last data bit. A start
  // d cycles before the write uses the new value, a start in the cycle of the write or four or more cycles
  // before it the old one, and a start one to three cycles before it either.
  function automatic bit meet_fits(input int write_delay, input meet_kind_e kind, input bit all_kinds,
                                   input bit start_cycle_free = 1'b0);
    foreach (meet_trials[index]) begin
      int distance;
      int outcome;
      if (!all_kinds && meet_trials[index].kind != kind) continue;
      distance = write_delay - meet_trials[index].offset;
      outcome = meet_outcome(meet_trials[index]);
      if (outcome < 0) return 1'b0;
      if (distance < 0 && outcome != 1) return 1'b0;
      if (((distance == 0 && !start_cycle_free) || distance >= 4) && outcome != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic meet_sweep(input meet_kind_e kind, input string name, input int addr, input int values[2]);
    int current;
    current = values[0];
    i2c.reg_write(addr, current);
    meet_run(640);
    $display("tb: %s: %0d writes, each followed by a crossing start a cycle later than the last", name,
             MeetOffsetLast + 1);
    for (int delay = 0; delay <= MeetOffsetLast; delay++) begin
      int next_value;
      next_value = current == values[0] ? values[1] : values[0];
      meet_trial(kind, addr, current, next_value, delay);
      current = next_value;
    end
  endtask

  task automatic test_spy_hist_write_at_start();
    int fits[$];
    int skipped;
    bit covered;
    string line;
    meet_kind_e kinds[5] = '{MeetSpyEnable, MeetSpySelect, MeetSpyRatio, MeetHistEnable, MeetHistCrossings};
    string names[5] = '{"SPY_CONTROL.enable", "SPY_SELECT", "SPY_RATIO", "HIST_CONTROL.enable", "HIST_CROSSINGS"};

    bring_up();
    monitor.enable = 1'b0;
    meet_number = 0;
    meet_trials.delete();
    spy_bus_seen.delete();
    stub_frames_seen.delete();
    meet_watch = 1'b1;
    fork
      watch_meet_headers();
    join_none
    pins_clear();

    spy_setup(1'b0, MeetSpyLayer, 2, 0);
    meet_sweep(MeetSpyEnable, names[0], RegSpyControl, '{0, 1});
    i2c.reg_write(RegSpyControl, 1);
    meet_sweep(MeetSpySelect, names[1], RegSpySelect, '{(MeetSpyLayer << 3) | 3, (1 << 3) | 6});
    i2c.reg_write(RegSpySelect, 2);
    meet_sweep(MeetSpyRatio, names[2], RegSpyRatio, '{0, MeetSpyRatioHigh});
    i2c.reg_write(RegSpyRatio, 0);
    i2c.reg_write(RegSpyControl, 0);
    meet_sweep(MeetHistEnable, names[3], RegHistControl, '{0, HistControlEnable});
    i2c.reg_write(RegHistControl, HistControlEnable);
    meet_sweep(MeetHistCrossings, names[4], RegHistCrossings, '{0, 1});
    i2c.reg_write(RegHistCrossings, 0);
    repeat (3000) @(posedge clk);
    meet_watch = 1'b0;

    // Each crossing gives one stub frame, and no sampled crossing was skipped
    for (int number = 0; number < meet_number; number++) begin
      if (!stub_frames_seen.exists(number) || stub_frames_seen[number] != 1) begin
        fail($sformatf("crossing %0d has %0d stub frames, expected 1", number,
                       stub_frames_seen.exists(number) ? stub_frames_seen[number] : 0));
      end
    end
    i2c.reg_read(RegCntSpy + 1, skipped);
    if (skipped != 0) fail($sformatf("CNT_SPY_SKIPPED reads %0d, expected 0", skipped));

    // Print every trial, then look for one write delay that fits them all
    foreach (meet_trials[index]) begin
      $display("tb: %s %0d -> %0d, start %0d cycles after the last data bit: crossing %0d uses the %s value",
               names[int'(meet_trials[index].kind)], meet_trials[index].old_value, meet_trials[index].new_value,
               meet_trials[index].offset, meet_trials[index].number,
               meet_outcome(meet_trials[index]) == 1 ? "new" :
               meet_outcome(meet_trials[index]) == 0 ? "old" : "wrong");
    end
    for (int write_delay = -4; write_delay <= MeetOffsetLast + 8; write_delay++) begin
      if (meet_fits(write_delay, MeetSpyEnable, 1'b1, 1'b1)) fits.push_back(write_delay);
    end
    if (fits.size() == 0) begin
      fail("no write cycle fits the outcomes of all five registers");
      line = "";
      for (int write_delay = -4; write_delay <= MeetOffsetLast + 8; write_delay++) begin
        if (meet_fits(write_delay, MeetSpyEnable, 1'b1, 1'b1)) line = {line, $sformatf(" %0d", write_delay)};
      end
      $display("tb: if a write in the cycle of the start could also apply to that crossing, these delays would fit:%s",
               line == "" ? " none" : line);
      foreach (kinds[index]) begin
        line = "";
        for (int write_delay = -4; write_delay <= MeetOffsetLast + 8; write_delay++) begin
          if (meet_fits(write_delay, kinds[index], 1'b0)) line = {line, $sformatf(" %0d", write_delay)};
        end
        $display("tb: %s alone fits write delays:%s", names[index], line == "" ? " none" : line);
      end
    end else begin
      line = "";
      foreach (fits[index]) line = {line, $sformatf(" %0d", fits[index])};
      $display("tb: write delays after the last data bit that fit every trial:%s", line);
      // The sweep must reach both sides of the write for some fitting delay, or the check means nothing
      covered = 1'b0;
      foreach (fits[index]) begin
        bit both;
        both = 1'b1;
        foreach (kinds[kind]) begin
          bit early;
          bit late;
          early = 1'b0;
          late = 1'b0;
          foreach (meet_trials[trial]) begin
            if (meet_trials[trial].kind != kinds[kind]) continue;
            if (fits[index] - meet_trials[trial].offset >= 4) early = 1'b1;
            if (fits[index] - meet_trials[trial].offset < 0) late = 1'b1;
          end
          if (!early || !late) both = 1'b0;
        end
        if (both) covered = 1'b1;
      end
      if (!covered) fail("the trials do not reach both sides of the write for every register");
    end
    monitor.enable = 1'b1;
  endtask

  // I2C at 1 MHz

  localparam int FastPlusHalf = 48;

  task automatic test_i2c_fast_plus();
    int   words[$];
    int   edges[$];
    bit   acked;

    i2c.half = FastPlusHalf;
    $display("tb: SCL half period %0d cycles", i2c.half);
    bring_up();
    edges = {0, 30, 60, 90, 120};

    $display("tb: register writes and readback");
    register_write_check(RegToaWindow, 6, "TOA_WINDOW");
    register_write_check(RegWdGuard, 40, "WD_GUARD");
    register_write_check(RegRegionOffset0 + 5, 'h1D, "REGION_OFFSET5");
    register_write_check(RegStubLimit, 500, "STUB_LIMIT");
    burst_write(RegRtEdge0, edges);
    i2c.read(RegRtEdge0, 5, words, acked);
    if (!acked || words.size() != 5) fail("RT_EDGE burst read not acknowledged");
    foreach (edges[index]) begin
      if (index < words.size() && words[index] != edges[index]) begin
        fail($sformatf("RT_EDGE%0d reads %0d, written %0d", index, words[index], edges[index]));
      end
    end
    i2c.reg_check(RegChipId, 'h4842, "CHIP_ID");

    $display("tb: traffic with register accesses");
    fork
      run_random(3);
      begin
        repeat (200) @(posedge clk);
        i2c.reg_check_model(RegStubLimit, "STUB_LIMIT under traffic");
        i2c.reg_write(RegToaWindow, 4);
      end
    join
    sb.drain();
    i2c.reg_check_model(RegCntFrames, "CNT_FRAMES");
    sb.check_reject_counters();

    $display("tb: shadow table words and readback CRC");
    for (int index = 0; index < 6; index++) write_table_word(index);
    check_shadow_words(6);
    readback_check(0, 0);
    i2c.reg_check_model(RegCntShadowRefused, "CNT_SHADOW_REFUSED");

    $display("tb: traffic after the table access");
    run_random(2);
    sb.drain();
    i2c.reg_check(RegStatus, 1 | (1 << StatusRunning) | (hm_bank_select() << StatusBankSelect), "STATUS");
  endtask

  task automatic run_timing_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "watchdog_enable_between": test_watchdog_enable_between();
      "hist_read_counting": test_hist_read_counting();
      "spy_hist_write_at_start": test_spy_hist_write_at_start();
      "i2c_fast_plus": test_i2c_fast_plus();
      default: found = 1'b0;
    endcase
  endtask
