// Time correction

module hsl_time_corr
  import hsl_pkg::*;
#(
    parameter int unsigned Layer = 0,
    parameter bit TimeWalkEnable = 1'b1
) (
    input  logic                           clk_i,
    input  logic       [              2:0] rst_tmr_ni,
    input  logic                           rst_ni,
    input  logic                           window_idle_i,
    input  tc_access_t                     access_i,
    output logic       [              7:0] rdata_o,
    input  logic       [BusesPerLayer-1:0] valid_i,
    input  hit_t       [BusesPerLayer-1:0] hit_i,
    output logic       [BusesPerLayer-1:0] valid_o,
    output timed_hit_t [BusesPerLayer-1:0] hit_o,
    output logic                           seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned EntryWidth = 8;
  localparam int unsigned TimeWalkEntries = 1 << TotWidth;
  localparam int unsigned OffsetEntries = NumCols / 8;
  localparam int unsigned TimeWalkIndexWidth = TotWidth;
  localparam int unsigned OffsetIndexWidth = $clog2(OffsetEntries);
  localparam int unsigned GroupsPerBus = ColsPerBus / 8;
  localparam int unsigned GroupWidth = $clog2(GroupsPerBus);
  localparam int unsigned DiffWidth = TimeWidth + 2;

  // Two writes wait at most: the fastest I2C transfer delivers one word every 432 cycles, and
  // a window with its drain and a watchdog guard keeps the tables busy for at most 783 cycles.
  localparam int unsigned QueueDepth = 2;

  typedef struct packed {
    logic                        pending;
    logic                        is_offset;
    logic [OffsetIndexWidth-1:0] index;
    logic [EntryWidth-1:0]       wdata;
  } write_entry_t;

  typedef struct packed {write_entry_t [QueueDepth-1:0] entry;} write_queue_t;

  // Queue table writes until no window is open
  write_queue_t       queue_q;
  write_queue_t       queue_d;
  write_queue_t       queue_shifted;
  logic               placed;
  write_entry_t       write_q;
  logic               write_match;
  logic               apply;
  logic         [2:0] tmr_mismatch;

  assign write_match = access_i.we && (access_i.layer == 1'(Layer));
  assign write_q = queue_q.entry[0];
  assign apply = write_q.pending && window_idle_i;

  // Apply the head, then append the new write behind the last waiting one
  always_comb begin
    queue_shifted = queue_q;
    if (apply) begin
      for (int place = 0; place < QueueDepth - 1; place++) begin
        queue_shifted.entry[place] = queue_q.entry[place+1];
      end
      queue_shifted.entry[QueueDepth-1] = '0;
    end

    queue_d = queue_shifted;
    placed  = 1'b0;
    for (int place = 0; place < QueueDepth; place++) begin
      if (write_match && !placed && !queue_shifted.entry[place].pending) begin
        queue_d.entry[place] = '{
            pending: 1'b1,
            is_offset: access_i.is_offset,
            index: access_i.index,
            wdata: access_i.wdata
        };
        placed = 1'b1;
      end
    end
  end

  hsl_tmr_reg #(
      .Width($bits(write_queue_t))
  ) u_write (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(tmr_mismatch[0])
  );

  // Hold the offset table
  logic [OffsetEntries-1:0][EntryWidth-1:0] offset_q;
  logic [OffsetEntries-1:0]                 offset_mismatch;

  for (genvar entry = 0; entry < OffsetEntries; entry++) begin : g_offset
    hsl_tmr_reg #(
        .Width(EntryWidth)
    ) u_entry (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (apply && write_q.is_offset && (write_q.index == OffsetIndexWidth'(entry))),
        .d_i       (write_q.wdata),
        .q_o       (offset_q[entry]),
        .mismatch_o(offset_mismatch[entry])
    );
  end

  assign tmr_mismatch[1] = |offset_mismatch;

  // Hold the time-walk table, which reads as zero when absent
  logic [TimeWalkEntries-1:0][EntryWidth-1:0] time_walk_q;

  if (TimeWalkEnable) begin : g_time_walk
    logic [TimeWalkEntries-1:0] time_walk_mismatch;

    for (genvar entry = 0; entry < TimeWalkEntries; entry++) begin : g_entry
      hsl_tmr_reg #(
          .Width(EntryWidth)
      ) u_entry (
          .clk_i(clk_i),
          .rst_ni(rst_tmr_ni),
          .en_i      (apply && !write_q.is_offset &&
                    (write_q.index[TimeWalkIndexWidth-1:0] == TimeWalkIndexWidth'(entry))),
          .d_i(write_q.wdata),
          .q_o(time_walk_q[entry]),
          .mismatch_o(time_walk_mismatch[entry])
      );
    end

    assign tmr_mismatch[2] = |time_walk_mismatch;
  end else begin : g_no_time_walk
    assign time_walk_q = '0;
    assign tmr_mismatch[2] = 1'b0;
  end

  // Read back the addressed entry
  // The read leaves from a flop, one cycle after the address, so that the access port does not
  // answer in the same cycle across the unit boundary. The address is held for many cycles
  // before an I2C read, so the extra cycle is never seen.
  logic [7:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else begin
      rdata_q <= access_i.is_offset ? offset_q[access_i.index]
                                    : time_walk_q[access_i.index[TimeWalkIndexWidth-1:0]];
    end
  end

  assign rdata_o = rdata_q;

  // Subtract the time walk, then the column-group offset, and clamp
  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_lane
    logic                         walk_valid_q;
    logic        [  ColWidth-1:0] walk_col_q;
    logic        [  RowWidth-1:0] walk_row_q;
    logic        [  TotWidth-1:0] walk_tot_q;
    logic signed [ DiffWidth-1:0] walk_diff_q;
    logic signed [EntryWidth-1:0] offset;
    logic signed [ DiffWidth-1:0] time_diff;
    logic        [ TimeWidth-1:0] time_clamped;
    logic        [GroupWidth-1:0] group;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_valid_q <= 1'b0;
        walk_col_q   <= '0;
        walk_row_q   <= '0;
        walk_tot_q   <= '0;
        walk_diff_q  <= '0;
      end else begin
        walk_valid_q <= valid_i[bus];
        walk_col_q   <= hit_i[bus].col;
        walk_row_q   <= hit_i[bus].row;
        walk_tot_q   <= hit_i[bus].tot;
        walk_diff_q  <= DiffWidth'(hit_i[bus].toa) - DiffWidth'(time_walk_q[hit_i[bus].tot]);
      end
    end

    // The intake range check leaves only this bus's eight column groups
    assign group = walk_col_q[LocalColWidth-1:3];
    assign offset = offset_q[{LaneWidth'(bus), group}];
    assign time_diff = walk_diff_q - DiffWidth'(offset);

    always_comb begin
      if (time_diff < 0) begin
        time_clamped = '0;
      end else if (time_diff[DiffWidth-2:TimeWidth] != '0) begin
        time_clamped = '1;
      end else begin
        time_clamped = time_diff[TimeWidth-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_o[bus] <= 1'b0;
        hit_o[bus]   <= '0;
      end else begin
        valid_o[bus] <= walk_valid_q;
        hit_o[bus] <= '{
            col: walk_col_q,
            row: walk_row_q,
            time_rel: time_clamped,
            tot: walk_tot_q
        };
      end
    end

    `HSL_ASSERT(InOwnColumns,
                walk_valid_q |-> walk_col_q[ColWidth-1:LocalColWidth] == LaneWidth'(bus), clk_i,
                rst_ni)
  end

  assign seu_o = |tmr_mismatch;

  `HSL_ASSERT_NEVER(WriteOverrun, write_match && queue_shifted.entry[QueueDepth-1].pending, clk_i,
                    rst_ni)
  `HSL_COVER(QueueFull, write_match && queue_shifted.entry[QueueDepth-2].pending, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, valid_o, clk_i, rst_ni)

endmodule
