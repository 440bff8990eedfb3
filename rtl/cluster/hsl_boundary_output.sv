// Boundary merger emission and output queue

module hsl_boundary_output
  import hsl_pkg::*;
#(
    parameter int unsigned Boundary = 1
) (
    input  logic                         clk_i,
    input  logic         [          2:0] rst_tmr_ni,
    input  logic                         rst_ni,
    input  logic                         event_valid_i,
    input  cluster_raw_t                 event_record_i,
    input  logic         [SlotWidth-1:0] event_tag_i,
    output logic                         room_o,
    output logic                         busy_o,
    output logic                         out_valid_o,
    output cluster_t                     out_cluster_o,
    output logic                         out_upper_o,
    output logic         [SlotWidth-1:0] out_tag_o,
    input  logic                         out_pop_i,
    output logic                         seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCreditWidth = $clog2(OutDepth + 1);
  localparam int unsigned OutWidth = $bits(cluster_t) + 1 + SlotWidth;

  typedef struct packed {
    logic                 valid;
    cluster_raw_t         record;
    logic [SlotWidth-1:0] tag;
  } m1_t;

  typedef struct packed {
    logic                    valid;
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [ColWidth-1:0]     col_span;
    logic [RowWidth-1:0]     row_span;
    logic [TimeWidth-1:0]    time_min;
    logic [TotSumWidth-1:0]  tot_sum;
    logic [SlotWidth-1:0]    tag;
  } m2_t;

  m1_t                           m1_q;
  m2_t                           m2_q;
  logic                          m3_valid_q;
  logic [          OutWidth-1:0] m3_q;
  logic [    OutCreditWidth-1:0] out_credit_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  // Emission: the record, then sums and differences, then the output record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_q <= '0;
      m2_q <= '0;
      m3_valid_q <= 1'b0;
      m3_q <= '0;
    end else begin
      cluster_t finished;
      m1_q.valid <= event_valid_i;
      m1_q.record <= event_record_i;
      m1_q.tag <= event_tag_i;

      m2_q.valid <= m1_q.valid;
      m2_q.col_half <= ColHalfWidth'(m1_q.record.col_min) + ColHalfWidth'(m1_q.record.col_max);
      m2_q.row_half <= RowHalfWidth'(m1_q.record.row_min) + RowHalfWidth'(m1_q.record.row_max);
      m2_q.col_span <= m1_q.record.col_max - m1_q.record.col_min;
      m2_q.row_span <= m1_q.record.row_max - m1_q.record.row_min;
      m2_q.time_min <= m1_q.record.time_min;
      m2_q.tot_sum <= m1_q.record.tot_sum;
      m2_q.tag <= m1_q.tag;

      finished = '0;
      finished.col_half = m2_q.col_half;
      finished.row_half = m2_q.row_half;
      finished.width_class = (m2_q.col_span > ColWidth'(3)) ? 2'd3 : m2_q.col_span[1:0];
      finished.time_min = m2_q.time_min;
      finished.tot_sum = m2_q.tot_sum;
      finished.wide = (m2_q.col_span > ColWidth'(3)) || (m2_q.row_span > RowWidth'(3));
      m3_valid_q <= m2_q.valid;
      m3_q <= {finished, m2_q.col_half[ColHalfWidth-1:7] == 3'(Boundary), m2_q.tag};
    end
  end

  assign busy_o = m1_q.valid || m2_q.valid || m3_valid_q;

  // Output queue
  logic [OutWidth-1:0] out_word;
  logic                out_empty;

  hsl_fifo #(
      .Width(OutWidth),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (m3_valid_q),
      .data_i    (m3_q),
      .full_o    (),
      .pop_i     (out_pop_i),
      .data_o    (out_word),
      .empty_o   (out_empty),
      .count_o   (out_count),
      .seu_o     (seu_o)
  );

  // Places in the output queue. Every cycle with room reserves one for the emission stage, and
  // the reservation is given back a cycle later when that stage turns out empty, so the room
  // check never waits on the walk's compares.
  logic out_reserved_q;
  logic out_unused;
  logic out_popped;

  assign room_o     = (out_credit_q != '0);
  assign out_unused = out_reserved_q && !m1_q.valid;
  assign out_popped = out_pop_i && !out_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_credit_q   <= OutCreditWidth'(OutDepth);
      out_reserved_q <= 1'b0;
    end else begin
      out_reserved_q <= room_o;
      case ({
        room_o, out_unused, out_popped
      })
        3'b100:         out_credit_q <= out_credit_q - 1'b1;
        3'b010, 3'b001: out_credit_q <= out_credit_q + 1'b1;
        3'b011:         out_credit_q <= out_credit_q + OutCreditWidth'(2);
        3'b111:         out_credit_q <= out_credit_q + 1'b1;
        default:        out_credit_q <= out_credit_q;
      endcase
    end
  end

  assign out_valid_o = !out_empty;
  assign {out_cluster_o, out_upper_o, out_tag_o} = out_word;

  // Edge-column fields of the record are not carried into the cluster
  logic unused;
  assign unused = ^{m1_q.record.overflow, m1_q.record.in_first, m1_q.record.first_row_max,
                    m1_q.record.in_last, m1_q.record.last_row_max};

  `HSL_ASSERT(
      OutCreditKept,
      32'(out_credit_q) + 32'(out_count) + 32'(out_reserved_q) + 32'(m2_q.valid) + 32'(m3_valid_q) == OutDepth,
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(OutQueueOverflow, m3_valid_q && (32'(out_count) == OutDepth) && !out_pop_i,
                    clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      OutputOutsideBoundary,
      m3_valid_q && (m3_q[OutWidth-1-:ColHalfWidth] >> 7) != ColHalfWidth'(Boundary) && (m3_q[OutWidth-1-:ColHalfWidth] >> 7) != ColHalfWidth'(Boundary - 1),
      clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
