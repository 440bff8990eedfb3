// Body queue test

module tb;

  import hsl_pkg::*;
  import hsl_tb_random_pkg::*;

  `include "hsl_unit_tb.svh"

  localparam int unsigned Width = 40;
  localparam int unsigned Words = 16;
  localparam int unsigned Capacity = 2 * Words;
  localparam int unsigned CheckWidth = secded_check_width(Width);
  localparam int unsigned CodeWidth = Width + CheckWidth;
  localparam int unsigned Cycles = 40000;

  typedef struct {
    logic [SlotWidth-1:0] slot;
    logic [Width-1:0]     data;
    bit                   double_error;
  } entry_t;

  logic [2:0]           rst_tmr_n = 3'b000;
  logic                 rst_n = 1'b0;
  logic                 push = 1'b0;
  logic [SlotWidth-1:0] push_slot = '0;
  logic [Width-1:0]     push_data = '0;
  logic [SlotWidth-1:0] out_slot = '0;
  logic                 pop = 1'b0;
  logic                 head_valid;
  logic [Width-1:0]     head;
  logic                 head_double;
  logic                 waiting;
  logic                 slot_empty;
  logic                 head_held;
  logic [NumSlots-1:0]  slot_held;
  logic [$clog2(Capacity+16)-1:0] count;
  logic                 single;
  logic                 double;
  logic                 seu;

  hsl_cluster_body_queue #(
      .Width(Width),
      .Words(Words)
  ) dut (
      .clk_i        (clk),
      .rst_tmr_ni   (rst_tmr_n),
      .rst_ni       (rst_n),
      .push_i       (push),
      .push_slot_i  (push_slot),
      .data_i       (push_data),
      .out_slot_i   (out_slot),
      .head_held_o  (head_held),
      .slot_held_o  (slot_held),
      .head_o       (head),
      .head_double_o(head_double),
      .pop_i        (pop),
      .count_o      (count),
      .single_o     (single),
      .double_o     (double),
      .seu_o        (seu)
  );

  // Select the output crossing's flags as the cluster layer does
  assign head_valid = head_held && slot_held[out_slot];
  assign waiting = !head_held && slot_held[out_slot];
  assign slot_empty = !slot_held[out_slot];

  entry_t model[$];
  int     pushes = 0;
  int     pops = 0;
  int     bubbles = 0;
  int     short_bubbles = 0;
  int     full_rate_pops = 0;
  int     most = 0;
  int     singles_planted = 0;
  int     doubles_planted = 0;
  int     singles_seen = 0;
  int     doubles_seen = 0;
  int     doubles_popped = 0;
  int     words_through_ram = 0;
  int     pending_addr = -1;

  // Number of model entries of the output slot at the front
  function automatic int front_of_slot();
    int total = 0;
    foreach (model[index]) begin
      if (model[index].slot != out_slot) break;
      total++;
    end
    return total;
  endfunction

  // Flip one or two bits of one code word in the next word to be read, and mark the model entry
  task automatic plant_error(input bit two_bits);
    int half;
    int index;
    int first_bit;
    int second_bit;
    logic [2*CodeWidth-1:0] word;
    if (dut.ctrl_q.words == '0 || pending_addr >= 0) return;
    pending_addr = int'(dut.ctrl_q.read_addr);
    half = random_range(StreamExtra, 1);
    index = int'(dut.ctrl_q.head_count) + 2 * (int'(dut.ctrl_q.read_issued) + int'(dut.ctrl_q.read_held))
            + half;
    first_bit = half * CodeWidth + random_range(StreamExtra, CodeWidth - 1);
    second_bit = half * CodeWidth + (first_bit - half * CodeWidth + 1 + random_range(StreamExtra, CodeWidth - 2))
                 % CodeWidth;
    word = dut.u_ram.mem[dut.ctrl_q.read_addr];
    word[first_bit] = !word[first_bit];
    if (two_bits) word[second_bit] = !word[second_bit];
    dut.u_ram.mem[dut.ctrl_q.read_addr] = word;
    if (two_bits) begin
      model[index].double_error = 1'b1;
      doubles_planted++;
    end else begin
      singles_planted++;
    end
  endtask

  // Reset every copy of the control state and the model
  task automatic apply_reset();
    rst_tmr_n = 3'b000;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    model.delete();
    out_slot = '0;
    push_slot = '0;
    rst_tmr_n = 3'b111;
    rst_n = 1'b1;
  endtask

  // Check the outputs against the model before the clock edge
  task automatic check_outputs();
    int front;
    front = front_of_slot();
    if (count != $bits(count)'(model.size())) begin
      fail($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (slot_empty != (front == 0)) fail($sformatf("slot_empty %0b with %0d entries of slot %0d", slot_empty,
                                                   front, out_slot));
    if (head_valid && front == 0) fail("head valid without an entry of the output slot");
    if (!head_valid && front != 0 && !waiting) fail("entry of the output slot neither at the head nor waiting");
    if (head_valid && waiting) fail("head valid and waiting together");
    if (head_valid) begin
      // The data of an entry read with a double error is not defined
      if (!model[0].double_error && head !== model[0].data) begin
        fail($sformatf("head 0x%0h, expected 0x%0h", head, model[0].data));
      end
      if (head_double !== model[0].double_error) begin
        fail($sformatf("head double flag %0b, expected %0b", head_double, model[0].double_error));
      end
    end
  endtask

  // Traffic phases: a blocked output builds a backlog in the SRAM, then both sides run at full rate
  initial begin
    int push_percent;
    int pop_percent;
    int phase_left;
    int in_slot;
    bit full_rate;

    $display("tb: body queue of %0d words, %0d cycles of random traffic", Words, Cycles);
    apply_reset();
    in_slot = 0;
    phase_left = 0;
    push_percent = 100;
    pop_percent = 100;
    full_rate = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (phase_left == 0) begin
        phase_left = 20 + random_range(StreamMain, 300);
        case (random_range(StreamMain, 4))
          0: begin push_percent = 100; pop_percent = 0; end
          1: begin push_percent = 100; pop_percent = 100; end
          2: begin push_percent = 0; pop_percent = 100; end
          3: begin push_percent = 50; pop_percent = 100; end
          default: begin push_percent = random_range(StreamMain, 100); pop_percent = random_range(StreamMain, 100); end
        endcase
        full_rate = (pop_percent == 100);
      end
      phase_left--;

      // One reset under traffic
      if (cycle == Cycles / 2) begin
        $display("tb: reset with %0d entries queued", model.size());
        apply_reset();
        in_slot = 0;
      end

      // Plant an error in a word waiting in the SRAM now and then, after the reset so that every
      // planted word is read
      if (cycle > Cycles / 2 && random_range(StreamUpset, 99) < 2) begin
        plant_error(random_range(StreamUpset, 3) == 0);
      end

      // Advance the output slot once its entries have left, and the input slot now and then
      if (front_of_slot() == 0 && model.size() != 0 && random_range(StreamTiming, 3) == 0) begin
        out_slot = out_slot + 1'b1;
      end
      if (random_range(StreamTiming, 99) < 2 && SlotWidth'(in_slot - out_slot) < 2) in_slot++;
      if (model.size() == 0 && SlotWidth'(in_slot) != out_slot && random_range(StreamTiming, 3) == 0) begin
        out_slot = out_slot + 1'b1;
      end

      // Drive this cycle's push and pop
      push = (random_range(StreamData, 99) < push_percent) && model.size() < Capacity - 1;
      push_slot = SlotWidth'(in_slot);
      push_data = Width'(random_bits(StreamData, Width));
      #2;
      check_outputs();
      pop = head_valid && (random_range(StreamReady, 99) < pop_percent);
      // While the queue streams through the SRAM, a few entries can be on their way to the head, which
      // then runs empty for a cycle. With more than the write stage and the reads in flight can hold,
      // the head must never be empty at full rate.
      if (full_rate && front_of_slot() != 0) begin
        full_rate_pops++;
        if (!head_valid) short_bubbles++;
        if (!head_valid && front_of_slot() > 8) begin
          bubbles++;
          $display("tb: head empty at %0t with %0d entries of slot %0d, %0d words in the SRAM, %0d staged",
                   $time, front_of_slot(), out_slot, dut.ctrl_q.words, dut.ctrl_q.stage_count);
        end
      end

      @(posedge clk);
      if (dut.ram_write) words_through_ram++;
      if (dut.ram_read && int'(dut.ctrl_q.read_addr) == pending_addr) pending_addr = -1;
      if (single) singles_seen++;
      if (double) doubles_seen++;
      if (pop) begin
        if (model[0].double_error) doubles_popped++;
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        entry_t entry;
        entry.slot = push_slot;
        entry.data = push_data;
        entry.double_error = 1'b0;
        model.push_back(entry);
        pushes++;
      end
      if (model.size() > most) most = model.size();
      #1;
    end

    // Drain, then compare the error counts
    push = 1'b0;
    for (int cycle = 0; cycle < 4 * Capacity + 100 && model.size() != 0; cycle++) begin
      if (front_of_slot() == 0) out_slot = out_slot + 1'b1;
      #2;
      check_outputs();
      pop = head_valid;
      @(posedge clk);
      if (single) singles_seen++;
      if (double) doubles_seen++;
      if (pop) begin
        if (model[0].double_error) doubles_popped++;
        void'(model.pop_front());
        pops++;
      end
      #1;
    end
    pop = 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (single) singles_seen++;
      if (double) doubles_seen++;
    end

    $display("tb: %0d pushes, %0d pops, largest fill %0d, %0d words through the SRAM", pushes, pops, most,
             words_through_ram);
    $display("tb: %0d of %0d full-rate pop cycles found the head empty, %0d of them with more than 8 entries waiting",
             short_bubbles, full_rate_pops, bubbles);
    $display("tb: %0d single and %0d double errors planted, %0d and %0d words counted, %0d entries dropped",
             singles_planted, doubles_planted, singles_seen, doubles_seen, doubles_popped);
    if (model.size() != 0) fail($sformatf("%0d entries never left", model.size()));
    if (most < Capacity - 2) fail("the queue never filled");
    if (words_through_ram == 0) fail("no word went through the SRAM");
    if (bubbles != 0) fail("the head ran empty while entries of the output slot waited at full rate");
    if (singles_planted == 0 || doubles_planted == 0) fail("no error planted");
    if (doubles_popped != doubles_planted) fail("a planted double error did not reach the head");
    if (singles_seen != singles_planted) fail("corrected words counted differ from those planted");
    if (doubles_seen != doubles_planted) fail("double-error words counted differ from those planted");
    finish_test(errors);
  end

  initial begin
    #(20 * Cycles * 10);
    time_out();
  end

endmodule
