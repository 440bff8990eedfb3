// Occupancy histogram of one bus

module hsl_histogram
  import hsl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          accepted_i,
    input  logic      [LocalColWidth-1:0] col_i,
    input  logic                          count_enable_i,
    input  logic                          flush_i,
    input  logic                          clear_i,
    input  logic      [LocalColWidth-1:0] read_col_i,
    output logic      [ HistBinWidth-1:0] rdata_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBins = ColsPerBus;

  // Hits of the current column, held until the bus moves on
  logic                        hit;
  logic                        column_change;
  logic                        release_pending;
  logic [   LocalColWidth-1:0] pending_col_q;
  logic [HistPendingWidth-1:0] pending_q;

  // Bin update, one per cycle at most, selected in one stage and added in the next
  logic                        write_q;
  logic [   LocalColWidth-1:0] write_col_q;
  logic [HistPendingWidth-1:0] write_amount_q;
  logic [    HistBinWidth-1:0] write_bin_q;
  logic [    HistBinWidth-1:0] bins_q        [NumBins];
  logic [      HistBinWidth:0] sum;
  logic [    HistBinWidth-1:0] sum_saturated;
  logic                        forward;

  assign hit = accepted_i && count_enable_i;
  assign column_change = hit && (pending_q != '0) && (col_i != pending_col_q);
  assign release_pending = (flush_i || column_change) && (pending_q != '0);

  // Take the sum being written when it lands in the bin just selected, and zero after a clear
  assign forward = write_q && (write_col_q == pending_col_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_col_q <= '0;
      pending_q <= '0;
      write_q <= 1'b0;
      write_col_q <= '0;
      write_amount_q <= '0;
      write_bin_q <= '0;
    end else begin
      write_q <= release_pending;
      if (release_pending) begin
        write_col_q <= pending_col_q;
        write_amount_q <= pending_q;
        if (clear_i) begin
          write_bin_q <= '0;
        end else if (forward) begin
          write_bin_q <= sum_saturated;
        end else begin
          write_bin_q <= bins_q[pending_col_q];
        end
      end
      if (flush_i || column_change) begin
        pending_q <= HistPendingWidth'(hit);
      end else if (hit) begin
        pending_q <= pending_q + 1'b1;
      end
      if (hit) begin
        pending_col_q <= col_i;
      end
    end
  end

  // Add to the selected bin with saturation
  assign sum = {1'b0, write_bin_q} + (HistBinWidth + 1)'(write_amount_q);
  assign sum_saturated = sum[HistBinWidth] ? '1 : sum[HistBinWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bin = 0; bin < NumBins; bin++) begin
        bins_q[bin] <= '0;
      end
    end else if (clear_i) begin
      for (int bin = 0; bin < NumBins; bin++) begin
        bins_q[bin] <= '0;
      end
    end else if (write_q) begin
      bins_q[write_col_q] <= sum_saturated;
    end
  end

  // Register the addressed bin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else begin
      rdata_o <= bins_q[read_col_i];
    end
  end

  `HSL_ASSERT(PendingBounded, pending_q <= HistPendingWidth'(NumRows), clk_i, rst_ni)
  `HSL_ASSERT(ColumnsRise, hit && (pending_q != '0) && !flush_i |-> col_i >= pending_col_q, clk_i,
              rst_ni)
  `HSL_ASSERT_KNOWN(ReadKnown, rdata_o, clk_i, rst_ni)
  `HSL_ASSERT(SelectedBinCurrent, write_q |-> write_bin_q == bins_q[write_col_q], clk_i, rst_ni)

endmodule
