// Cluster store region

module hsl_cluster_store_region
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned Region   = 0,
    parameter bit          HeadCopy = 1'b0
) (
    input  logic                                  clk_i,
    input  logic         [                   2:0] rst_tmr_ni,
    input  logic                                  rst_ni,
    input  logic                                  in_valid_i,
    input  cluster_t                              in_cluster_i,
    input  logic                                  in_edge_i,
    input  logic signed  [    TimeBoundWidth-1:0] keep_low_i,
    input  logic signed  [    TimeBoundWidth-1:0] keep_high_i,
    input  band_limits_t                          band_limits_i,
    input  logic                                  claim_i,
    input  logic                                  claimed_i,
    input  logic                                  readback_stop_i,
    input  logic                                  write_buffer_i,
    output logic                                  store_o,
    output logic                                  discard_o,
    output logic                                  full_o,
    input  logic                                  read_req_i,
    input  logic                                  read_buffer_i,
    input  logic         [    StoreAddrWidth-1:0] read_addr_i,
    output logic                                  read_valid_o,
    output store_data_t                           read_data_o,
    output logic                                  read_single_o,
    output logic                                  read_double_o,
    input  logic                                  copy_req_i,
    input  logic         [HeadCopyIndexWidth-1:0] copy_index_i,
    output logic                                  copy_valid_o,
    output head_copy_t                            copy_data_o,
    output store_marks_t [                   1:0] marks_o,
    output logic                                  seu_o
);

  `include "hsl_assert.svh"

  typedef logic [StoreWordWidth-1:0] store_word_t;

  // Input stage
  store_data_t                       in_data;
  logic        [StoreCheckWidth-1:0] in_check;
  logic signed [ TimeBoundWidth-1:0] in_time;
  logic                              in_keep;

  assign in_data = '{
          col_half: in_cluster_i.col_half,
          row_half: in_cluster_i.row_half,
          width_class: in_cluster_i.width_class,
          time_min: in_cluster_i.time_min,
          tot_sum: in_cluster_i.tot_sum,
          spare: '0
      };

  hsl_secded_enc #(
      .DataWidth(StoreDataWidth)
  ) u_encode (
      .data_i (in_data),
      .check_o(in_check)
  );

  assign in_time = $signed({3'b000, in_cluster_i.time_min});

  // A body cluster lies in this region, so its column within the region is the low bits
  logic signed [BandThresholdWidth-1:0] in_column;

  assign in_column = $signed({2'b00, in_cluster_i.col_half[RegionColShift-1:0]});
  assign in_keep   = !in_cluster_i.wide && (in_time >= keep_low_i) && (in_time <= keep_high_i);

  // Write stage registers
  logic        stage_valid_q;
  logic        stage_discard_q;
  logic        stage_edge_q;
  logic        stage_head_over_q;
  logic        stage_tail_under_q;
  store_word_t stage_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_discard_q <= 1'b0;
    end else begin
      stage_valid_q   <= in_valid_i && in_keep;
      stage_discard_q <= in_valid_i && !in_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_edge_q <= in_edge_i;
    stage_head_over_q <= (in_column > band_limits_i.head_above);
    stage_tail_under_q <= (in_column < band_limits_i.tail_below);
    stage_word_q <= {in_check, in_data};
  end

  assign store_o   = stage_valid_q;
  assign discard_o = stage_discard_q;

  // Allocate a word and update the marks
  store_marks_t [                1:0] marks_q;
  store_marks_t                       current_marks;
  store_marks_t                       next_marks;
  logic                               write;
  logic         [StoreCountWidth-1:0] next_body;
  logic         [ StoreAddrWidth-1:0] write_addr;

  logic                               readback_issue;

  assign current_marks = claim_i ? '0 : marks_q[write_buffer_i];
  assign write = stage_valid_q && !current_marks.total[StoreAddrWidth];
  assign full_o = stage_valid_q && current_marks.total[StoreAddrWidth];
  assign next_body = current_marks.body_count + 1'b1;
  assign write_addr = stage_edge_q ? ~current_marks.edge_count[StoreAddrWidth-1:0] :
                                     current_marks.body_count[StoreAddrWidth-1:0];

  always_comb begin
    next_marks = current_marks;
    if (write) begin
      next_marks.total = current_marks.total + 1'b1;
      if (stage_edge_q) begin
        next_marks.edge_count = current_marks.edge_count + 1'b1;
      end else begin
        next_marks.body_count = next_body;
        if (!current_marks.head_closed) begin
          if (stage_head_over_q) begin
            next_marks.head_closed = 1'b1;
          end else begin
            next_marks.head_end = next_body;
          end
        end
        if (stage_tail_under_q) begin
          next_marks.tail_start = next_body;
        end
      end
    end
    if (readback_issue) begin
      next_marks.copied = current_marks.copied + 1'b1;
    end
  end

  // Marks per crossing buffer
  logic [1:0] marks_mismatch;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_marks
    hsl_tmr_reg #(
        .Width($bits(store_marks_t))
    ) u_marks (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      ((write || claim_i || readback_issue) && (write_buffer_i == 1'(buffer))),
        .d_i       (next_marks),
        .q_o       (marks_q[buffer]),
        .mismatch_o(marks_mismatch[buffer])
    );
  end

  assign marks_o = marks_q;
  assign seu_o   = |marks_mismatch;

  // Store SRAMs, a write takes the port from a read
  store_word_t [1:0] ram_rdata;
  logic              read_taken;
  logic              running_q;

  // Keep the SRAMs idle until the first cycle after reset, when the read requests are known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign read_taken = running_q && read_req_i && !(write && (write_buffer_i == read_buffer_i));

  // Read the first body words of the crossing being written back into the head copy, in cycles
  // when its SRAM is free. It stops two cycles before the done marker takes effect, so that every
  // word counted in copied is in the copy before a lane can start on the crossing.
  if (HeadCopy) begin : g_readback_issue
    assign readback_issue = running_q && claimed_i && !claim_i && !readback_stop_i && !write &&
        !(read_taken && (read_buffer_i == write_buffer_i)) &&
        (current_marks.copied < StoreCountWidth'(HeadCopyEntries)) &&
        (current_marks.copied < current_marks.body_count);
  end else begin : g_no_readback_issue
    assign readback_issue = 1'b0;
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_ram
    logic                      ram_write;
    logic                      ram_readback;
    logic                      ram_req;
    logic [StoreAddrWidth-1:0] ram_addr;

    assign ram_write = write && (write_buffer_i == 1'(buffer));
    assign ram_readback = readback_issue && (write_buffer_i == 1'(buffer));
    assign ram_req = ram_write || ram_readback || (read_taken && (read_buffer_i == 1'(buffer)));
    assign ram_addr = ram_write ? write_addr :
                      (ram_readback ? current_marks.copied[StoreAddrWidth-1:0] : read_addr_i);

    hsl_ram_sp #(
        .Depth(StoreEntriesPerRegion),
        .Width(StoreWordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_write),
        .addr_i (ram_addr),
        .wdata_i(stage_word_q),
        .rdata_o(ram_rdata[buffer])
    );
  end

  // Register the SRAM output, then decode
  logic        read_pending_q;
  logic        read_buffer_q;
  logic        raw_valid_q;
  store_word_t raw_word_q;
  store_data_t decoded_data;
  logic        decoded_single;
  logic        decoded_double;
  logic        out_valid_q;
  store_data_t out_data_q;
  logic        out_single_q;
  logic        out_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      raw_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_single_q <= 1'b0;
      out_double_q <= 1'b0;
    end else begin
      read_pending_q <= read_taken;
      raw_valid_q <= read_pending_q;
      out_valid_q <= raw_valid_q;
      out_single_q <= raw_valid_q && decoded_single;
      out_double_q <= raw_valid_q && decoded_double;
    end
  end

  always_ff @(posedge clk_i) begin
    read_buffer_q <= read_buffer_i;
    if (read_pending_q) begin
      raw_word_q <= ram_rdata[read_buffer_q];
    end
    if (raw_valid_q) begin
      out_data_q <= decoded_data;
    end
  end

  hsl_secded_dec #(
      .DataWidth(StoreDataWidth)
  ) u_decode (
      .data_i  (raw_word_q[StoreDataWidth-1:0]),
      .check_i (raw_word_q[StoreWordWidth-1:StoreDataWidth]),
      .data_o  (decoded_data),
      .single_o(decoded_single),
      .double_o(decoded_double)
  );

  assign read_valid_o  = out_valid_q;
  assign read_data_o   = out_data_q;
  assign read_single_o = out_single_q;
  assign read_double_o = out_double_q;

  // Head copy of the first body words, one per crossing buffer
  if (HeadCopy) begin : g_copy
    logic                                 readback_pending_q;
    logic                                 readback_buffer_q;
    logic        [HeadCopyIndexWidth-1:0] readback_index_q;
    logic                                 readback_raw_valid_q;
    logic                                 readback_raw_buffer_q;
    logic        [HeadCopyIndexWidth-1:0] readback_raw_index_q;
    store_word_t                          readback_raw_q;
    store_data_t                          readback_data;
    logic                                 readback_single;
    logic                                 readback_double;
    // Body clusters lie in this region, so an entry keeps only the column within it
    typedef struct packed {
      logic [RegionColShift-1:0] col_in_region;
      logic [RowHalfWidth-1:0]   row_half;
      logic [TimeWidth-1:0]      time_min;
      logic                      single_error;
      logic                      double_error;
    } copy_entry_t;

    copy_entry_t [1:0][HeadCopyEntries-1:0] copy_q;
    copy_entry_t                            copy_read;
    logic                                   copy_valid_q;
    head_copy_t                             copy_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        readback_pending_q <= 1'b0;
        readback_raw_valid_q <= 1'b0;
        copy_valid_q <= 1'b0;
      end else begin
        readback_pending_q <= readback_issue;
        readback_raw_valid_q <= readback_pending_q;
        copy_valid_q <= copy_req_i;
      end
    end

    always_ff @(posedge clk_i) begin
      readback_buffer_q <= write_buffer_i;
      readback_index_q <= current_marks.copied[HeadCopyIndexWidth-1:0];
      readback_raw_buffer_q <= readback_buffer_q;
      readback_raw_index_q <= readback_index_q;
      if (readback_pending_q) begin
        readback_raw_q <= ram_rdata[readback_buffer_q];
      end
    end

    hsl_secded_dec #(
        .DataWidth(StoreDataWidth)
    ) u_readback_decode (
        .data_i  (readback_raw_q[StoreDataWidth-1:0]),
        .check_i (readback_raw_q[StoreWordWidth-1:StoreDataWidth]),
        .data_o  (readback_data),
        .single_o(readback_single),
        .double_o(readback_double)
    );

    // Write the decoded word, then serve the own lane one entry per cycle
    always_ff @(posedge clk_i) begin
      if (readback_raw_valid_q) begin
        copy_q[readback_raw_buffer_q][readback_raw_index_q] <= '{
            col_in_region: readback_data.col_half[RegionColShift-1:0],
            row_half: readback_data.row_half,
            time_min: readback_data.time_min,
            single_error: readback_single,
            double_error: readback_double
        };
      end
      copy_data_q <= '{
          col_half: {RegionWidth'(Region), copy_read.col_in_region},
          row_half: copy_read.row_half,
          time_min: copy_read.time_min,
          single_error: copy_read.single_error,
          double_error: copy_read.double_error
      };
    end

    assign copy_read = copy_q[read_buffer_i][copy_index_i];

    assign copy_valid_o = copy_valid_q;
    assign copy_data_o = copy_data_q;

    logic unused_readback;
    assign unused_readback = ^{readback_data.width_class, readback_data.tot_sum, readback_data.spare,
                               readback_data.col_half[ColHalfWidth-1:RegionColShift]};

`ifndef SYNTHESIS
    // Check that the own lane reads only entries that the read-back has written
    logic [1:0][HeadCopyEntries-1:0] written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else begin
        if (claim_i) begin
          written_q[write_buffer_i] <= '0;
        end
        if (readback_raw_valid_q) begin
          written_q[readback_raw_buffer_q][readback_raw_index_q] <= 1'b1;
        end
      end
    end

    CopyReadWritten :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_req_i |-> written_q[read_buffer_i][copy_index_i]);
`endif
  end else begin : g_no_copy
    assign copy_valid_o = 1'b0;
    assign copy_data_o  = '0;

    logic unused_copy;
    assign unused_copy = ^{copy_req_i, copy_index_i, claimed_i, readback_stop_i};
  end

  // Sink the fields that a store does not keep
  logic unused_cluster;
  assign unused_cluster = ^{in_cluster_i.overflow, in_cluster_i.frag_first, in_cluster_i.frag_last};

  // Assertions
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_check
    `HSL_ASSERT(CountsAdd,
                marks_q[buffer].total == marks_q[buffer].edge_count + marks_q[buffer].body_count,
                clk_i, rst_ni)
    `HSL_ASSERT(BandsInBody,
                (marks_q[buffer].head_end <= marks_q[buffer].body_count) &&
                (marks_q[buffer].tail_start <= marks_q[buffer].body_count) &&
                (marks_q[buffer].copied <= marks_q[buffer].body_count),
                clk_i, rst_ni)
  end
  `HSL_ASSERT_KNOWN(ReadKnown, read_req_i, clk_i, running_q)
  `HSL_ASSERT(OwnRegion, in_valid_i |-> (32'(in_cluster_i.col_half >> RegionColShift) == Region),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Check the closing-order slack that the band marks rely on
  logic [ColHalfWidth-1:0] body_max_q;
  logic [ColHalfWidth-1:0] edge_max_q;
  logic [ColHalfWidth-1:0] write_col;

  assign write_col = stage_word_q[StoreDataWidth-1-:ColHalfWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_max_q <= '0;
      edge_max_q <= '0;
    end else if (write) begin
      if (stage_edge_q) begin
        edge_max_q <= (claim_i || (write_col > edge_max_q)) ? write_col : edge_max_q;
      end else begin
        body_max_q <= (claim_i || (write_col > body_max_q)) ? write_col : body_max_q;
      end
      if (claim_i && stage_edge_q) begin
        body_max_q <= '0;
      end
      if (claim_i && !stage_edge_q) begin
        edge_max_q <= '0;
      end
    end else if (claim_i) begin
      body_max_q <= '0;
      edge_max_q <= '0;
    end
  end

  OrderSlackHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write && !claim_i) |->
      (32'(write_col) + OrderSlack >= 32'(stage_edge_q ? edge_max_q : body_max_q)))
  else
    $error(
        "%m: %s cluster at col_half %0d arrives more than %0d half-pixels behind %0d",
        $sampled(
            stage_edge_q
        ) ? "edge" : "body",
        $sampled(
            write_col
        ),
        OrderSlack,
        $sampled(
            stage_edge_q
        ) ? $sampled(
            edge_max_q
        ) : $sampled(
            body_max_q
        )
    );
`endif

endmodule
