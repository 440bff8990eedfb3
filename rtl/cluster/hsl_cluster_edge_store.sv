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
    // Segments of present rows of one bank, in row order
    input  logic [  BankWidth-1:0] stream_bank_i,
    input  logic                   stream_start_i,
    input  logic                   stream_sealed_i,
    input  logic                   stream_clear_i,
    output logic                   head_valid_o,
    output logic [   RowWidth-1:0] head_row_o,
    output logic [   RowWidth-1:0] head_last_o,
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
  localparam int unsigned RowSlotWidth = $clog2(RowsPerWord);
  localparam int unsigned NumGroups = NumRows / RowsPerWord;
  localparam int unsigned GroupWidth = RowWidth - RowSlotWidth;
  localparam int unsigned EntryWidth = TimeWidth + NumberWidth;
  localparam int unsigned DataWidth = RowsPerWord * EntryWidth;
  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned Depth = NumBanks * NumGroups;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoWidth = $clog2(FifoDepth);

  typedef logic [NumberWidth-1:0] number_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [RowSlotWidth-1:0] row_slot_t;

  typedef struct packed {
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } entry_t;

  // A segment is a run of present rows of one word that carry the same number
  typedef struct packed {
    logic [RowWidth-1:0]  row;
    row_slot_t            last_slot;
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } item_t;

  typedef struct packed {
    logic                 valid;
    logic [BankWidth-1:0] bank;
    logic [RowWidth-1:0]  row;
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } write_t;

  // Store and stream pointers, triplicated
  typedef struct packed {
    logic                 open;
    logic [BankWidth-1:0] open_bank;
    group_t               open_group;
    logic                 seal_wait;
    logic                 seal;
    logic                 pick_valid;
    group_t               pick_group;
    logic                 stopped;
    logic                 read_valid;
    group_t               read_group;
    logic                 word_valid;
    group_t               word_group;
    logic                 split_valid;
    group_t               split_group;
    logic [FifoWidth-1:0] head;
    logic [FifoWidth:0]   count;
  } store_ctrl_t;

  store_ctrl_t                                  ctrl_q;
  store_ctrl_t                                  ctrl_d;
  write_t                                       write_q;
  entry_t      [RowsPerWord-1:0]                open_entries_q;
  logic        [RowsPerWord-1:0]                open_rows_q;
  logic        [   NumBanks-1:0][  NumRows-1:0] present_q;
  logic        [   NumBanks-1:0][NumGroups-1:0] pending_q;
  item_t       [  FifoDepth-1:0]                fifo_q;
  logic        [  CodeWidth-1:0]                read_code;
  logic        [  CodeWidth-1:0]                word_q;
  logic        [     RowWidth:0]                bound_q;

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

  // Register the row, so that the earliest-time fold starts from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= '{
          valid: write_i,
          bank: write_bank_i,
          row: write_row_i,
          time_rel: write_time_i,
          number: write_number_i
      };
    end
  end

  // Write side: rows of one group gather in flops, and the group's word is written once, when a row of
  // another group arrives or the column is sealed
  logic write_same;
  logic flush;
  group_t write_group;
  row_slot_t write_slot;

  assign write_group = write_q.row[RowWidth-1:RowSlotWidth];
  assign write_slot = write_q.row[RowSlotWidth-1:0];
  assign write_same = ctrl_q.open && ctrl_q.open_bank == write_q.bank &&
                      ctrl_q.open_group == write_group;
  assign flush = ctrl_q.open && ((write_q.valid && !write_same) || ctrl_q.seal);

  // A row that continues the segment above it keeps the earlier of the two times, so the last row of
  // a segment holds the segment's earliest time
  logic                   write_continues;
  entry_t                 above_entry;
  logic   [TimeWidth-1:0] write_time;

  assign above_entry = open_entries_q[write_slot-1'b1];
  assign write_continues = write_same && write_slot != '0 && open_rows_q[write_slot-1'b1] &&
                           above_entry.number == write_q.number;
  assign write_time = (write_continues && above_entry.time_rel < write_q.time_rel) ?
      above_entry.time_rel : write_q.time_rel;

  logic [ DataWidth-1:0] open_data;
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
    if (write_q.valid) begin
      for (int slot = 0; slot < RowsPerWord; slot++) begin
        if (write_slot == row_slot_t'(slot)) begin
          open_entries_q[slot] <= '{time_rel: write_time, number: write_q.number};
        end else if (!write_same) begin
          open_entries_q[slot] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_rows_q <= '0;
    end else if (write_q.valid) begin
      for (int slot = 0; slot < RowsPerWord; slot++) begin
        if (write_slot == row_slot_t'(slot)) begin
          open_rows_q[slot] <= 1'b1;
        end else if (!write_same) begin
          open_rows_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Present rows, and the groups whose word is written and not yet read
  logic issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      pending_q <= '0;
    end else begin
      if (stream_clear_i) begin
        present_q[stream_bank_i] <= '0;
        pending_q[stream_bank_i] <= '0;
      end
      if (write_q.valid) present_q[write_q.bank][write_q.row] <= 1'b1;
      if (flush) pending_q[ctrl_q.open_bank][ctrl_q.open_group] <= 1'b1;
      if (issue) pending_q[stream_bank_i][ctrl_q.pick_group] <= 1'b0;
    end
  end

  // Lowest pending group, found in a tree of pairs
  function automatic logic [GroupWidth:0] first_pending(input logic [NumGroups-1:0] groups);
    logic   [NumGroups-1:0] found;
    group_t [NumGroups-1:0] index_at;
    found = groups;
    for (int group = 0; group < NumGroups; group++) index_at[group] = group_t'(group);
    for (int width = NumGroups / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        index_at[index] = found[2*index] ? index_at[2*index] : index_at[2*index+1];
        found[index] = found[2*index] || found[2*index+1];
      end
    end
    return {found[0], index_at[0]};
  endfunction

  // The pick of the next group is registered. Both candidates, with and without the group that is read
  // now, come from flops, and the read only selects between them.
  logic [NumGroups-1:0] stream_pending;
  logic [ GroupWidth:0] pick_all;
  logic [ GroupWidth:0] pick_after;
  logic                 room;

  assign stream_pending = pending_q[stream_bank_i];
  assign pick_all = first_pending(stream_pending);
  assign pick_after = first_pending(stream_pending & ~(NumGroups'(1) << ctrl_q.pick_group));

  // Keep room in the queue for every word in flight and the one asked for
  always_comb begin
    logic [FifoWidth+1:0] taken;
    taken = (FifoWidth + 2)'(ctrl_q.count) +
            (FifoWidth + 2)'(RowsPerWord) * (FifoWidth + 2)'(32'(ctrl_q.read_valid) +
                                                               32'(ctrl_q.word_valid) +
                                                               32'(ctrl_q.split_valid) + 1);
    room = taken <= (FifoWidth + 2)'(FifoDepth);
  end

  assign issue = !ctrl_q.stopped && ctrl_q.pick_valid && !flush && room;

  hsl_ram_sp #(
      .Depth(Depth),
      .Width(CodeWidth)
  ) u_ram (
      .clk_i(clk_i),
      .req_i(flush || issue),
      .we_i(flush),
      .addr_i (flush ? AddrWidth'({ctrl_q.open_bank, ctrl_q.open_group}) :
                       AddrWidth'({stream_bank_i, ctrl_q.pick_group})),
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
  logic                 word_good;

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
  assign word_good = word_used && !word_double;

  // Register the decoded word with its present rows
  entry_t [RowsPerWord-1:0] split_entries_q;
  logic   [RowsPerWord-1:0] split_present_q;

  always_ff @(posedge clk_i) begin
    if (word_good) begin
      split_entries_q <= word_data;
      split_present_q <= present_q[stream_bank_i][ctrl_q.word_group*RowsPerWord+:RowsPerWord];
    end
  end

  // Split the word into segments
  logic [RowsPerWord-1:0] joins_above;
  logic [RowsPerWord-1:0] segment_end;
  row_slot_t [RowsPerWord-1:0] segment_start;
  logic [FifoWidth:0] pushed;

  always_comb begin
    joins_above = '0;
    for (int slot = 1; slot < RowsPerWord; slot++) begin
      joins_above[slot] = split_present_q[slot] && split_present_q[slot-1] &&
                          split_entries_q[slot].number == split_entries_q[slot-1].number;
    end
    for (int slot = 0; slot < RowsPerWord; slot++) begin
      segment_end[slot]   = ctrl_q.split_valid && split_present_q[slot];
      segment_start[slot] = row_slot_t'(slot);
    end
    for (int slot = 0; slot < RowsPerWord - 1; slot++) begin
      if (joins_above[slot+1]) segment_end[slot] = 1'b0;
    end
    for (int slot = 1; slot < RowsPerWord; slot++) begin
      if (joins_above[slot]) segment_start[slot] = segment_start[slot-1];
    end
    pushed = '0;
    for (int slot = 0; slot < RowsPerWord; slot++) begin
      pushed = pushed + (FifoWidth + 1)'(segment_end[slot]);
    end
  end

  // Place each segment after the segments of the word above it
  logic [RowsPerWord-1:0][FifoWidth-1:0] segment_at;

  always_comb begin
    logic [FifoWidth-1:0] tail;
    tail = ctrl_q.head + FifoWidth'(ctrl_q.count);
    for (int slot = 0; slot < RowsPerWord; slot++) begin
      segment_at[slot] = tail;
      if (segment_end[slot]) tail = tail + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RowsPerWord; slot++) begin
      if (segment_end[slot]) begin
        fifo_q[segment_at[slot]] <= '{
            row: {ctrl_q.split_group, segment_start[slot]},
            last_slot: row_slot_t'(slot),
            time_rel: split_entries_q[slot].time_rel,
            number: split_entries_q[slot].number
        };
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
    ctrl_d = ctrl_q;
    ctrl_d.seal_wait = seal_i;
    ctrl_d.seal = ctrl_q.seal_wait;
    if (write_q.valid) begin
      ctrl_d.open = 1'b1;
      ctrl_d.open_bank = write_q.bank;
      ctrl_d.open_group = write_group;
    end else if (flush) begin
      ctrl_d.open = 1'b0;
    end

    // A pick is made only while the stream runs, so the bank can change while it is stopped
    ctrl_d.pick_valid  = stream_start_i && (issue ? pick_after[GroupWidth] : pick_all[GroupWidth]);
    ctrl_d.pick_group  = issue ? pick_after[GroupWidth-1:0] : pick_all[GroupWidth-1:0];
    ctrl_d.read_valid  = issue;
    ctrl_d.read_group  = ctrl_q.pick_group;
    ctrl_d.word_valid  = ctrl_q.read_valid;
    ctrl_d.word_group  = ctrl_q.read_group;
    ctrl_d.split_valid = word_good;
    ctrl_d.split_group = ctrl_q.word_group;
    if (word_used && word_double) ctrl_d.stopped = 1'b1;

    ctrl_d.count = ctrl_q.count + pushed - (FifoWidth + 1)'(pop_i);
    if (pop_i) ctrl_d.head = ctrl_q.head + 1'b1;

    if (stream_clear_i) begin
      ctrl_d.pick_valid = 1'b0;
      ctrl_d.stopped = 1'b0;
      ctrl_d.head = '0;
      ctrl_d.count = '0;
    end
  end

  // Rows below the bound have been passed on or are absent. The bound is registered, one cycle late,
  // which only delays the end of a run.
  logic write_busy;
  logic open_busy;

  assign write_busy = write_q.valid && write_q.bank == stream_bank_i;
  assign open_busy  = ctrl_q.open && ctrl_q.open_bank == stream_bank_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      logic [GroupWidth:0] oldest;
      if (ctrl_q.split_valid) begin
        oldest = {1'b0, ctrl_q.split_group};
      end else if (ctrl_q.word_valid) begin
        oldest = {1'b0, ctrl_q.word_group};
      end else if (ctrl_q.read_valid) begin
        oldest = {1'b0, ctrl_q.read_group};
      end else if (pick_all[GroupWidth]) begin
        oldest = {1'b0, pick_all[GroupWidth-1:0]};
      end else if (open_busy) begin
        oldest = {1'b0, ctrl_q.open_group};
      end else if (write_busy) begin
        oldest = {1'b0, write_group};
      end else if (stream_sealed_i) begin
        oldest = (GroupWidth + 1)'(NumGroups);
      end else begin
        oldest = '0;
      end
      if (stream_clear_i) begin
        bound_q <= '0;
      end else begin
        bound_q <= ctrl_q.stopped ? (RowWidth + 1)'(NumRows) : {oldest, RowSlotWidth'(0)};
      end
    end
  end

  assign bound_o = bound_q;

  assign done_o = stream_sealed_i && !write_busy && !open_busy &&
                  (ctrl_q.stopped || !(|stream_pending)) &&
                  !ctrl_q.read_valid && !ctrl_q.word_valid && !ctrl_q.split_valid;

  always_comb begin
    item_t head;
    head = fifo_q[ctrl_q.head];
    head_valid_o = ctrl_q.count != '0;
    head_row_o = head.row;
    head_last_o = {head.row[RowWidth-1:RowSlotWidth], head.last_slot};
    head_time_o = head.time_rel;
    head_number_o = head.number;
  end

  `HSL_ASSERT_NEVER(PopWhenEmpty, pop_i && ctrl_q.count == '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(QueueOverflow, 32'(ctrl_q.count) + 32'(pushed) > FifoDepth, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(SealIntoOpenGroup, write_q.valid && write_same && ctrl_q.seal, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      RowsOutOfOrder,
      write_q.valid && ctrl_q.open && ctrl_q.open_bank == write_q.bank && write_group < ctrl_q.open_group,
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PickNotPending,
                    ctrl_q.pick_valid && !stream_pending[ctrl_q.pick_group] && !stream_clear_i,
                    clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StoreKnown, {write_i, seal_i, pop_i, stream_start_i, stream_clear_i}, clk_i,
                    rst_ni)

endmodule
