// Cluster store and correlator definitions

package hsl_correlator_pkg;

  import hsl_pkg::*;

  // A cluster of one store section never lies more than this many half-pixels left of an
  // earlier one. Closing order gives up to five, so six leaves one in hand.
  localparam int unsigned OrderSlack = 6;

  // Half-pixel columns of one region
  localparam int unsigned RegionColShift = ColHalfWidth - RegionWidth;
  localparam int unsigned RegionCols = 1 << RegionColShift;

  // Row bands of the correlator window
  localparam int unsigned NumBands = 4;
  localparam int unsigned BandWidth = $clog2(NumBands);
  localparam int unsigned BandShift = RowHalfWidth - BandWidth;
  localparam int unsigned BandRows = 1 << BandShift;
  localparam int unsigned WindowEntries = NumBands * CorrelatorWindow;

  // First body clusters of each top region that the store reads back into flops, so that the
  // own lane takes them in beside its SRAM reads while the window fills
  localparam int unsigned HeadCopyEntries = 32;
  localparam int unsigned HeadCopyIndexWidth = $clog2(HeadCopyEntries);

  // Widths
  localparam int unsigned StoreCountWidth = StoreAddrWidth + 1;
  localparam int unsigned StoreTotalWidth = 12;
  localparam int unsigned ColBoundWidth = 12;
  localparam int unsigned RowBoundWidth = 11;
  localparam int unsigned TimeBoundWidth = 11;
  localparam int unsigned CrossingCountWidth = 3;
  localparam int unsigned BendAbsWidth = 4;
  localparam int unsigned DtOffsetWidth = 6;
  localparam int unsigned BandThresholdWidth = 9;

  // Top reads a lane can have outstanding, which sizes both its top queue and its request queue in
  // the control. A credit comes back eight cycles after it was taken.
  localparam int unsigned TopReadCredits = 16;

  // Pipeline depths
  localparam int unsigned StoreReadLatency = 3;
  localparam int unsigned CopyReadLatency = 1;
  localparam int unsigned StoreSumLatency = 3;
  localparam int unsigned CompareStages = 1;
  localparam int unsigned RankLevels = $clog2(WindowEntries);
  localparam int unsigned RankStages = RankLevels - 1;

  // Section counts and band marks of one region buffer
  typedef struct packed {
    logic [StoreCountWidth-1:0] total;
    logic [StoreCountWidth-1:0] edge_count;
    logic [StoreCountWidth-1:0] body_count;
    logic [StoreCountWidth-1:0] head_end;
    logic                       head_closed;
    logic [StoreCountWidth-1:0] tail_start;
    logic [StoreCountWidth-1:0] copied;
  } store_marks_t;

  // Head copy entry: the decoded fields the window needs and the result of the read-back decode
  typedef struct packed {
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [TimeWidth-1:0]    time_min;
    logic                    single_error;
    logic                    double_error;
  } head_copy_t;

  // Band marks of one region for a crossing, against the column within the region
  typedef struct packed {
    logic signed [BandThresholdWidth-1:0] head_above;
    logic signed [BandThresholdWidth-1:0] tail_below;
  } band_limits_t;

  // Per-crossing settings of one lane
  typedef struct packed {
    logic signed [BendWidth-1:0]            offset;
    logic [3:0]                             bend_window;
    logic [4:0]                             bend_reach;
    logic [RowHalfWidth-1:0]                row_tolerance;
    logic signed [TimeWidth:0]              dt_min;
    logic signed [TimeWidth+1:0]            dt_max;
    logic [1:0]                             dt_shift;
    logic [2:0][TimeWidth-1:0]              rt_edge;
  } lane_cfg_t;

  // Top cluster as held in the window
  typedef struct packed {
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [TimeWidth-1:0]    time_min;
  } top_t;

  // Top cluster waiting to enter the window, with the bands it enters
  typedef struct packed {
    logic [NumBands-1:0] bands;
    top_t                top;
  } top_entry_t;

  // Bottom cluster with its candidate bounds
  typedef struct packed {
    logic [ColHalfWidth-1:0]          col_half;
    logic [RowHalfWidth-1:0]          row_half;
    logic [TimeWidth-1:0]             time_min;
    logic [WidthClassWidth-1:0]       width_class;
    logic [RtBinWidth-1:0]            rt_bin;
    logic [NumBands-1:0]              bands;
    logic signed [ColBoundWidth-1:0]  col_key;
    logic signed [ColBoundWidth-1:0]  col_low;
    logic signed [ColBoundWidth-1:0]  col_high;
    logic signed [ColBoundWidth-1:0]  reach_low;
    logic signed [ColBoundWidth-1:0]  reach_high;
    logic signed [RowBoundWidth-1:0]  row_low;
    logic signed [RowBoundWidth-1:0]  row_high;
    logic signed [TimeBoundWidth-1:0] time_low;
    logic signed [TimeBoundWidth-1:0] time_high;
  } bottom_t;

  // Bottom fields that ride along the ranking tree
  typedef struct packed {
    logic [ColHalfWidth-1:0]    col_half;
    logic [RowHalfWidth-1:0]    row_half;
    logic [WidthClassWidth-1:0] width_class;
    logic [RtBinWidth-1:0]      rt_bin;
  } bottom_tag_t;

  // Ranking key: smaller is better, an invalid entry sorts last
  typedef struct packed {
    logic                    invalid;
    logic [BendAbsWidth-1:0] bend_abs;
    logic [TimeWidth-1:0]    dt_abs;
    logic                    bend_positive;
    logic                    dt_positive;
  } rank_key_t;

  typedef struct packed {
    rank_key_t             key;
    logic [BendWidth-1:0]  bend;
    logic [DtBinWidth-1:0] dt_bin;
  } rank_entry_t;

  typedef struct packed {
    rank_entry_t first;
    rank_entry_t second;
  } rank_pair_t;

  // Both candidates of one bottom cluster
  typedef struct packed {
    logic             second_valid;
    candidate_t [1:0] cand;
  } cand_pair_t;

  // Sources of the top stream, in stream order
  typedef enum logic [2:0] {
    TopTail      = 3'd0,
    TopOwnEdge   = 3'd1,
    TopOwnBody   = 3'd2,
    TopRightEdge = 3'd3,
    TopRightHead = 3'd4,
    TopDone      = 3'd5
  } top_phase_e;

  typedef enum logic [1:0] {
    SourceLeft  = 2'd0,
    SourceOwn   = 2'd1,
    SourceRight = 2'd2
  } top_source_e;

  // Top read request of a lane
  typedef struct packed {
    top_source_e               source;
    logic [StoreAddrWidth-1:0] addr;
  } top_request_t;

  // Store reads that a lane sends, each from a register
  typedef struct packed {
    logic                          bottom;
    logic [StoreAddrWidth-1:0]     bottom_addr;
    logic                          top;
    top_request_t                  top_request;
    logic                          copy;
    logic [HeadCopyIndexWidth-1:0] copy_index;
  } lane_reads_t;

  // Top read of one store region in flight, with the requester it serves
  typedef struct packed {
    logic       valid;
    logic [1:0] owner;
  } read_record_t;

  // Returned top read of one lane
  typedef struct packed {
    logic valid;
    logic empty;
  } top_return_t;

  // Lane control state
  typedef struct packed {
    logic                       run;
    logic                       aborted;
    logic                       bottom_body;
    logic [StoreCountWidth-1:0] bottom_index;
    top_phase_e                 top_phase;
    logic [StoreCountWidth-1:0] top_index;
    logic [StoreCountWidth-1:0] copy_index;
    logic [StoreCountWidth-1:0] remaining;
  } lane_ctrl_t;

  // Crossing sequencer
  typedef enum logic [2:0] {
    SeqIdle   = 3'd0,
    SeqSetup  = 3'd1,
    SeqRun    = 3'd2,
    SeqDrain  = 3'd3,
    SeqEnd    = 3'd4,
    SeqLaunch = 3'd5
  } seq_state_e;

  typedef struct packed {
    seq_state_e                    state;
    logic [3:0]                    timer;
    logic [CrossingCountWidth-1:0] crossing;
    logic [SlotWidth-1:0]          slot;
    logic [1:0]                    aborted;
    logic                          skipped;
    logic                          start_lanes;
    logic                          abort_lanes;
    logic                          read_hold;
  } seq_ctrl_t;

  // Store write sequencing of one layer
  typedef struct packed {
    logic [CrossingCountWidth-1:0]      done_count;
    logic                               claimed;
    logic [SlotWidth-1:0]               write_slot;
    logic [NumSlots-1:0][SlotWidth-1:0] done_slot;
  } store_ctrl_t;

  typedef struct packed {
    logic                 done;
    logic [SlotWidth-1:0] slot;
  } done_mark_t;

  // Add with saturation at the counter width
  function automatic logic [CountWidth-1:0] add_saturate(input logic [CountWidth-1:0] base,
                                                         input logic [4:0] increment);
    logic [CountWidth:0] sum;
    sum = {1'b0, base} + (CountWidth + 1)'(increment);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

endpackage
