// Hit intake lane

module hsl_intake
  import hsl_pkg::*;
#(
    parameter int unsigned Bus = 0,
    localparam int unsigned NumRejectCauses = 6
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            hit_valid_i,
    input  hit_word_t                       hit_data_i,
    input  logic                            slot_open_i,
    input  logic                            slot_first_i,
    input  logic                            flush_i,
    input  logic      [ WindowLenWidth-1:0] hit_cap_i,
    output logic                            valid_o,
    output hit_t                            hit_o,
    output logic                            received_o,
    output logic      [NumRejectCauses-1:0] reject_o,
    output hit_word_t                       raw_o,
    output logic                            accepted_o
);

  `include "hsl_assert.svh"

  localparam int unsigned PixelWidth = ColWidth + RowWidth;

  typedef enum int unsigned {
    CauseWindow    = 0,
    CauseParity    = 1,
    CauseRange     = 2,
    CauseDuplicate = 3,
    CauseOrder     = 4,
    CauseCap       = 5
  } cause_index_e;

  // Align the bus word with its slot
  logic      pin_valid_q;
  hit_word_t pin_word_q;
  logic      word_valid_q;
  hit_t      word_q;
  logic      parity_ok_q;
  logic      range_ok_q;
  logic [1:0] word_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
      pin_word_q <= '0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      parity_ok_q <= 1'b0;
      range_ok_q <= 1'b0;
      word_tail_q <= '0;
    end else begin
      pin_valid_q <= hit_valid_i;
      pin_word_q <= hit_data_i;
      word_valid_q <= pin_valid_q;
      word_q <= '{
          col: pin_word_q.col,
          row: pin_word_q.row,
          toa: pin_word_q.toa,
          tot: pin_word_q.tot
      };
      parity_ok_q <= !(^pin_word_q);
      range_ok_q <= (pin_word_q.col[ColWidth-1:LocalColWidth] == LaneWidth'(Bus));
      word_tail_q <= {pin_word_q.parity, pin_word_q.spare};
    end
  end

  // Check against the previous accepted word, which is the held word
  hit_t                       held_q;
  logic                       held_valid_q;
  logic [ WindowLenWidth-1:0] accepted_count_q;
  logic                       has_previous;
  logic [     PixelWidth-1:0] pixel;
  logic [     PixelWidth-1:0] held_pixel;
  logic                       received;
  logic                       checked;
  logic                       duplicate;
  logic                       order_ok;
  logic                       cap_ok;
  logic                       accept;
  logic                       merge;
  logic                       emit;
  logic [ WindowLenWidth-1:0] accepted_base;
  logic [NumRejectCauses-1:0] reject;

  assign pixel = {word_q.col, word_q.row};
  assign held_pixel = {held_q.col, held_q.row};
  assign has_previous = held_valid_q && !slot_first_i;
  assign accepted_base = slot_first_i ? '0 : accepted_count_q;

  assign received = word_valid_q && slot_open_i;
  assign checked = received && parity_ok_q && range_ok_q;
  assign duplicate = has_previous && (pixel == held_pixel);
  assign order_ok = !has_previous || (pixel > held_pixel);
  assign cap_ok = (accepted_base < hit_cap_i);
  assign accept = checked && !duplicate && order_ok && cap_ok;
  assign merge = checked && duplicate;

  // The held word leaves when a new word replaces it, or one cycle after the last slot
  assign emit = (accept && has_previous) || (flush_i && held_valid_q);

  always_comb begin
    reject = '0;
    reject[CauseWindow] = word_valid_q && !slot_open_i;
    reject[CauseParity] = received && !parity_ok_q;
    reject[CauseRange] = received && parity_ok_q && !range_ok_q;
    reject[CauseDuplicate] = merge;
    reject[CauseOrder] = checked && !duplicate && !order_ok;
    reject[CauseCap] = checked && !duplicate && order_ok && !cap_ok;
  end

  // Hold, merge and flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_valid_q <= 1'b0;
      accepted_count_q <= '0;
    end else begin
      if (accept) begin
        held_q <= word_q;
        held_valid_q <= 1'b1;
      end else if (merge) begin
        held_q.toa <= (word_q.toa < held_q.toa) ? word_q.toa : held_q.toa;
        held_q.tot <= (word_q.tot > held_q.tot) ? word_q.tot : held_q.tot;
      end else if (flush_i || slot_first_i) begin
        held_valid_q <= 1'b0;
      end
      if (slot_open_i) begin
        accepted_count_q <= accepted_base + WindowLenWidth'(accept);
      end
    end
  end

  // Register the released hit and reject flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      hit_o <= '0;
      received_o <= 1'b0;
      reject_o <= '0;
      raw_o <= '0;
      accepted_o <= 1'b0;
    end else begin
      valid_o <= emit;
      hit_o <= held_q;
      received_o <= received;
      reject_o <= reject;
      raw_o <= {word_q.col, word_q.row, word_q.toa, word_q.tot, word_tail_q};
      accepted_o <= accept;
    end
  end

  `HSL_ASSERT(OneOutcome, received |-> $onehot({accept, reject[NumRejectCauses-1:1]}), clk_i,
              rst_ni)
  `HSL_ASSERT_NEVER(FlushWithReplace, flush_i && accept && has_previous, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(MergeAfterFirstSlot, merge && slot_first_i, clk_i, rst_ni)
  `HSL_ASSERT(CapRespected, accepted_count_q <= WindowLenWidth'(MaxHitCap), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {valid_o, received_o, reject_o}, clk_i, rst_ni)
  `HSL_ASSERT(AcceptedIsReceived, accepted_o |-> received_o, clk_i, rst_ni)

endmodule
