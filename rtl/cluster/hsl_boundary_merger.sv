// Boundary merger between two buses

module hsl_boundary_merger
  import hsl_pkg::*;
#(
    parameter int unsigned Boundary = 1,
    parameter int unsigned NumBanks = NumSlots,
    localparam int unsigned RawWidth = $bits(cluster_raw_t),
    localparam int unsigned RunWidth = $bits(cluster_run_t)
) (
    input  logic                                    clk_i,
    input  logic     [          2:0]                rst_tmr_ni,
    input  logic                                    rst_ni,
    input  logic     [ NumSlots-1:0][TimeWidth-1:0] toa_window_i,
    input  logic                                    left_valid_i,
    input  logic     [ RawWidth-1:0]                left_record_i,
    input  logic                                    left_wide_i,
    input  logic                                    left_silent_i,
    input  logic     [SlotWidth-1:0]                left_tag_i,
    input  logic     [ RowWidth-1:0]                left_frag_i,
    input  logic                                    left_run_valid_i,
    input  logic     [ RunWidth-1:0]                left_run_i,
    input  logic     [SlotWidth-1:0]                left_run_tag_i,
    output logic                                    left_run_ready_o,
    input  logic                                    right_valid_i,
    input  logic     [ RawWidth-1:0]                right_record_i,
    input  logic                                    right_wide_i,
    input  logic     [SlotWidth-1:0]                right_tag_i,
    input  logic     [ RowWidth-1:0]                right_frag_i,
    input  logic                                    run_valid_i,
    input  logic     [ RunWidth-1:0]                run_i,
    input  logic     [SlotWidth-1:0]                run_tag_i,
    output logic                                    run_ready_o,
    output logic                                    out_valid_o,
    output cluster_t                                out_cluster_o,
    output logic                                    out_upper_o,
    output logic     [SlotWidth-1:0]                out_tag_o,
    input  logic                                    out_pop_i,
    output logic                                    merged_o,
    output logic     [SlotWidth-1:0]                merged_tag_o,
    output logic                                    done_o,
    output logic     [SlotWidth-1:0]                done_tag_o,
    output logic     [          1:0]                store_single_o,
    output logic     [          1:0]                store_double_o,
    output logic     [          1:0][SlotWidth-1:0] store_double_tag_o,
    output logic                                    seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned RecentDepth = 4;
  localparam int unsigned RightDepth = 6;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned SideLeft = 0;
  localparam int unsigned SideRight = 1;

  typedef struct packed {
    cluster_raw_t record;
    logic wide;
    logic silent;
  } left_word_t;

  typedef struct packed {
    cluster_raw_t record;
    logic wide;
  } right_word_t;

  // Control state, triplicated
  typedef struct packed {logic [SlotWidth-1:0] walk_tag;} ctrl_t;

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  logic  ctrl_seu;
  logic  left_fifo_seu;
  logic  left_slice_seu;
  logic  right_slice_seu;
  logic  out_fifo_seu;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_seu)
  );

  assign seu_o = ctrl_seu || left_fifo_seu || out_fifo_seu || left_slice_seu || right_slice_seu;

  // Fragment stores, written as fragments leave the clusterers on either side
  localparam int unsigned LeftWidth = $bits(left_word_t);
  localparam int unsigned RightWidth = $bits(right_word_t);

  logic         left_read;
  logic         left_inflight_q;
  cluster_run_t left_run_q;
  left_word_t   left_wdata;
  logic         left_rsingle;
  logic         left_rdouble;
  cluster_run_t left_run_in;
  logic         right_read;
  logic         right_inflight_q;
  cluster_run_t right_run_q;
  right_word_t  right_wdata;
  logic         right_rsingle;
  logic         right_rdouble;
  cluster_run_t run_in;

  assign left_wdata = '{record: cluster_raw_t'(left_record_i), wide: left_wide_i,
                        silent: left_silent_i};
  assign right_wdata = '{record: cluster_raw_t'(right_record_i), wide: right_wide_i};

  // Input slices: offered runs wait here, and a run is fetched as it leaves. The ready of each
  // side comes from the slice fill level alone, so no port path runs through the fetch rules.
  localparam int unsigned SliceDepth = 2;

  typedef struct packed {
    logic [SlotWidth-1:0] tag;
    cluster_run_t         run;
  } slice_t;

  slice_t left_slice_in;
  slice_t left_slice_head;
  logic   left_slice_full;
  logic   left_slice_empty;
  logic   left_fetch;
  slice_t right_slice_in;
  slice_t right_slice_head;
  logic   right_slice_full;
  logic   right_slice_empty;
  logic   right_fetch;

  assign left_run_ready_o = !left_slice_full;
  assign run_ready_o = !right_slice_full;
  assign left_slice_in = '{tag: left_run_tag_i, run: cluster_run_t'(left_run_i)};
  assign right_slice_in = '{tag: run_tag_i, run: cluster_run_t'(run_i)};

  hsl_fifo #(
      .Width($bits(slice_t)),
      .Depth(SliceDepth)
  ) u_left_slice (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (left_run_valid_i && left_run_ready_o),
      .data_i    (left_slice_in),
      .full_o    (left_slice_full),
      .pop_i     (left_fetch),
      .data_o    (left_slice_head),
      .empty_o   (left_slice_empty),
      .count_o   (),
      .seu_o     (left_slice_seu)
  );

  hsl_fifo #(
      .Width($bits(slice_t)),
      .Depth(SliceDepth)
  ) u_right_slice (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (run_valid_i && run_ready_o),
      .data_i    (right_slice_in),
      .full_o    (right_slice_full),
      .pop_i     (right_fetch),
      .data_o    (right_slice_head),
      .empty_o   (right_slice_empty),
      .count_o   (),
      .seu_o     (right_slice_seu)
  );

  assign left_run_in = left_slice_head.run;
  assign run_in = right_slice_head.run;

  // Walk queues
  logic                                   left_push;
  merge_left_item_t                       left_item;
  merge_left_item_t                       left_head;
  logic                                   left_empty;
  logic                                   left_pop;
  logic        [         CreditWidth-1:0] left_count;
  merge_left_item_t                       left_fifo_head;
  logic                                   left_fifo_empty;
  logic                                   left_fifo_push;
  logic                                   left_fifo_pop;
  logic        [   $clog2(FifoDepth)-1:0] left_fifo_count;
  logic                                   right_push;
  merge_right_item_t                      right_item;
  merge_right_item_t                      right_head;
  logic                                   right_empty;
  logic        [                     1:0] right_pops;
  logic        [$clog2(RightDepth+1)-1:0] right_count;
  merge_right_item_t                      right_next;
  logic                                   right_has_next;
  logic                                   right_eoc_q;
  logic                                   left_eoc_q;
  logic        [         CreditWidth-1:0] left_credit_q;
  logic        [         CreditWidth-1:0] right_credit_q;

  // Walk items come from the store, or straight from the input when the run is the one the walk needs
  left_word_t                             left_word;
  right_word_t                            right_word;
  logic                                   left_bypass_q;
  logic                                   right_bypass_q;

  // Fetched runs wait one cycle for their word, so that the decoder starts from a flop and not
  // from the SRAM output
  typedef struct packed {
    logic                 valid;
    logic                 bypass;
    logic                 eoc;
    logic [SlotWidth-1:0] tag;
    cluster_run_t         run;
  } fetch_t;

  fetch_t               left_fetch_q;
  fetch_t               right_fetch_q;
  logic [TimeWidth-1:0] left_window_q;

  logic left_recent_hit;
  logic recent_hit;

  hsl_cluster_fragment_store #(
      .Width      (LeftWidth),
      .NumBanks   (NumBanks),
      .RecentDepth(RecentDepth)
  ) u_left_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (left_valid_i),
      .write_tag_i  (left_tag_i),
      .write_frag_i (left_frag_i),
      .write_word_i (left_wdata),
      .fetch_tag_i  (left_slice_head.tag),
      .fetch_frag_i (left_run_in.frag),
      .recent_hit_o (left_recent_hit),
      .fetch_i      (left_fetch),
      .read_i       (left_read),
      .load_i       (left_inflight_q),
      .load_recent_i(left_bypass_q),
      .word_recent_i(left_fetch_q.bypass),
      .word_o       (left_word),
      .single_o     (left_rsingle),
      .double_o     (left_rdouble)
  );

  // Right fragments carry first-column numbers, so each bank needs only their words
  hsl_cluster_fragment_store #(
      .Width       (RightWidth),
      .NumBanks    (NumBanks),
      .NumFragments(FirstFragments),
      .RecentDepth (RecentDepth)
  ) u_right_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (right_valid_i),
      .write_tag_i  (right_tag_i),
      .write_frag_i (right_frag_i),
      .write_word_i (right_wdata),
      .fetch_tag_i  (right_slice_head.tag),
      .fetch_frag_i (run_in.frag),
      .recent_hit_o (recent_hit),
      .fetch_i      (right_fetch),
      .read_i       (right_read),
      .load_i       (right_inflight_q),
      .load_recent_i(right_bypass_q),
      .word_recent_i(right_fetch_q.bypass),
      .word_o       (right_word),
      .single_o     (right_rsingle),
      .double_o     (right_rdouble)
  );

  // Store reads in flight, and their errors
  logic left_store_read;
  logic right_store_read;
  logic left_lost;
  logic right_lost;

  assign left_store_read = left_fetch_q.valid && !left_fetch_q.bypass && !left_fetch_q.eoc;
  assign right_store_read = right_fetch_q.valid && !right_fetch_q.bypass && !right_fetch_q.eoc;
  assign left_lost = left_store_read && left_rdouble;
  assign right_lost = right_store_read && right_rdouble;

  always_comb begin
    logic [TimeWidth:0] low_diff;
    logic [TimeWidth:0] high_sum;
    low_diff = {1'b0, left_fetch_q.run.time_min} - {1'b0, left_window_q};
    high_sum = {1'b0, left_fetch_q.run.time_min} + {1'b0, left_window_q};
    left_item.record = left_word.record;
    left_item.wide = left_word.wide;
    left_item.silent = left_word.silent;
    left_item.lost = left_lost;
    left_item.eoc = left_fetch_q.eoc;
    left_item.last_run = (left_fetch_q.run.last == left_word.record.last_row_max);
    left_item.frag = left_fetch_q.run.frag;
    left_item.first = {1'b0, left_fetch_q.run.first};
    left_item.last = {1'b0, left_fetch_q.run.last};
    left_item.last_plus = {1'b0, left_fetch_q.run.last} + 1'b1;
    left_item.low = low_diff[TimeWidth] ? '0 : low_diff[TimeWidth-1:0];
    left_item.high = high_sum[TimeWidth] ? '1 : high_sum[TimeWidth-1:0];
    if (left_fetch_q.eoc) begin
      left_item.record = '0;
      left_item.wide = 1'b0;
      left_item.silent = 1'b0;
      left_item.last_run = 1'b0;
    end
  end

  always_comb begin
    right_item.record = right_word.record;
    right_item.wide = right_word.wide;
    right_item.lost = right_lost;
    right_item.eoc = right_fetch_q.eoc;
    right_item.last_run = (right_fetch_q.run.last == right_word.record.first_row_max);
    right_item.frag = right_fetch_q.run.frag;
    right_item.first = {1'b0, right_fetch_q.run.first};
    right_item.last = {1'b0, right_fetch_q.run.last};
    right_item.last_plus = {1'b0, right_fetch_q.run.last} + 1'b1;
    right_item.time_min = right_fetch_q.run.time_min;
    if (right_fetch_q.eoc) begin
      right_item.record = '0;
      right_item.wide = 1'b0;
      right_item.last_run = 1'b0;
    end
  end

  assign left_push  = left_fetch_q.valid;
  assign right_push = right_fetch_q.valid;

  // Left walk queue: a FIFO behind a head register, so that the walk starts from flops and not
  // from the FIFO's read pointer. A run goes straight to the head when the FIFO is empty. The
  // credits hold at most seven runs in both, and the FIFO holds none while the head is empty.
  logic       left_head_valid_q;
  merge_left_item_t left_head_q;
  logic       left_head_load;

  assign left_head_load = !left_head_valid_q || left_pop;
  assign left_fifo_pop  = left_head_load && !left_fifo_empty;
  assign left_fifo_push = left_push && !(left_head_load && left_fifo_empty);

  hsl_fifo #(
      .Width($bits(merge_left_item_t)),
      .Depth(FifoDepth - 2)
  ) u_left_fifo (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (left_fifo_push),
      .data_i    (left_item),
      .full_o    (),
      .pop_i     (left_fifo_pop),
      .data_o    (left_fifo_head),
      .empty_o   (left_fifo_empty),
      .count_o   (left_fifo_count),
      .seu_o     (left_fifo_seu)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_head_valid_q <= 1'b0;
      left_head_q <= '0;
    end else if (left_head_load) begin
      left_head_valid_q <= !left_fifo_empty || left_push;
      left_head_q <= left_fifo_empty ? left_item : left_fifo_head;
    end
  end

  assign left_head  = left_head_q;
  assign left_empty = !left_head_valid_q;
  assign left_count = CreditWidth'(left_fifo_count) + CreditWidth'(left_head_valid_q);

  // Right walk queue with its first two runs visible
  logic                         walk_done;
  merge_right_item_t [RightDepth-1:0] right_queue_q;
  logic        [RightDepth-1:0] right_flags_q;
  logic        [RightDepth-1:0] right_flags;
  logic                         right_item_flag;

  assign right_empty = (right_count == '0);
  assign right_has_next = (32'(right_count) >= 2);
  assign right_head = right_queue_q[0];
  assign right_next = right_queue_q[1];

  // Shift out the popped runs and append the fetched one. Every count the shift can give is
  // formed from the register, so the pop count only selects.
  logic [$clog2(RightDepth+1)-1:0] right_kept;
  logic [$clog2(RightDepth+1)-1:0] right_kept_plus;

  always_comb begin
    case (right_pops)
      2'd1: begin
        right_kept = right_count - 1'b1;
        right_kept_plus = right_count;
      end
      2'd2: begin
        right_kept = right_count - 2'd2;
        right_kept_plus = right_count - 1'b1;
      end
      default: begin
        right_kept = right_count;
        right_kept_plus = right_count + 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_queue_q <= '0;
      right_flags_q <= '0;
      right_count   <= '0;
    end else begin
      merge_right_item_t [RightDepth-1:0] queue;
      logic        [RightDepth-1:0] flags;
      queue = right_queue_q;
      flags = right_flags;
      for (int index = 0; index < RightDepth; index++) begin
        case (right_pops)
          2'd1: begin
            if (index + 1 < RightDepth) begin
              queue[index] = right_queue_q[index+1];
              flags[index] = right_flags[index+1];
            end
          end
          2'd2: begin
            if (index + 2 < RightDepth) begin
              queue[index] = right_queue_q[index+2];
              flags[index] = right_flags[index+2];
            end
          end
          default: begin
            queue[index] = right_queue_q[index];
            flags[index] = right_flags[index];
          end
        endcase
      end
      if (right_push) begin
        queue[right_kept] = right_item;
        flags[right_kept] = right_item_flag;
      end
      right_queue_q <= queue;
      right_flags_q <= walk_done ? '0 : flags;
      right_count   <= right_push ? right_kept_plus : right_kept;
    end
  end

  // Fetch left runs from the slice as the left clusterer scans its last column
  logic left_run_is_eoc;

  assign left_run_is_eoc = left_run_in.eoc;

  assign left_fetch = !left_slice_empty && (left_credit_q != '0) &&
                      (left_run_is_eoc || left_recent_hit || !left_valid_i);
  assign left_read = left_fetch && !left_run_is_eoc && !left_recent_hit;

  // Fetch right runs as the right clusterer scans them. Fragments written in the last few cycles
  // are served from flops on both sides, so runs keep flowing while fragments are still being
  // written.
  logic run_is_eoc;

  assign run_is_eoc = run_in.eoc;

  assign right_fetch = !right_slice_empty && (right_credit_q != '0) &&
                       (run_is_eoc || recent_hit || !right_valid_i);
  assign right_read = right_fetch && !run_is_eoc && !recent_hit;

  // Places left in the walk queues, less one, taken by a fetch and given back by a pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_credit_q  <= CreditWidth'(FifoDepth - 1);
      right_credit_q <= CreditWidth'(RightDepth - 1);
    end else begin
      case ({
        left_fetch, left_pop
      })
        2'b10:   left_credit_q <= left_credit_q - 1'b1;
        2'b01:   left_credit_q <= left_credit_q + 1'b1;
        default: left_credit_q <= left_credit_q;
      endcase
      case ({
        right_fetch, right_pops
      })
        {1'b1, 2'd0} : right_credit_q <= right_credit_q - 1'b1;
        {1'b0, 2'd1} : right_credit_q <= right_credit_q + 1'b1;
        {1'b0, 2'd2} : right_credit_q <= right_credit_q + CreditWidth'(2);
        {1'b1, 2'd2} : right_credit_q <= right_credit_q + 1'b1;
        default:       right_credit_q <= right_credit_q;
      endcase
    end
  end

  logic [SlotWidth-1:0] left_run_tag_q;
  logic [SlotWidth-1:0] right_run_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_inflight_q <= 1'b0;
      right_inflight_q <= 1'b0;
      left_bypass_q <= 1'b0;
      right_bypass_q <= 1'b0;
      right_run_q <= '0;
      right_eoc_q <= 1'b0;
      left_run_q <= '0;
      left_eoc_q <= 1'b0;
      left_run_tag_q <= '0;
      right_run_tag_q <= '0;
    end else begin
      left_inflight_q  <= left_fetch;
      left_bypass_q    <= left_fetch && left_recent_hit;
      right_inflight_q <= right_fetch;
      right_bypass_q   <= right_fetch && recent_hit;
      if (left_fetch) begin
        left_run_q <= left_run_in;
        left_eoc_q <= left_run_is_eoc;
        left_run_tag_q <= left_slice_head.tag;
      end
      if (right_fetch) begin
        right_run_q <= run_in;
        right_eoc_q <= run_is_eoc;
        right_run_tag_q <= right_slice_head.tag;
      end
    end
  end

  // Register the ToA window of each left run's own crossing with its fetch, since the walk of the
  // crossing before can still be running when the run arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_fetch_q  <= '0;
      right_fetch_q <= '0;
      left_window_q <= '0;
    end else begin
      left_window_q <= toa_window_i[left_run_tag_q];
      left_fetch_q <= '{
          valid: left_inflight_q,
          bypass: left_bypass_q,
          eoc: left_eoc_q,
          tag: left_run_tag_q,
          run: left_run_q
      };
      right_fetch_q <= '{
          valid: right_inflight_q,
          bypass: right_bypass_q,
          eoc: right_eoc_q,
          tag: right_run_tag_q,
          run: right_run_q
      };
    end
  end

  // Walk
  logic         out_room;
  logic         emit_busy;
  logic         right_head_set;
  logic         right_next_set;
  merge_event_t emit_event;

  hsl_boundary_walk u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .walk_tag_i       (ctrl_q.walk_tag),
      .left_head_i      (left_head),
      .left_empty_i     (left_empty),
      .left_head_load_i (left_head_load),
      .left_fifo_empty_i(left_fifo_empty),
      .left_item_frag_i (left_item.frag),
      .left_fifo_frag_i (left_fifo_head.frag),
      .left_pop_o       (left_pop),
      .right_head_i     (right_head),
      .right_next_i     (right_next),
      .right_empty_i    (right_empty),
      .right_has_next_i (right_has_next),
      .right_flags_i    (right_flags_q[1:0]),
      .right_item_frag_i(right_item.frag),
      .right_item_flag_o(right_item_flag),
      .right_head_set_o (right_head_set),
      .right_next_set_o (right_next_set),
      .right_pops_o     (right_pops),
      .walk_done_o      (walk_done),
      .out_room_i       (out_room),
      .emit_busy_i      (emit_busy),
      .event_o          (emit_event),
      .merged_o         (merged_o)
  );

  // Merged flags of the queued right runs
  logic [RightDepth-1:0] head_frag_match;
  logic [RightDepth-1:0] next_frag_match;

  always_comb begin
    for (int index = 0; index < RightDepth; index++) begin
      head_frag_match[index] = (right_queue_q[index].frag == right_head.frag);
      next_frag_match[index] = (right_queue_q[index].frag == right_next.frag);
      right_flags[index] = right_flags_q[index] || (right_head_set && head_frag_match[index]) ||
                           (right_next_set && next_frag_match[index]);
    end
  end

  assign merged_tag_o = ctrl_q.walk_tag;

  // Store error reports, one per side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_single_o <= '0;
      store_double_o <= '0;
      store_double_tag_o <= '0;
    end else begin
      store_single_o[SideLeft] <= left_store_read && left_rsingle;
      store_single_o[SideRight] <= right_store_read && right_rsingle;
      store_double_o[SideLeft] <= left_lost;
      store_double_o[SideRight] <= right_lost;
      store_double_tag_o[SideLeft] <= left_fetch_q.tag;
      store_double_tag_o[SideRight] <= right_fetch_q.tag;
    end
  end

  // Next control state
  always_comb begin
    ctrl_d = ctrl_q;
    if (walk_done) ctrl_d.walk_tag = ctrl_q.walk_tag + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      done_tag_o <= '0;
    end else begin
      done_o <= walk_done;
      done_tag_o <= ctrl_q.walk_tag;
    end
  end

  // Output queue
  hsl_boundary_output #(
      .Boundary(Boundary)
  ) u_output (
      .clk_i         (clk_i),
      .rst_tmr_ni    (rst_tmr_ni),
      .rst_ni        (rst_ni),
      .event_valid_i (emit_event.valid),
      .event_record_i(emit_event.record),
      .event_tag_i   (emit_event.tag),
      .room_o        (out_room),
      .busy_o        (emit_busy),
      .out_valid_o   (out_valid_o),
      .out_cluster_o (out_cluster_o),
      .out_upper_o   (out_upper_o),
      .out_tag_o     (out_tag_o),
      .out_pop_i     (out_pop_i),
      .seu_o         (out_fifo_seu)
  );

  logic unused;
  assign unused = ^{right_fetch_q.run.eoc, left_fetch_q.run.eoc};

`ifndef SYNTHESIS
  // Count the crossings from the walked one to the one written on each side beyond the width of a
  // tag. A side writes its fragments in crossing order, so each write is placed at the first
  // crossing with its tag that is not older than the last one written. A side that writes nothing
  // for a whole round of slots makes the count one round short, which can hide a reuse but never
  // report a false one.
  logic [1:0]                write_side;
  logic [1:0][SlotWidth-1:0] write_tag;
  logic [1:0][  SlotWidth:0] written_q;
  logic [1:0][  SlotWidth:0] written;

  assign write_side = {right_valid_i, left_valid_i};
  assign write_tag  = {right_tag_i, left_tag_i};

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      written[side] = written_q[side];
      if (write_side[side]) begin
        written[side] = written_q[side] + (SlotWidth + 1)'(SlotWidth'(
            write_tag[side] - ctrl_q.walk_tag - written_q[side][SlotWidth-1:0]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        written_q[side] <= (walk_done && written[side] != '0) ? written[side] - 1'b1 : written[side];
      end
    end
  end
`endif

  `HSL_ASSERT_NEVER(LeftStoreBusy, left_valid_i && 32'(written[SideLeft]) >= NumBanks, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(RightStoreBusy, right_valid_i && 32'(written[SideRight]) >= NumBanks, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(LeftHeadEmpty, !left_head_valid_q && !left_fifo_empty, clk_i, rst_ni)
  `HSL_ASSERT(
      LeftCreditKept,
      32'(left_credit_q) + 32'(left_count) + 32'(left_inflight_q) + 32'(left_fetch_q.valid) == FifoDepth - 1,
      clk_i, rst_ni)
  `HSL_ASSERT(
      RightCreditKept,
      32'(right_credit_q) + 32'(right_count) + 32'(right_inflight_q) + 32'(right_fetch_q.valid) == RightDepth - 1,
      clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {out_valid_o, merged_o, done_o, run_ready_o, left_run_ready_o,
                                  store_single_o, store_double_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LeftFetchEmpty, left_fetch && left_slice_empty, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RightFetchEmpty, right_fetch && right_slice_empty, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LeftReadOnWrite, left_read && left_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RightReadOnWrite, right_read && right_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LostOnBypass,
                    (left_lost && left_fetch_q.bypass) || (right_lost && right_fetch_q.bypass),
                    clk_i, rst_ni)

endmodule
