// Body cluster queue in SRAM

module hsl_cluster_body_queue
  import hsl_pkg::*;
#(
    parameter  int unsigned Width           = 40,
    parameter  int unsigned Words           = 256,
    localparam int unsigned Capacity        = 2 * Words,
    localparam int unsigned QueueCountWidth = $clog2(Capacity + 16)
) (
    input  logic                       clk_i,
    input  logic [                2:0] rst_tmr_ni,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [      SlotWidth-1:0] push_slot_i,
    input  logic [          Width-1:0] data_i,
    input  logic [      SlotWidth-1:0] out_slot_i,
    output logic                       head_held_o,
    output logic [       NumSlots-1:0] slot_held_o,
    output logic [          Width-1:0] head_o,
    output logic                       head_double_o,
    input  logic                       pop_i,
    output logic [QueueCountWidth-1:0] count_o,
    output logic                       single_o,
    output logic                       double_o,
    output logic                       seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned CheckWidth = secded_check_width(Width);
  localparam int unsigned CodeWidth = Width + CheckWidth;
  localparam int unsigned RamWidth = 2 * CodeWidth;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned WordCountWidth = $clog2(Words + 1);
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageIndexWidth = $clog2(StageDepth);
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned HeadDepth = 8;
  localparam int unsigned HeadIndexWidth = $clog2(HeadDepth);
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  // Pointers, counts and reads in flight, triplicated
  typedef struct packed {
    logic [WordAddrWidth-1:0]                 write_addr;
    logic [WordAddrWidth-1:0]                 read_addr;
    logic [WordCountWidth-1:0]                words;
    logic [StageIndexWidth-1:0]               stage_first;
    logic [StageIndexWidth-1:0]               stage_next;
    logic [StageCountWidth-1:0]               stage_count;
    logic [HeadIndexWidth-1:0]                head_first;
    logic [HeadIndexWidth-1:0]                head_next;
    logic [HeadCountWidth-1:0]                head_count;
    logic                                     read_issued;
    logic                                     read_held;
    logic                                     phase;
    logic [NumSlots-1:0][QueueCountWidth-1:0] slot_count;
    logic [QueueCountWidth-1:0]               total;
  } ctrl_t;

  typedef struct packed {
    logic             double_error;
    logic [Width-1:0] data;
  } head_entry_t;

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_pointers (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(seu_o)
  );

  logic        [    StageDepth-1:0][Width-1:0] stage_q;
  head_entry_t [     HeadDepth-1:0]            head_q;
  logic        [      RamWidth-1:0]            read_word_q;

  // Choose this cycle's moves
  logic                                        ram_idle;
  logic                                        head_room;
  logic        [HeadCountWidth+1:0]            head_reserved;
  logic                                        bypass;
  logic                                        drain;
  logic                                        read_want;
  logic                                        write_want;
  logic                                        ram_write;
  logic                                        ram_read;
  logic                                        do_pop;
  logic                                        head_valid;

  assign ram_idle = (ctrl_q.words == '0) && !ctrl_q.read_issued && !ctrl_q.read_held;
  assign head_room = (ctrl_q.head_count != HeadCountWidth'(HeadDepth));
  assign bypass = push_i && (ctrl_q.stage_count == '0) && ram_idle && head_room;
  assign drain = (ctrl_q.stage_count != '0) && ram_idle && head_room;

  // A read reserves head room for its two entries and for those already in flight. The add and
  // the compare are in series, on operands of five bits.
  assign head_reserved = (HeadCountWidth + 2)'(ctrl_q.head_count) +
                         (HeadCountWidth + 2)'({ctrl_q.read_issued, 1'b0}) +
                         (HeadCountWidth + 2)'({ctrl_q.read_held, 1'b0});
  assign read_want = (ctrl_q.words != '0) && (head_reserved <= (HeadCountWidth + 2)'(HeadDepth - 2));
  assign write_want = (ctrl_q.stage_count >= StageCountWidth'(2)) && !drain &&
                      (ctrl_q.words != WordCountWidth'(Words));

  // Writes and reads take turns when both are due
  assign ram_write = write_want && (!ctrl_q.phase || !read_want);
  assign ram_read = read_want && !ram_write;
  assign do_pop = pop_i && head_valid;

  // Encode the two oldest staged entries
  logic [         1:0][CheckWidth-1:0] write_check;
  logic [         1:0][     Width-1:0] write_data;
  logic [RamWidth-1:0]                 ram_wdata;
  logic [RamWidth-1:0]                 ram_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_encode
    assign write_data[half] = stage_q[ctrl_q.stage_first+StageIndexWidth'(half)];

    hsl_secded_enc #(
        .DataWidth(Width)
    ) u_encoder (
        .data_i (write_data[half]),
        .check_o(write_check[half])
    );

    assign ram_wdata[half*CodeWidth+:CodeWidth] = {write_check[half], write_data[half]};
  end

  hsl_ram_sp #(
      .Depth(Words),
      .Width(RamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? ctrl_q.write_addr : ctrl_q.read_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Register the word read, then decode it into the head
  always_ff @(posedge clk_i) begin
    if (ctrl_q.read_issued) begin
      read_word_q <= ram_rdata;
    end
  end

  logic [1:0][Width-1:0] read_data;
  logic [1:0]            read_single;
  logic [1:0]            read_double;

  for (genvar half = 0; half < 2; half++) begin : g_decode
    hsl_secded_dec #(
        .DataWidth(Width)
    ) u_decoder (
        .data_i  (read_word_q[half*CodeWidth+:Width]),
        .check_i (read_word_q[half*CodeWidth+Width+:CheckWidth]),
        .data_o  (read_data[half]),
        .single_o(read_single[half]),
        .double_o(read_double[half])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_o <= 1'b0;
      double_o <= 1'b0;
    end else begin
      single_o <= ctrl_q.read_held && (|read_single);
      double_o <= ctrl_q.read_held && (|read_double);
    end
  end

  // Stage entries that cannot go straight to the head
  always_ff @(posedge clk_i) begin
    if (push_i && !bypass) begin
      stage_q[ctrl_q.stage_next] <= data_i;
    end
  end

  // Fill the head from the push, the stage or the word read
  always_ff @(posedge clk_i) begin
    if (bypass) begin
      head_q[ctrl_q.head_next] <= '{double_error: 1'b0, data: data_i};
    end else if (drain) begin
      head_q[ctrl_q.head_next] <= '{double_error: 1'b0, data: stage_q[ctrl_q.stage_first]};
    end else if (ctrl_q.read_held) begin
      head_q[ctrl_q.head_next] <= '{double_error: read_double[0], data: read_data[0]};
      head_q[ctrl_q.head_next+HeadIndexWidth'(1)] <= '{
          double_error: read_double[1],
          data: read_data[1]
      };
    end
  end

  assign head_o = head_q[ctrl_q.head_first].data;
  assign head_double_o = head_q[ctrl_q.head_first].double_error;

  // Advance pointers and counts
  always_comb begin
    logic [StageCountWidth-1:0] staged;
    logic [StageCountWidth-1:0] unstaged;
    logic [ HeadCountWidth-1:0] filled;

    ctrl_d = ctrl_q;
    ctrl_d.phase = !ctrl_q.phase;
    ctrl_d.read_issued = ram_read;
    ctrl_d.read_held = ctrl_q.read_issued;

    staged = StageCountWidth'(push_i && !bypass);
    unstaged = drain ? StageCountWidth'(1) : ram_write ? StageCountWidth'(2) : '0;
    ctrl_d.stage_next = ctrl_q.stage_next + StageIndexWidth'(staged);
    ctrl_d.stage_first = ctrl_q.stage_first + StageIndexWidth'(unstaged);
    ctrl_d.stage_count = ctrl_q.stage_count + staged - unstaged;

    if (ram_write) begin
      ctrl_d.write_addr = ctrl_q.write_addr + 1'b1;
    end
    if (ram_read) begin
      ctrl_d.read_addr = ctrl_q.read_addr + 1'b1;
    end
    ctrl_d.words = ctrl_q.words + WordCountWidth'(ram_write) - WordCountWidth'(ram_read);

    filled = (bypass || drain) ? HeadCountWidth'(1) : ctrl_q.read_held ? HeadCountWidth'(2) : '0;
    ctrl_d.head_next = ctrl_q.head_next + HeadIndexWidth'(filled);
    ctrl_d.head_first = ctrl_q.head_first + HeadIndexWidth'(do_pop);
    ctrl_d.head_count = ctrl_q.head_count + filled - HeadCountWidth'(do_pop);

    for (int slot = 0; slot < NumSlots; slot++) begin
      ctrl_d.slot_count[slot] = ctrl_q.slot_count[slot] +
          QueueCountWidth'(push_i && push_slot_i == SlotWidth'(slot)) -
          QueueCountWidth'(do_pop && out_slot_i == SlotWidth'(slot));
    end
    ctrl_d.total = ctrl_q.total + QueueCountWidth'(push_i) - QueueCountWidth'(do_pop);
  end

  // Entries of the output crossing are older than all others, so they are at the head when it holds any.
  // The flags leave from the counters alone and the layer selects the output crossing, so no path runs
  // from out_slot_i to an output.
  assign head_held_o = (ctrl_q.head_count != '0);
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot_held
    assign slot_held_o[slot] = (ctrl_q.slot_count[slot] != '0);
  end
  assign head_valid = head_held_o && slot_held_o[out_slot_i];
  assign count_o = ctrl_q.total;

  `HSL_ASSERT_INIT(TwoEntryWords, Capacity == 2 * Words)
  `HSL_ASSERT_NEVER(PushWhenFull, push_i && 32'(ctrl_q.total) >= Capacity, clk_i, &rst_tmr_ni)
  `HSL_ASSERT_NEVER(PopWhenEmpty, pop_i && !head_valid, clk_i, &rst_tmr_ni)
  `HSL_ASSERT_NEVER(StageOverflow, 32'(ctrl_q.stage_count) + 32'(push_i && !bypass) > StageDepth,
                    clk_i, &rst_tmr_ni)
  `HSL_ASSERT_NEVER(
      HeadOverflow,
      32'(ctrl_q.head_count) + (ctrl_q.read_held ? 2 : 32'(bypass || drain)) > HeadDepth, clk_i,
      &rst_tmr_ni)
  `HSL_ASSERT_NEVER(SlotCountWrap, push_i && ctrl_q.slot_count[push_slot_i] == '1, clk_i,
                    &rst_tmr_ni)
  `HSL_ASSERT(
      CountsAgree,
      32'(ctrl_q.total) == 32'(ctrl_q.head_count) + 32'(ctrl_q.stage_count) + 2 * (32'(ctrl_q.words) + 32'(ctrl_q.read_issued) + 32'(ctrl_q.read_held)),
      clk_i, &rst_tmr_ni)
  `HSL_ASSERT_KNOWN(HeadKnown, head_valid ? {head_o, head_double_o} : '0, clk_i, rst_ni)

endmodule
