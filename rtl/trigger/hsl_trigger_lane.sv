// Trigger ring lane

module hsl_trigger_lane
  import hsl_pkg::*;
(
    input  logic                              clk_i,
    input  logic      [                  2:0] rst_tmr_ni,
    input  logic                              rst_ni,
    input  logic                              first_i,
    input  logic      [ TriggerSlotWidth-1:0] write_slot_i,
    input  logic                              received_i,
    input  hit_word_t                         raw_i,
    output logic      [TriggerCountWidth-1:0] count_o,
    output logic                              truncated_o,
    input  logic                              load_i,
    input  logic                              active_i,
    input  logic      [ TriggerSlotWidth-1:0] send_slot_i,
    input  logic      [TriggerCountWidth-1:0] kept_i,
    output logic                              ready_o,
    input  logic                              pop_i,
    output logic      [  TriggerRamWidth-1:0] head_o,
    output logic                              seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned QueueWords = RawSegmentWords;
  localparam int unsigned QueuePtrWidth = $clog2(QueueWords);
  localparam int unsigned QueueLevelWidth = $clog2(QueueWords + 1);
  localparam int unsigned RingWords = TriggerSlots * TriggerSlotWords;
  // A ring read is registered once before it enters the queue
  localparam int unsigned ReadStages = 2;

  typedef struct packed {
    logic [TriggerCountWidth-1:0] count;
    logic                         truncated;
  } write_state_t;

  typedef struct packed {
    logic [TriggerCountWidth-1:0] index;
    logic [QueueLevelWidth-1:0]   level;
    logic [ReadStages-1:0]        pending;
    logic                         pop;
    logic [QueuePtrWidth-1:0]     fill_ptr;
    logic [QueuePtrWidth-1:0]     head_ptr;
    logic                         ready;
  } read_state_t;

  write_state_t                            write_q;
  write_state_t                            write_d;
  read_state_t                             read_q;
  read_state_t                             read_d;
  logic         [                     1:0] mismatch;

  // Keep the first 512 words of the bus in each crossing
  logic                                    slot_full;
  logic         [   TriggerCountWidth-1:0] count_next;
  logic                                    keep;
  logic                                    overflow;
  logic         [TriggerWordAddrWidth-1:0] word_index;

  // Prepare the count from the state alone, so that the word only selects it
  assign slot_full = (write_q.count == TriggerCountWidth'(TriggerSlotWords));
  assign count_next = write_q.count + 1'b1;

  assign keep = received_i && (first_i || !slot_full);
  assign overflow = received_i && !keep;
  assign word_index = first_i ? '0 : write_q.count[TriggerWordAddrWidth-1:0];

  always_comb begin
    if (first_i) begin
      write_d.count = TriggerCountWidth'(received_i);
    end else if (keep) begin
      write_d.count = count_next;
    end else begin
      write_d.count = write_q.count;
    end
    write_d.truncated = (!first_i && write_q.truncated) || overflow;
  end

  hsl_tmr_reg #(
      .Width($bits(write_state_t))
  ) u_write_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (write_d),
      .q_o       (write_q),
      .mismatch_o(mismatch[0])
  );

  assign count_o = write_q.count;
  assign truncated_o = write_q.truncated;

  // Register the kept word, then encode it and write it in the next cycle. The word arrives late
  // in the cycle, and the encoder behind it missed the slow corner across the unit's wide die.
  logic                         stage_write_q;
  logic [ TriggerAddrWidth-1:0] stage_addr_q;
  logic [ TriggerDataWidth-1:0] stage_word_q;
  logic [TriggerCheckWidth-1:0] check;
  logic                         ring_write_q;
  logic [ TriggerAddrWidth-1:0] ring_write_addr_q;
  logic [  TriggerRamWidth-1:0] ring_write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
    end else begin
      stage_write_q <= keep;
    end
  end

  // The word and address registers are data and take no reset, which keeps the reset net off
  // 80 flops of every lane
  always_ff @(posedge clk_i) begin
    stage_addr_q <= {write_slot_i, word_index};
    stage_word_q <= raw_i;
  end

  hsl_secded_enc #(
      .DataWidth(TriggerDataWidth)
  ) u_encode (
      .data_i (stage_word_q),
      .check_o(check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_write_q <= 1'b0;
    end else begin
      ring_write_q <= stage_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ring_write_addr_q <= stage_addr_q;
    ring_write_data_q <= {check, stage_word_q};
  end

  // Prefetch the crossing being sent in cycles without a write. The kept count is taken one
  // cycle late to keep the input off the read decision; it is stable from the load on.
  logic [TriggerCountWidth-1:0] kept_q;
  logic                         more;
  logic                         ring_read;
  logic                         queue_full;
  logic [  QueueLevelWidth-1:0] queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else begin
      kept_q <= kept_i;
    end
  end

  assign more = read_q.index < kept_q;
  assign queue_full = (read_q.level == QueueLevelWidth'(QueueWords));
  assign ring_read = active_i && !ring_write_q && more && !queue_full;
  assign queued = read_q.level - QueueLevelWidth'(read_q.pending[0]) -
                  QueueLevelWidth'(read_q.pending[1]);

  always_comb begin
    read_d = read_q;

    read_d.index = read_q.index + TriggerCountWidth'(ring_read);
    read_d.pending = {read_q.pending[0], ring_read};
    if (read_q.pending[1]) begin
      read_d.fill_ptr = read_q.fill_ptr + 1'b1;
    end

    // Free the popped word one cycle late, which keeps the read input off the queue state
    read_d.pop   = pop_i;
    read_d.level = read_q.level + QueueLevelWidth'(ring_read) - QueueLevelWidth'(read_q.pop);
    if (read_q.pop) begin
      read_d.head_ptr = read_q.head_ptr + 1'b1;
    end

    // Start a new crossing from an empty queue
    if (load_i) begin
      read_d = '0;
    end

    // Flag the head segment once the queue is full or holds every word left. The flag is judged
    // on the next state so that it leaves from a flop, and a read in flight clears it.
    read_d.ready = !load_i && !ring_read && !read_q.pending[0] &&
                   ((read_d.level == QueueLevelWidth'(QueueWords)) || !more);
  end

  hsl_tmr_reg #(
      .Width($bits(read_state_t))
  ) u_read_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_q),
      .mismatch_o(mismatch[1])
  );

  assign ready_o = read_q.ready;

  // Store four crossings of the bus
  logic [TriggerAddrWidth-1:0] ring_addr;
  logic [ TriggerRamWidth-1:0] ring_rdata;

  assign ring_addr = ring_write_q ? ring_write_addr_q
                                  : {send_slot_i, read_q.index[TriggerWordAddrWidth-1:0]};

  hsl_ram_sp #(
      .Depth(RingWords),
      .Width(TriggerRamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ring_write_q || ring_read),
      .we_i   (ring_write_q),
      .addr_i (ring_addr),
      .wdata_i(ring_write_data_q),
      .rdata_o(ring_rdata)
  );

  // Register the ring output, then queue the code word as read
  logic [TriggerRamWidth-1:0]                      rdata_q;
  logic [     QueueWords-1:0][TriggerRamWidth-1:0] queue_q;
  logic [  QueuePtrWidth-1:0]                      head_ptr;

  always_ff @(posedge clk_i) begin
    if (read_q.pending[0]) begin
      rdata_q <= ring_rdata;
    end
    if (read_q.pending[1]) begin
      queue_q[read_q.fill_ptr] <= rdata_q;
    end
  end

  // Show the word after the one popped last cycle
  assign head_ptr = read_q.head_ptr + QueuePtrWidth'(read_q.pop);
  assign head_o = queue_q[head_ptr];

  assign seu_o = |mismatch;

  `HSL_ASSERT_NEVER(ReadAndWriteRing, ring_write_q && ring_read, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(QueueUnderflow, pop_i && (queued <= QueueLevelWidth'(read_q.pop)), clk_i,
                    rst_ni)
  `HSL_ASSERT(QueueBounded, read_q.level <= QueueLevelWidth'(QueueWords), clk_i, rst_ni)
  `HSL_ASSERT(CountBounded, write_q.count <= TriggerCountWidth'(TriggerSlotWords), clk_i, rst_ni)
  `HSL_ASSERT(KeptBounded, active_i |-> kept_q <= TriggerCountWidth'(TriggerSlotWords), clk_i,
              rst_ni)
  `HSL_ASSERT(ReadWithinKept, active_i |-> read_q.index <= kept_q, clk_i, rst_ni)
  `HSL_ASSERT(KeptSteady, active_i |-> kept_q == kept_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PopWhileLoading, pop_i && load_i, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(ControlKnown, {first_i, received_i, load_i, active_i, pop_i}, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {ready_o, count_o, truncated_o}, clk_i, rst_ni)

endmodule
