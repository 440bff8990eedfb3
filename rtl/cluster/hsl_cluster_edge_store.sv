// Edge-column row store

module hsl_cluster_edge_store
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks    = NumSlots,
    parameter  int unsigned NumberWidth = LastFragWidth,
    localparam int unsigned BankWidth   = $clog2(NumBanks)
) (
    input  logic                   clk_i,
    input  logic [            2:0] rst_tmr_ni,
    input  logic                   rst_ni,
    // Row of a hit, in row order within a crossing
    input  logic                   write_i,
    input  logic [  BankWidth-1:0] write_bank_i,
    input  logic [   RowWidth-1:0] write_row_i,
    input  logic [  TimeWidth-1:0] write_time_i,
    input  logic [NumberWidth-1:0] write_number_i,
    input  logic                   seal_i,
    // Present rows of one bank, in row order
    input  logic [  BankWidth-1:0] stream_bank_i,
    input  logic                   stream_start_i,
    input  logic                   stream_sealed_i,
    input  logic                   stream_clear_i,
    output logic                   head_valid_o,
    output logic [   RowWidth-1:0] head_row_o,
    output logic [  TimeWidth-1:0] head_time_o,
    output logic [NumberWidth-1:0] head_number_o,
    input  logic                   pop_i,
    output logic [     RowWidth:0] bound_o,
    output logic                   done_o,
    output logic                   single_o,
    output logic                   double_o,
    output logic                   seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned RowsPerWord = 4;
  localparam int unsigned NumGroups = NumRows / RowsPerWord;
  localparam int unsigned GroupWidth = $clog2(NumGroups);
  localparam int unsigned EntryWidth = TimeWidth + NumberWidth;
  localparam int unsigned DataWidth = RowsPerWord * EntryWidth;
  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned Depth = NumBanks * NumGroups;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoWidth = $clog2(FifoDepth);

  typedef logic [NumberWidth-1:0] number_t;
  typedef logic [GroupWidth-1:0] group_t;

  typedef struct packed {
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } entry_t;

  typedef struct packed {
    logic [RowWidth-1:0]  row;
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } item_t;

  // Store and stream pointers, triplicated
  typedef struct packed {
    logic                 open;
    logic [BankWidth-1:0] open_bank;
    group_t               open_group;
    logic                 seal;
    logic [GroupWidth:0]  next_group;
    logic                 stopped;
    logic                 read_valid;
    group_t               read_group;
    logic                 word_valid;
    group_t               word_group;
    logic [FifoWidth-1:0] head;
    logic [FifoWidth:0]   count;
  } store_ctrl_t;

  store_ctrl_t                              ctrl_q;
  store_ctrl_t                              ctrl_d;
  entry_t      [RowsPerWord-1:0]            open_entries_q;
  logic        [   NumBanks-1:0][NumRows-1:0] present_q;
  item_t       [  FifoDepth-1:0]            fifo_q;
  logic        [  CodeWidth-1:0]            read_code;
  logic        [  CodeWidth-1:0]            word_q;

  hsl_tmr_reg #(
      .Width($bits(store_ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(seu_o)
  );

  // Write side: rows of one group gather in flops, and the group's word is written once, when a row of
  // another group arrives or the column is sealed
  logic   write_same;
  logic   flush;
  group_t write_group;

  assign write_group = write_row_i[RowWidth-1:RowWidth-GroupWidth];
  assign write_same = ctrl_q.open && ctrl_q.open_bank == write_bank_i &&
                      ctrl_q.open_group == write_group;
  assign flush = ctrl_q.open && ((write_i && !write_same) || ctrl_q.seal);

  logic [DataWidth-1:0]  open_data;
  logic [CheckWidth-1:0] open_check;

  assign open_data = open_entries_q;

  hsl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (open_data),
      .check_o(open_check)
  );

  // Clear the other rows when a group opens, so that every bit of a word written is known
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      for (int slot = 0; slot < RowsPerWord; slot++) begin
        if (write_row_i[1:0] == 2'(slot)) begin
          open_entries_q[slot] <= '{time_rel: write_time_i, number: write_number_i};
        end else if (!write_same) begin
          open_entries_q[slot] <= '0;
        end
      end
    end
  end

  // Present rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      if (stream_clear_i) present_q[stream_bank_i] <= '0;
      if (write_i) present_q[write_bank_i][write_row_i] <= 1'b1;
    end
  end

  // Next present group of the streamed bank, at or after the stream position
  logic   [NumGroups-1:0] group_present;
  logic                   found;
  group_t                 found_group;
  logic   [ GroupWidth:0] complete;
  logic                   room;
  logic                   issue;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_present[group] = (|present_q[stream_bank_i][group*RowsPerWord+:RowsPerWord]) &&
                             (GroupWidth + 1)'(group) >= ctrl_q.next_group;
    end
    found = 1'b0;
    found_group = '0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (group_present[group]) begin
        found = 1'b1;
        found_group = group_t'(group);
      end
    end
  end

  // Groups below the open group of the streamed bank are complete, and all are once it is sealed
  always_comb begin
    if (ctrl_q.open && ctrl_q.open_bank == stream_bank_i) begin
      complete = {1'b0, ctrl_q.open_group};
    end else if (stream_sealed_i) begin
      complete = (GroupWidth + 1)'(NumGroups);
    end else begin
      complete = '0;
    end
  end

  // Keep room in the queue for every word in flight and the one asked for
  always_comb begin
    logic [FifoWidth+1:0] taken;
    taken = (FifoWidth + 2)'(ctrl_q.count) +
            (FifoWidth + 2)'(RowsPerWord) * (FifoWidth + 2)'(32'(ctrl_q.read_valid) +
                                                               32'(ctrl_q.word_valid) + 1);
    room = taken <= (FifoWidth + 2)'(FifoDepth);
  end

  assign issue = stream_start_i && !ctrl_q.stopped && found && {1'b0, found_group} < complete &&
                 !flush && room;

  hsl_ram_sp #(
      .Depth(Depth),
      .Width(CodeWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (flush || issue),
      .we_i   (flush),
      .addr_i (flush ? AddrWidth'({ctrl_q.open_bank, ctrl_q.open_group}) :
                       AddrWidth'({stream_bank_i, found_group})),
      .wdata_i({open_check, open_data}),
      .rdata_o(read_code)
  );

  // Register the word read, then decode it
  always_ff @(posedge clk_i) begin
    if (ctrl_q.read_valid) word_q <= read_code;
  end

  logic [DataWidth-1:0] word_data;
  logic                 word_single;
  logic                 word_double;
  logic                 word_used;

  hsl_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .data_i  (word_q[DataWidth-1:0]),
      .check_i (word_q[CodeWidth-1:DataWidth]),
      .data_o  (word_data),
      .single_o(word_single),
      .double_o(word_double)
  );

  // A word is counted only while the stream runs. The first word with a double error stops it, and
  // the words after it are read but neither counted nor passed on.
  assign word_used = ctrl_q.word_valid && !ctrl_q.stopped;

  logic   [RowsPerWord-1:0] word_present;
  entry_t [RowsPerWord-1:0] word_entries;
  logic   [  FifoWidth:0]   pushed;

  assign word_present = present_q[stream_bank_i][ctrl_q.word_group*RowsPerWord+:RowsPerWord];
  assign word_entries = word_data;

  always_comb begin
    pushed = '0;
    if (word_used && !word_double) begin
      for (int slot = 0; slot < RowsPerWord; slot++) pushed = pushed + (FifoWidth + 1)'(word_present[slot]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_used && !word_double) begin
      logic [FifoWidth-1:0] tail;
      tail = ctrl_q.head + FifoWidth'(ctrl_q.count);
      for (int slot = 0; slot < RowsPerWord; slot++) begin
        if (word_present[slot]) begin
          fifo_q[tail] <= '{
              row: {ctrl_q.word_group, 2'(slot)},
              time_rel: word_entries[slot].time_rel,
              number: word_entries[slot].number
          };
          tail = tail + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_o <= 1'b0;
      double_o <= 1'b0;
    end else begin
      single_o <= word_used && word_single;
      double_o <= word_used && word_double;
    end
  end

  // Next pointers
  always_comb begin
    logic [GroupWidth:0] reach;
    reach = found ? {1'b0, found_group} : (GroupWidth + 1)'(NumGroups);
    if (complete < reach) reach = complete;
    ctrl_d = ctrl_q;
    ctrl_d.seal = seal_i;
    if (write_i) begin
      ctrl_d.open = 1'b1;
      ctrl_d.open_bank = write_bank_i;
      ctrl_d.open_group = write_group;
    end else if (flush) begin
      ctrl_d.open = 1'b0;
    end

    ctrl_d.read_valid = issue;
    ctrl_d.read_group = found_group;
    ctrl_d.word_valid = ctrl_q.read_valid;
    ctrl_d.word_group = ctrl_q.read_group;

    if (issue) begin
      ctrl_d.next_group = {1'b0, found_group} + 1'b1;
    end else if (stream_start_i && !ctrl_q.stopped) begin
      if (reach > ctrl_q.next_group) ctrl_d.next_group = reach;
    end
    if (word_used && word_double) ctrl_d.stopped = 1'b1;

    ctrl_d.count = ctrl_q.count + pushed - (FifoWidth + 1)'(pop_i);
    if (pop_i) ctrl_d.head = ctrl_q.head + 1'b1;

    if (stream_clear_i) begin
      ctrl_d.next_group = '0;
      ctrl_d.stopped = 1'b0;
      ctrl_d.head = '0;
      ctrl_d.count = '0;
    end
  end

  // Rows below the bound have been passed on or are absent
  always_comb begin
    logic [GroupWidth:0] oldest;
    if (ctrl_q.word_valid) begin
      oldest = {1'b0, ctrl_q.word_group};
    end else if (ctrl_q.read_valid) begin
      oldest = {1'b0, ctrl_q.read_group};
    end else begin
      oldest = ctrl_q.next_group;
    end
    bound_o = ctrl_q.stopped ? (RowWidth + 1)'(NumRows) : {oldest, 2'b00};
  end

  assign done_o = stream_sealed_i && (ctrl_q.stopped || ctrl_q.next_group == (GroupWidth + 1)'(NumGroups)) &&
                  !ctrl_q.read_valid && !ctrl_q.word_valid;

  always_comb begin
    item_t head;
    head = fifo_q[ctrl_q.head];
    head_valid_o = ctrl_q.count != '0;
    head_row_o = head.row;
    head_time_o = head.time_rel;
    head_number_o = head.number;
  end

  `HSL_ASSERT_NEVER(PopWhenEmpty, pop_i && ctrl_q.count == '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(QueueOverflow, 32'(ctrl_q.count) + 32'(pushed) > FifoDepth, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(SealIntoOpenGroup, write_i && write_same && ctrl_q.seal, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RowsOutOfOrder,
                    write_i && ctrl_q.open && ctrl_q.open_bank == write_bank_i &&
                    write_group < ctrl_q.open_group, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StoreKnown, {write_i, seal_i, pop_i, stream_clear_i}, clk_i, rst_ni)

endmodule
