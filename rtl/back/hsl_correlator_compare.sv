// Comparison of a bottom cluster with one window band

module hsl_correlator_compare
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  bottom_t                            bottom_i,
    input  logic                               first_pass_i,
    input  logic                               last_pass_i,
    input  logic        [CorrelatorWindow-1:0] entry_valid_i,
    input  top_t        [CorrelatorWindow-1:0] entry_i,
    input  logic        [                 1:0] dt_shift_i,
    output logic                               valid_o,
    output rank_entry_t [CorrelatorWindow-1:0] entries_o,
    output bottom_tag_t                        tag_o,
    output logic                               busy_o
);

  `include "hsl_assert.svh"

  // Range checks and differences
  compare_raw_t [CorrelatorWindow-1:0] raw_d;
  compare_raw_t [CorrelatorWindow-1:0] raw_q;
  logic                                raw_valid_q;
  bottom_tag_t                         raw_tag_q;

  always_comb begin
    for (int entry = 0; entry < CorrelatorWindow; entry++) begin
      logic signed [ ColBoundWidth-1:0] col;
      logic signed [ RowBoundWidth-1:0] row;
      logic signed [TimeBoundWidth-1:0] time_signed;

      col = $signed({2'b00, entry_i[entry].col_half});
      row = $signed({2'b00, entry_i[entry].row_half});
      time_signed = $signed({3'b000, entry_i[entry].time_min});

      raw_d[entry].in_window = entry_valid_i[entry] &&
                               (col >= bottom_i.col_low) && (col <= bottom_i.col_high) &&
                               (row >= bottom_i.row_low) && (row <= bottom_i.row_high) &&
                               (time_signed >= bottom_i.time_low) &&
                               (time_signed <= bottom_i.time_high);
      raw_d[entry].bend = BendWidth'(col - bottom_i.col_key);
      raw_d[entry].dt = (TimeWidth + 1)'(time_signed - $signed({3'b000, bottom_i.time_min}));
      raw_d[entry].dt_offset = DtOffsetWidth'(time_signed - bottom_i.time_low);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q <= raw_d;
    raw_tag_q <= '{
        col_half: bottom_i.col_half,
        row_half: bottom_i.row_half,
        width_class: bottom_i.width_class,
        rt_bin: bottom_i.rt_bin,
        first_pass: first_pass_i,
        last_pass: last_pass_i
    };
  end

  // Magnitudes, bin and ranking key
  rank_entry_t [CorrelatorWindow-1:0] key_d;
  rank_entry_t [CorrelatorWindow-1:0] key_q;
  logic                               key_valid_q;
  bottom_tag_t                        key_tag_q;

  always_comb begin
    for (int entry = 0; entry < CorrelatorWindow; entry++) begin
      logic [BendAbsWidth-1:0] bend_negated;
      logic [   TimeWidth-1:0] dt_negated;
      logic                    bend_negative;
      logic                    dt_negative;

      bend_negated = BendAbsWidth'(-raw_q[entry].bend);
      dt_negated = TimeWidth'(-raw_q[entry].dt);
      bend_negative = raw_q[entry].bend[BendWidth-1];
      dt_negative = raw_q[entry].dt[TimeWidth];

      // Give an entry outside the window a fixed key so that stale fields never reach the tree
      if (raw_q[entry].in_window) begin
        key_d[entry].key.invalid = 1'b0;
        key_d[entry].key.bend_abs = bend_negative ? bend_negated :
                                                    raw_q[entry].bend[BendAbsWidth-1:0];
        key_d[entry].key.dt_abs = dt_negative ? dt_negated : raw_q[entry].dt[TimeWidth-1:0];
        key_d[entry].key.bend_positive = !bend_negative;
        key_d[entry].key.dt_positive = !dt_negative;
        key_d[entry].bend = raw_q[entry].bend;
        key_d[entry].dt_bin = DtBinWidth'(raw_q[entry].dt_offset >> dt_shift_i);
      end else begin
        key_d[entry] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q <= key_d;
    key_tag_q <= raw_tag_q;
  end

  assign valid_o = key_valid_q;
  assign entries_o = key_q;
  assign tag_o = key_tag_q;
  assign busy_o = raw_valid_q || key_valid_q;

  // Sink the bounds used before the comparison
  logic unused_bottom;
  assign unused_bottom = ^{bottom_i.reach_low, bottom_i.reach_high, bottom_i.first_band,
                           bottom_i.last_band};

  `HSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
