// Correlator window of top clusters in row bands

module hsl_correlator_window
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            write_i,
    input  logic        [     NumBands-1:0] write_bands_i,
    input  top_t                            write_top_i,
    input  logic                            second_write_i,
    input  logic        [     NumBands-1:0] second_bands_i,
    input  top_t                            second_top_i,
    input  logic                            bound_load_i,
    input  logic signed [ColBoundWidth-1:0] bound_i,
    output logic signed [ColBoundWidth-1:0] evict_below_o,
    output logic        [     NumBands-1:0] free_any_o,
    output logic        [     NumBands-1:0] free_two_o,
    output logic                            settled_o,
    output logic        [WindowEntries-1:0] read_valid_o,
    output top_t        [WindowEntries-1:0] read_top_o
);

  `include "hsl_assert.svh"

  localparam int unsigned IndexWidth = $clog2(CorrelatorWindow);
  localparam logic signed [ColBoundWidth-1:0] LowestBound = {1'b1, {(ColBoundWidth - 1) {1'b0}}};

  // Eviction bound: no later bottom reaches a top below it
  logic signed [ColBoundWidth-1:0] evict_below_q;
  logic                            bound_raise;
  logic                            bound_moved_q;

  assign bound_raise = bound_load_i && (bound_i > evict_below_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_below_q <= LowestBound;
      bound_moved_q <= 1'b0;
    end else if (flush_i) begin
      evict_below_q <= LowestBound;
      bound_moved_q <= 1'b0;
    end else begin
      if (bound_raise) begin
        evict_below_q <= bound_i;
      end
      bound_moved_q <= bound_raise;
    end
  end

  assign evict_below_o = evict_below_q;

  // The behind flags lag the bound by one cycle, so nothing is dropped until they have caught up
  assign settled_o = !bound_moved_q;

  // Bands
  logic [NumBands-1:0][CorrelatorWindow-1:0] valid_q;
  logic [NumBands-1:0][CorrelatorWindow-1:0] behind_q;
  top_t [NumBands-1:0][CorrelatorWindow-1:0] top_q;

  for (genvar band = 0; band < NumBands; band++) begin : g_band
    logic [CorrelatorWindow-1:0] free;
    logic [CorrelatorWindow-1:0] free_below;
    logic [CorrelatorWindow-1:0] free_later;
    logic [      IndexWidth-1:0] free_index;
    logic [      IndexWidth-1:0] later_index;
    logic [      IndexWidth-1:0] second_index;
    logic                        band_write;
    logic                        second_band_write;

    // Find the lowest free entry, and the lowest one above it for the second write
    assign free = ~valid_q[band] | behind_q[band];

    // Prefix OR in log steps, so the second index costs no long chain
    always_comb begin
      logic [CorrelatorWindow-1:0] prefix;
      prefix = free;
      for (int step = 1; step < CorrelatorWindow; step = step * 2) begin
        prefix = prefix | (prefix << step);
      end
      free_below = prefix << 1;
    end

    assign free_later = free & free_below;

    always_comb begin
      free_index  = '0;
      later_index = '0;
      for (int entry = CorrelatorWindow - 1; entry >= 0; entry--) begin
        if (free[entry]) begin
          free_index = IndexWidth'(entry);
        end
        if (free_later[entry]) begin
          later_index = IndexWidth'(entry);
        end
      end
    end

    assign free_any_o[band] = |free;
    assign free_two_o[band] = |free_later;
    assign band_write = write_i && write_bands_i[band] && (|free);
    assign second_band_write = second_write_i && second_bands_i[band] &&
                               (band_write ? (|free_later) : (|free));
    assign second_index = band_write ? later_index : free_index;

    // Write, free and mark the entries behind the bound
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[band]  <= '0;
        behind_q[band] <= '0;
      end else if (flush_i) begin
        valid_q[band]  <= '0;
        behind_q[band] <= '0;
      end else begin
        for (int entry = 0; entry < CorrelatorWindow; entry++) begin
          if ((band_write && (free_index == IndexWidth'(entry))) ||
              (second_band_write && (second_index == IndexWidth'(entry)))) begin
            valid_q[band][entry]  <= 1'b1;
            behind_q[band][entry] <= 1'b0;
          end else begin
            valid_q[band][entry] <= valid_q[band][entry] && !behind_q[band][entry];
            behind_q[band][entry] <= ($signed(
                {2'b00, top_q[band][entry].col_half}
            ) < evict_below_q);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (band_write) begin
        top_q[band][free_index] <= write_top_i;
      end
      if (second_band_write) begin
        top_q[band][second_index] <= second_top_i;
      end
    end

    `HSL_ASSERT_NEVER(WriteWithoutRoom, write_i && write_bands_i[band] && !(|free) && !settled_o,
                      clk_i, rst_ni)
    `HSL_ASSERT_NEVER(SecondWriteWithoutRoom,
                      second_write_i && second_bands_i[band] && !second_band_write && !settled_o,
                      clk_i, rst_ni)
  end

  // Every band is read by the comparison
  assign read_valid_o = valid_q;
  assign read_top_o   = top_q;

  `HSL_COVER(BandFull, !free_any_o[0], clk_i, rst_ni)

endmodule
