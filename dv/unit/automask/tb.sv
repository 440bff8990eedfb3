// Auto-mask lane test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned NumCrossings = 3000;
  localparam int unsigned PoolSize = 48;
  localparam int unsigned NumPixels = 1 << AutomaskPixelWidth;

  logic            [                   2:0] rst_tmr_n;
  logic                                     rst_n;
  logic                                     compare_valid;
  logic            [AutomaskPixelWidth-1:0] compare_pixel;
  logic                                     decide_valid;
  logic            [AutomaskPixelWidth-1:0] decide_pixel;
  logic                                     decide_passed;
  logic                                     last;
  automask_set_t                            set;
  logic                                     clear;
  logic                                     masked;
  logic                                     entered;
  logic                                     full;
  automask_entry_t [   AutomaskEntries-1:0] entries;
  logic            [AutomaskCandidates-1:0] candidates;
  logic                                     seu;

  hsl_automask u_dut (
      .clk_i          (clk),
      .rst_tmr_ni     (rst_tmr_n),
      .rst_ni         (rst_n),
      .compare_valid_i(compare_valid),
      .compare_pixel_i(compare_pixel),
      .decide_valid_i (decide_valid),
      .decide_pixel_i (decide_pixel),
      .decide_passed_i(decide_passed),
      .last_i         (last),
      .set_i          (set),
      .clear_i        (clear),
      .masked_o       (masked),
      .entered_o      (entered),
      .full_o         (full),
      .entries_o      (entries),
      .candidates_o   (candidates),
      .seu_o          (seu)
  );

  // Reference state, written from the specification
  typedef struct {
    bit valid;
    bit active;
    int pixel;
  } model_entry_t;

  typedef struct {
    bit valid;
    int pixel;
    int needed;
    int slack;
    int missed;
    bit repeat_seen;
    bit fired;
  } model_candidate_t;

  model_entry_t     model_entry    [   AutomaskEntries];
  model_candidate_t model_candidate[AutomaskCandidates];
  bit               pointer_valid;
  int               pointer;

  // One cycle of the decision stage
  typedef struct {
    bit valid;
    int pixel;
    bit passed;
    bit last;
    bit clear;
    automask_set_t set;
  } cycle_t;

  cycle_t schedule[$];

  int hits_checked = 0;
  int masked_seen = 0;
  int entered_seen = 0;
  int full_seen = 0;
  int released_seen = 0;
  int bypass_cases = 0;
  int clears = 0;
  int upsets = 0;

  function automatic void model_reset();
    foreach (model_entry[entry]) model_entry[entry] = '{valid: 0, active: 0, pixel: 0};
    foreach (model_candidate[slot]) model_candidate[slot] = '{default: 0};
    pointer_valid = 0;
    pointer = 0;
  endfunction

  // A candidate that qualifies leaves its slot, then takes the lowest free entry or is counted
  function automatic void model_qualify(int pixel, ref bit entered_now, ref bit full_now);
    for (int entry = 0; entry < AutomaskEntries; entry++) begin
      if (!model_entry[entry].valid) begin
        model_entry[entry] = '{valid: 1, active: 0, pixel: pixel};
        entered_now = 1;
        return;
      end
    end
    full_now = 1;
  endfunction

  function automatic void model_hit(int pixel, bit passed, automask_set_t hit_set,
                                    ref bit masked_now, ref bit entered_now, ref bit full_now);
    int free_slot;
    masked_now  = 0;
    entered_now = 0;
    full_now    = 0;
    if (!hit_set.enable || !passed) return;

    // Entry
    foreach (model_entry[entry]) begin
      if (model_entry[entry].valid && model_entry[entry].active &&
          model_entry[entry].pixel == pixel) begin
        masked_now = 1;
        return;
      end
    end

    // Candidate
    foreach (model_candidate[slot]) begin
      if (model_candidate[slot].valid && model_candidate[slot].pixel == pixel) begin
        model_candidate[slot].needed--;
        model_candidate[slot].fired = 1;
        model_candidate[slot].repeat_seen = 1;
        if (model_candidate[slot].needed == 0) begin
          model_candidate[slot].valid = 0;
          model_qualify(pixel, entered_now, full_now);
        end
        return;
      end
    end

    // New candidate
    free_slot = -1;
    foreach (model_candidate[slot]) begin
      if (!model_candidate[slot].valid && free_slot < 0) free_slot = slot;
    end
    if ((!pointer_valid || pixel > pointer) && free_slot >= 0) begin
      pointer_valid = 1;
      pointer = pixel;
      if (hit_set.needed == 0) begin
        model_qualify(pixel, entered_now, full_now);
      end else begin
        model_candidate[free_slot] = '{
            valid: 1,
            pixel: pixel,
            needed: hit_set.needed,
            slack: hit_set.slack,
            missed: 0,
            repeat_seen: 0,
            fired: 1
        };
      end
    end
  endfunction

  function automatic void model_end(automask_set_t end_set);
    bit free_slot;
    if (!end_set.enable) return;
    free_slot = 0;
    foreach (model_candidate[slot]) free_slot |= !model_candidate[slot].valid;
    if (free_slot) pointer_valid = 0;
    foreach (model_entry[entry]) begin
      if (model_entry[entry].valid) model_entry[entry].active = 1;
    end
    foreach (model_candidate[slot]) begin
      if (!model_candidate[slot].valid) continue;
      if (model_candidate[slot].fired) begin
        model_candidate[slot].missed = 0;
      end else if (!model_candidate[slot].repeat_seen || model_candidate[slot].slack == 0 ||
                   model_candidate[slot].missed == 3) begin
        model_candidate[slot].valid = 0;
        released_seen++;
      end else begin
        model_candidate[slot].slack--;
        model_candidate[slot].missed++;
      end
      model_candidate[slot].fired = 0;
    end
  endfunction

  // Build the crossings
  int pool[PoolSize];
  int rate[PoolSize];

  function automatic automask_set_t make_set(bit enable, int crossings, int threshold);
    int n_used;
    int t_used;
    n_used = (crossings == 0) ? 1 : crossings;
    t_used = (threshold == 0) ? 1 : ((threshold > n_used) ? n_used : threshold);
    return
    '{
        enable: enable,
        needed: AutomaskCountWidth'(t_used - 1),
        slack: AutomaskCountWidth'(n_used - t_used)
    }
    ;
  endfunction

  task automatic build_schedule();
    automask_set_t crossing_set;
    int            crossings_setting;
    int            threshold_setting;
    int            previous_last;
    int            pixels            [$];
    int            noise;
    int            floor_pixel;
    bit            join_previous;
    bit            enable;

    crossings_setting = 6;
    threshold_setting = 3;
    previous_last = -1;

    for (int index = 0; index < PoolSize; index++) begin
      pool[index] = random_range(StreamMain, 0, NumPixels - 1);
      rate[index] = (index < 10) ? 95 : ((index < 24) ? 55 : 15);
    end

    for (int crossing = 0; crossing < NumCrossings; crossing++) begin
      // Change the settings now and then, including values that are clamped
      if (random_range(StreamMain, 0, 29) == 0) begin
        case (random_range(StreamMain,
            0, 5
        ))
          0: begin
            crossings_setting = 1000;
            threshold_setting = 500;
          end
          1: begin
            crossings_setting = random_range(StreamMain, 0, 3);
            threshold_setting = random_range(StreamMain, 0, 5);
          end
          default: begin
            crossings_setting = random_range(StreamMain, 2, 12);
            threshold_setting = random_range(StreamMain, 1, crossings_setting + 2);
          end
        endcase
      end
      enable = (random_range(StreamMain, 0, 19) != 0);
      crossing_set = make_set(enable, crossings_setting, threshold_setting);

      // Gap before the crossing, and sometimes a clear in it
      join_previous = 0;
      if (crossing == 0 || random_range(StreamMain, 0, 2) == 0) begin
        int gap = random_range(StreamMain, 1, 5);
        bit do_clear = (crossing > 0) && (random_range(StreamMain, 0, 14) == 0);
        if (do_clear) gap = 5;
        for (int cycle = 0; cycle < gap; cycle++) begin
          schedule.push_back('{valid: 0, pixel: random_range(StreamMain, 0, NumPixels - 1), passed: 1,
                             last: 0, clear: do_clear && cycle == 2, set: crossing_set});
        end
      end else begin
        join_previous = (previous_last >= 0) && (random_range(StreamMain, 0, 1) == 0);
      end

      // Pick this crossing's pixels: pool pixels at their rates, then noise
      pixels.delete();
      floor_pixel = join_previous ? previous_last : 0;
      if (join_previous) pixels.push_back(previous_last);
      foreach (pool[index]) begin
        if (random_range(StreamMain, 0, 99) < rate[index] && pool[index] >= floor_pixel) begin
          pixels.push_back(pool[index]);
        end
      end
      noise = random_range(StreamMain, 0, 3) == 0 ? random_range(StreamMain, 20, 60) : random_range(StreamMain, 0, 8);
      repeat (noise) pixels.push_back(random_range(StreamMain, floor_pixel, NumPixels - 1));
      pixels = pixels.unique();
      pixels.sort();

      // End some crossings on a pool pixel, and others on a new pixel at the end of the bus,
      // so that the next crossing meets the decision just taken
      case (random_range(StreamMain,
          0, 3
      ))
        0: begin
          int cut = -1;
          foreach (pixels[index]) begin
            foreach (pool[pool_index]) begin
              if (pool_index < 24 && pixels[index] == pool[pool_index]) cut = index;
            end
          end
          if (cut >= 0) pixels = pixels[0:cut];
        end
        1: begin
          int top = random_range(StreamMain, NumPixels - 64, NumPixels - 1);
          while (pixels.size() > 0 && pixels[$] >= top) void'(pixels.pop_back());
          pixels.push_back(top);
        end
        default: ;
      endcase

      // Lay the hits out in cycles, with the last marker on the final cycle
      foreach (pixels[index]) begin
        bit passed = (random_range(StreamMain, 0, 19) != 0);
        if (index > 0 && random_range(StreamMain, 0, 2) == 0) begin
          schedule.push_back('{valid: 0, pixel: random_range(StreamMain, 0, NumPixels - 1), passed: 1,
                             last: 0, clear: 0, set: crossing_set});
        end
        schedule.push_back('{valid: 1, pixel: pixels[index], passed: passed, last: 0, clear: 0,
                           set: crossing_set});
      end
      if (pixels.size() == 0 || random_range(StreamMain, 0, 3) == 0) begin
        schedule.push_back('{valid: 0, pixel: random_range(StreamMain, 0, NumPixels - 1), passed: 1,
                           last: 1, clear: 0, set: crossing_set});
        previous_last = -1;
      end else begin
        schedule[$].last = 1;
        previous_last = pixels[$];
      end
    end
    repeat (4) begin
      schedule.push_back('{valid: 0, pixel: 0, passed: 1, last: 0, clear: 0, set: '0});
    end
  endtask

  // Compare the readable state after the model's end of crossing
  task automatic check_state(int cycle);
    int expected_candidates;
    expected_candidates = 0;
    foreach (model_candidate[slot]) expected_candidates += model_candidate[slot].valid;
    if ($countones(candidates) != expected_candidates) begin
      fail($sformatf(
           "cycle %0d: %0d candidates in use, expected %0d",
           cycle,
           $countones(
               candidates
           ),
           expected_candidates
           ));
    end
    foreach (model_entry[entry]) begin
      if (entries[entry].valid !== model_entry[entry].valid ||
          entries[entry].active !== model_entry[entry].active ||
          (model_entry[entry].valid && entries[entry].pixel !== model_entry[entry].pixel)) begin
        fail($sformatf(
             "cycle %0d: entry %0d is %0b/%0b/%0h, expected %0b/%0b/%0h",
             cycle,
             entry,
             entries[entry].valid,
             entries[entry].active,
             entries[entry].pixel,
             model_entry[entry].valid,
             model_entry[entry].active,
             model_entry[entry].pixel
             ));
      end
    end
  endtask

  // Flip one copy of a triplicated state bit
  task automatic upset();
    int choice = random_range(StreamMain, 0, 2);
    case (choice)
      0: begin
        int bit_index = random_range(StreamMain, 0, $bits(u_dut.u_candidates.copy1_q) - 1);
        u_dut.u_candidates.copy1_q[bit_index] = ~u_dut.u_candidates.copy1_q[bit_index];
      end
      1: begin
        int bit_index = random_range(StreamMain, 0, $bits(u_dut.u_entries.copy0_q) - 1);
        u_dut.u_entries.copy0_q[bit_index] = ~u_dut.u_entries.copy0_q[bit_index];
      end
      default: begin
        int bit_index = random_range(StreamMain, 0, $bits(u_dut.u_compare.copy2_q) - 1);
        u_dut.u_compare.copy2_q[bit_index] = ~u_dut.u_compare.copy2_q[bit_index];
      end
    endcase
    upsets++;
  endtask

  initial begin
    bit masked_now;
    bit entered_now;
    bit full_now;
    bit check_next;

    compare_valid = 0;
    compare_pixel = '0;
    decide_valid = 0;
    decide_pixel = '0;
    decide_passed = 1;
    last = 0;
    set = '0;
    clear = 0;
    rst_n = 1'b1;
    rst_tmr_n = '1;
    #1;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rst_tmr_n = '1;

    model_reset();
    build_schedule();
    $display("automask: %0d cycles scheduled for %0d crossings", schedule.size(), NumCrossings);

    check_next = 0;
    for (int cycle = 0; cycle + 1 < schedule.size(); cycle++) begin
      // Drive the decision stage with this cycle and the compare stage with the next
      decide_valid  = schedule[cycle].valid;
      decide_pixel  = AutomaskPixelWidth'(schedule[cycle].pixel);
      decide_passed = schedule[cycle].passed;
      last          = schedule[cycle].last;
      set           = schedule[cycle].set;
      clear         = schedule[cycle].clear;
      compare_valid = schedule[cycle+1].valid;
      compare_pixel = AutomaskPixelWidth'(schedule[cycle+1].pixel);
      #1;

      if (check_next) begin
        check_state(cycle);
        check_next = 0;
      end

      // Predict this cycle's hit
      if (schedule[cycle].clear) begin
        model_reset();
        clears++;
      end
      model_hit(schedule[cycle].pixel, schedule[cycle].passed && schedule[cycle].valid,
                schedule[cycle].set, masked_now, entered_now, full_now);
      if (schedule[cycle].valid && cycle > 0 && schedule[cycle-1].valid &&
          schedule[cycle-1].pixel == schedule[cycle].pixel) begin
        bypass_cases++;
      end
      if (masked !== masked_now || entered !== entered_now || full !== full_now) begin
        fail($sformatf(
             "cycle %0d pixel %0h: masked/entered/full %0b%0b%0b, expected %0b%0b%0b",
             cycle,
             schedule[cycle].pixel,
             masked,
             entered,
             full,
             masked_now,
             entered_now,
             full_now
             ));
      end
      if (schedule[cycle].valid) hits_checked++;
      masked_seen += masked_now;
      entered_seen += entered_now;
      full_seen += full_now;
      if (schedule[cycle].last) begin
        model_end(schedule[cycle].set);
        check_next = 1;
      end

      @(posedge clk);
      #1;
      if (random_range(StreamMain, 0, 49) == 0) upset();
    end

    $display("automask: %0d hits, %0d masked, %0d entered, %0d full, %0d released, %0d clears",
             hits_checked, masked_seen, entered_seen, full_seen, released_seen, clears);
    $display("automask: %0d same-pixel boundary cases, %0d upsets", bypass_cases, upsets);
    if (masked_seen == 0 || entered_seen == 0 || full_seen == 0 || released_seen == 0 ||
        bypass_cases == 0 || clears == 0) begin
      fail("a case was not reached");
    end
    finish_test(errors);
  end

endmodule
