// Edge-column run scan

module hsl_cluster_edge_scan
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks    = NumSlots,
    parameter  int unsigned NumberWidth = LastFragWidth,
    parameter  bit          FirstColumn = 1'b1,
    localparam int unsigned BankWidth   = $clog2(NumBanks),
    localparam int unsigned RunWidth    = $bits(cluster_run_t)
) (
    input  logic                   clk_i,
    input  logic [            2:0] rst_tmr_ni,
    input  logic                   rst_ni,
    input  logic [   NumSlots-1:0] column_done_i,
    input  logic [  SlotWidth-1:0] in_tag_i,
    // Row stream of the scanned bank
    output logic [  BankWidth-1:0] stream_bank_o,
    output logic                   stream_sealed_o,
    output logic                   stream_clear_o,
    input  logic                   head_valid_i,
    input  logic [   RowWidth-1:0] head_row_i,
    input  logic [   RowWidth-1:0] head_last_i,
    input  logic [  TimeWidth-1:0] head_time_i,
    input  logic [NumberWidth-1:0] head_number_i,
    output logic                   pop_o,
    input  logic [     RowWidth:0] bound_i,
    input  logic                   done_i,
    // Root look-up: first step of the head and of the held segment, then the second step
    input  logic [NumberWidth-1:0] head_step_i,
    output logic [NumberWidth-1:0] hold_number_o,
    input  logic [NumberWidth-1:0] hold_step_i,
    output logic [NumberWidth-1:0] step_o,
    input  logic [NumberWidth-1:0] root_i,
    input  logic                   final_i,
    output logic                   compress_o,
    output logic [NumberWidth-1:0] compress_number_o,
    output logic [NumberWidth-1:0] compress_root_o,
    output logic                   close_o,
    output logic [  SlotWidth-1:0] close_tag_o,
    output logic                   run_valid_o,
    output logic [   RunWidth-1:0] run_o,
    output logic [  SlotWidth-1:0] run_tag_o,
    input  logic                   run_ready_i,
    output logic                   seu_o
);

  `include "hsl_assert.svh"

  typedef logic [NumberWidth-1:0] number_t;

  // Scan position, triplicated
  typedef struct packed {
    logic [SlotWidth-1:0] scan_tag;
    logic                 held;
    logic                 running;
    logic                 run_valid;
    logic [RowWidth-1:0]  first;
    logic [RowWidth-1:0]  last;
  } scan_ctrl_t;

  function automatic logic [TimeWidth-1:0] min_time(input logic [TimeWidth-1:0] a,
                                                    input logic [TimeWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Segment in the look-up stage, with the first step of its number
  typedef struct packed {
    logic [RowWidth-1:0]  first;
    logic [RowWidth-1:0]  last;
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
    number_t              step;
  } hold_t;

  scan_ctrl_t                   ctrl_q;
  scan_ctrl_t                   ctrl_d;
  hold_t                        hold_q;
  cluster_run_t                 run_q;
  logic         [SlotWidth-1:0] run_tag_q;
  logic         [TimeWidth-1:0] time_q;
  number_t                      root_q;

  hsl_tmr_reg #(
      .Width($bits(scan_ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(seu_o)
  );

  // The first column is streamed once it is complete. The last column streams while the bus sweeps
  // it and is sealed once its crossing has left the record stage.
  logic sealed;

  assign sealed = FirstColumn ? column_done_i[ctrl_q.scan_tag] : (ctrl_q.scan_tag != in_tag_i);
  assign stream_bank_o = ctrl_q.scan_tag[BankWidth-1:0];
  assign stream_sealed_o = sealed;
  assign hold_number_o = hold_q.number;
  assign step_o = hold_q.step;

  // Scan actions of this cycle
  logic free;
  logic fits;
  logic row_absent;
  logic extend;
  logic cut;
  logic start;
  logic close;
  logic consume;
  logic load;

  assign free = !ctrl_q.run_valid || run_ready_i;
  assign fits = ctrl_q.running && ctrl_q.held && final_i && root_i == root_q &&
                {1'b0, hold_q.first} == {1'b0, ctrl_q.last} + 1'b1;
  // The row below the run is absent once the stream has passed it. Segments still in the queue
  // count as passed and the column can already be done, so a run with an empty look-up stage
  // waits until the queue is empty too.
  assign row_absent = ctrl_q.held ||
                      (!head_valid_i && (done_i || ({1'b0, ctrl_q.last} + 1'b1) < bound_i));
  assign extend = fits;
  assign cut = ctrl_q.running && !fits && free && row_absent;
  assign start = ctrl_q.held && final_i && (!ctrl_q.running || cut);
  assign close = !ctrl_q.running && !ctrl_q.held && !head_valid_i && done_i && free;
  assign consume = extend || start;
  assign load = !ctrl_q.held || consume;

  assign pop_o = load && head_valid_i;
  // A root that has left is final, so it is written back whether or not the segment is taken now
  assign compress_o = ctrl_q.held && final_i;
  assign compress_number_o = hold_q.number;
  assign compress_root_o = root_i;
  assign close_o = close;
  assign close_tag_o = ctrl_q.scan_tag;
  assign stream_clear_o = close;

  always_comb begin
    ctrl_d = ctrl_q;
    if (load) ctrl_d.held = head_valid_i;
    if (ctrl_q.run_valid && run_ready_i) ctrl_d.run_valid = 1'b0;
    if (cut || close) ctrl_d.run_valid = 1'b1;
    if (cut) ctrl_d.running = 1'b0;
    if (start) begin
      ctrl_d.running = 1'b1;
      ctrl_d.first = hold_q.first;
      ctrl_d.last = hold_q.last;
    end
    if (extend) ctrl_d.last = hold_q.last;
    if (close) ctrl_d.scan_tag = ctrl_q.scan_tag + 1'b1;
  end

  // Take the head into the look-up stage, or look the held number up again, since a merge can link
  // it while it waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (load) begin
      hold_q <= '{
          first: head_row_i,
          last: head_last_i,
          time_rel: head_time_i,
          number: head_number_i,
          step: head_step_i
      };
    end else begin
      hold_q.step <= hold_step_i;
    end
  end

  // Run word, earliest time and root
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= '0;
      run_tag_q <= '0;
      time_q    <= '0;
      root_q    <= '0;
    end else begin
      if (close) begin
        run_q     <= '{first: '0, last: '0, time_min: '0, eoc: 1'b1, frag: '0};
        run_tag_q <= ctrl_q.scan_tag;
      end
      if (cut) begin
        run_q <= '{
            first: ctrl_q.first,
            last: ctrl_q.last,
            time_min: time_q,
            eoc: 1'b0,
            frag: RowWidth'(root_q)
        };
        run_tag_q <= ctrl_q.scan_tag;
      end
      if (start) begin
        time_q <= hold_q.time_rel;
        root_q <= root_i;
      end
      if (extend) time_q <= min_time(time_q, hold_q.time_rel);
    end
  end

  assign run_valid_o = ctrl_q.run_valid;
  assign run_o = run_q;
  assign run_tag_o = run_tag_q;

  `HSL_ASSERT_NEVER(ExtendAndCut, extend && cut, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CloseWithRun, close && ctrl_q.running, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CloseWithSegment, close && ctrl_q.held, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(ScanKnown, {run_valid_o, pop_o, close_o}, clk_i, rst_ni)

endmodule
