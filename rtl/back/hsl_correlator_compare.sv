// Comparison of a bottom cluster with the window bands

module hsl_correlator_compare
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    localparam int unsigned Entries = WindowEntries
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  bottom_t                   bottom_i,
    input  logic        [Entries-1:0] entry_valid_i,
    input  top_t        [Entries-1:0] entry_i,
    input  logic        [        1:0] dt_shift_i,
    output logic                      valid_o,
    output rank_entry_t [Entries-1:0] entries_o,
    output bottom_tag_t               tag_o,
    output logic                      busy_o
);

  `include "hsl_assert.svh"

  // Range checks, differences in both directions and the ranking key
  rank_entry_t [Entries-1:0] key_d;
  rank_entry_t [Entries-1:0] key_q;
  logic                      key_valid_q;
  bottom_tag_t               key_tag_q;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      logic signed [ ColBoundWidth-1:0] col;
      logic signed [ RowBoundWidth-1:0] row;
      logic signed [TimeBoundWidth-1:0] time_signed;
      logic                             in_window;
      logic        [     BendWidth-1:0] bend;
      logic        [  BendAbsWidth-1:0] bend_reversed;
      logic        [       TimeWidth:0] dt;
      logic        [     TimeWidth-1:0] dt_reversed;
      logic        [ DtOffsetWidth-1:0] dt_offset;
      logic                             bend_negative;
      logic                             dt_negative;

      col = $signed({2'b00, entry_i[entry].col_half});
      row = $signed({2'b00, entry_i[entry].row_half});
      time_signed = $signed({3'b000, entry_i[entry].time_min});

      in_window = entry_valid_i[entry] &&
                  (col >= bottom_i.col_low) && (col <= bottom_i.col_high) &&
                  (row >= bottom_i.row_low) && (row <= bottom_i.row_high) &&
                  (time_signed >= bottom_i.time_low) && (time_signed <= bottom_i.time_high);

      // Subtract both ways side by side so that the magnitude is a selection, not a second add
      bend = BendWidth'(col - bottom_i.col_key);
      bend_reversed = BendAbsWidth'(bottom_i.col_key - col);
      dt = (TimeWidth + 1)'(time_signed - $signed({3'b000, bottom_i.time_min}));
      dt_reversed = TimeWidth'($signed({3'b000, bottom_i.time_min}) - time_signed);
      dt_offset = DtOffsetWidth'(time_signed - bottom_i.time_low);
      bend_negative = bend[BendWidth-1];
      dt_negative = dt[TimeWidth];

      // Give an entry outside the window a fixed key so that stale fields never reach the tree
      if (in_window) begin
        key_d[entry].key.invalid = 1'b0;
        key_d[entry].key.bend_abs = bend_negative ? bend_reversed : bend[BendAbsWidth-1:0];
        key_d[entry].key.dt_abs = dt_negative ? dt_reversed : dt[TimeWidth-1:0];
        key_d[entry].key.bend_positive = !bend_negative;
        key_d[entry].key.dt_positive = !dt_negative;
        key_d[entry].bend = bend;
        key_d[entry].dt_bin = DtBinWidth'(dt_offset >> dt_shift_i);
      end else begin
        key_d[entry] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q <= key_d;
    key_tag_q <= '{
        col_half: bottom_i.col_half,
        row_half: bottom_i.row_half,
        width_class: bottom_i.width_class,
        rt_bin: bottom_i.rt_bin
    };
  end

  assign valid_o = key_valid_q;
  assign entries_o = key_q;
  assign tag_o = key_tag_q;
  assign busy_o = key_valid_q;

  // Sink the bounds used before the comparison
  logic unused_bottom;
  assign unused_bottom = ^{bottom_i.reach_low, bottom_i.reach_high, bottom_i.bands};

  `HSL_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
