// Herschel-BIB shared definitions

package hsl_pkg;

  // Geometry
  localparam int unsigned NumLayers = 2;
  localparam int unsigned BusesPerLayer = 8;
  localparam int unsigned NumLanes = NumLayers * BusesPerLayer;
  localparam int unsigned NumRegions = BusesPerLayer;
  localparam int unsigned ColsPerBus = 64;
  localparam int unsigned NumCols = 512;
  localparam int unsigned NumRows = 256;

  localparam int unsigned LayerBottom = 0;
  localparam int unsigned LayerTop = 1;

  // Field widths
  localparam int unsigned ColWidth = 9;
  localparam int unsigned RowWidth = 8;
  localparam int unsigned ToaWidth = 8;
  localparam int unsigned TotWidth = 5;
  localparam int unsigned LocalColWidth = 6;
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned RegionWidth = 3;
  localparam int unsigned TimeWidth = 8;
  localparam int unsigned ColHalfWidth = 10;
  localparam int unsigned RowHalfWidth = 9;
  localparam int unsigned WidthClassWidth = 2;
  localparam int unsigned TotSumWidth = 8;
  localparam int unsigned BendWidth = 5;
  localparam int unsigned DtBinWidth = 3;
  localparam int unsigned RtBinWidth = 2;
  localparam int unsigned QualityWidth = 3;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned CrossingNumWidth = 16;
  localparam int unsigned CrossingIdWidth = 4;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned WindowLenWidth = 10;
  localparam int unsigned RegAddrWidth = 16;
  localparam int unsigned RegDataWidth = 16;

  // Limits
  localparam int unsigned MaxWindowLength = 512;
  localparam int unsigned MaxHitCap = 512;
  localparam int unsigned MaxBendWindow = 15;
  localparam int unsigned MaxStubLimit = 1024;
  localparam int unsigned OpenClusterEntries = 64;
  localparam int unsigned StoreEntriesPerRegion = 256;
  localparam int unsigned StubBufferStubs = 1024;
  // Deadlines of a crossing, in cycles after the start two crossings later: its correlation is
  // stopped and its later stubs truncated at the first, its unsent stubs are skipped at the second
  localparam int unsigned CorrelationCutCycles = 552;
  localparam int unsigned FrameCutCycles = 576;
  localparam int unsigned CorrelatorWindow = 32;

  // Memories
  localparam int unsigned MaskWordPixels = 16;
  localparam int unsigned MaskWords = 1024;
  localparam int unsigned MaskAddrWidth = 10;
  localparam int unsigned StoreAddrWidth = 8;
  localparam int unsigned TableWordBits = 64;
  localparam int unsigned TableEntriesPerWord = 16;
  localparam int unsigned TableWordsPerMacro = 256;
  localparam int unsigned TableWordsPerBank = 2048;
  localparam int unsigned TableWordAddrWidth = 11;
  localparam int unsigned TableMacroAddrWidth = 8;
  localparam int unsigned TableAddrWidth = 15;
  localparam int unsigned NumTableCopies = 2;

  // SECDED check bits: Hamming bits plus one overall parity bit
  function automatic int unsigned secded_check_width(input int unsigned data_width);
    int unsigned hamming_bits;
    hamming_bits = 0;
    while ((1 << hamming_bits) < data_width + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  // Set bits of a vector of up to 16 flags
  localparam int unsigned OnesInputWidth = 16;
  localparam int unsigned OnesCountWidth = $clog2(OnesInputWidth + 1);

  function automatic logic [OnesCountWidth-1:0] count_ones(input logic [OnesInputWidth-1:0] bits);
    logic [OnesCountWidth-1:0] total;
    total = '0;
    for (int index = 0; index < OnesInputWidth; index++) begin
      total += OnesCountWidth'(bits[index]);
    end
    return total;
  endfunction

  // Hit word as delivered on a bus; even parity over all 32 bits
  typedef struct packed {
    logic [ColWidth-1:0] col;
    logic [RowWidth-1:0] row;
    logic [ToaWidth-1:0] toa;
    logic [TotWidth-1:0] tot;
    logic                parity;
    logic                spare;
  } hit_word_t;

  // Hit inside the chip after intake
  typedef struct packed {
    logic [ColWidth-1:0] col;
    logic [RowWidth-1:0] row;
    logic [ToaWidth-1:0] toa;
    logic [TotWidth-1:0] tot;
  } hit_t;

  // Hit after time correction; time is relative to the crossing
  typedef struct packed {
    logic [ColWidth-1:0]  col;
    logic [RowWidth-1:0]  row;
    logic [TimeWidth-1:0] time_rel;
    logic [TotWidth-1:0]  tot;
  } timed_hit_t;

  // Lane pipeline slot. The end marker closes the crossing after this slot,
  // and a valid hit in the same slot still belongs to the closing crossing.
  typedef struct packed {
    logic valid;
    logic last;
  } slot_ctrl_t;

  // Fast commands: {type, payload, parity}, even parity over the byte
  typedef enum logic [2:0] {
    FcmdNop     = 3'b000,
    FcmdTrigger = 3'b001,
    FcmdStart   = 3'b011,
    FcmdResync  = 3'b101,
    FcmdCal     = 3'b110,
    FcmdSwap    = 3'b111
  } fcmd_type_e;

  typedef struct packed {
    fcmd_type_e                 cmd_type;
    logic [CrossingIdWidth-1:0] payload;
    logic                       parity;
  } fcmd_word_t;

  // Crossing tag, one per crossing slot, held by crossing control
  typedef struct packed {
    logic [CrossingNumWidth-1:0] number;
    logic                        bank_select;
    logic                        calibration;
    logic                        resync;
    logic                        inserted;
    logic                        late;
    logic                        id_mismatch;
  } crossing_tag_t;

  // Auto-mask settings as written, clamped by the register bank
  localparam int unsigned AutomaskCountWidth = 10;

  typedef struct packed {
    logic                          enable;
    logic [AutomaskCountWidth-1:0] crossings;
    logic [AutomaskCountWidth-1:0] threshold;
  } automask_cfg_t;

  // Configuration used by the lane pipelines inside a window
  typedef struct packed {
    logic [WindowLenWidth-1:0] window_length;
    logic [7:0]                idle_close;
    logic [WindowLenWidth-1:0] hit_cap;
    automask_cfg_t             automask;
  } cfg_front_t;

  // Configuration used after the window, kept per crossing slot
  typedef struct packed {
    logic [TimeWidth-1:0]                toa_window;
    logic [3:0]                          bend_window;
    logic [RowHalfWidth-1:0]             row_tolerance;
    logic signed [TimeWidth:0]           dt_min;
    logic [1:0]                          dt_shift;
    logic [4:0][TimeWidth-1:0]           rt_edge;
    logic [NumRegions-1:0][BendWidth-1:0] region_offset;
    logic [3:0]                          default_decision;
    logic [ColHalfWidth:0]               stub_limit;
  } cfg_back_t;

  // Cluster record from a clusterer or boundary merger
  typedef struct packed {
    logic [ColHalfWidth-1:0]    col_half;
    logic [RowHalfWidth-1:0]    row_half;
    logic [WidthClassWidth-1:0] width_class;
    logic [TimeWidth-1:0]       time_min;
    logic [TotSumWidth-1:0]     tot_sum;
    logic                       wide;
    logic                       overflow;
    logic                       frag_first;
    logic                       frag_last;
  } cluster_t;

  // Open-cluster record of a clusterer; the first and last column fields feed the boundary merger
  typedef struct packed {
    logic [ColWidth-1:0]    col_min;
    logic [ColWidth-1:0]    col_max;
    logic [RowWidth-1:0]    row_min;
    logic [RowWidth-1:0]    row_max;
    logic [TimeWidth-1:0]   time_min;
    logic [TotSumWidth-1:0] tot_sum;
    logic                   overflow;
    logic                   in_first;
    logic [RowWidth-1:0]    first_row_max;
    logic                   in_last;
    logic [RowWidth-1:0]    last_row_max;
  } cluster_raw_t;

  // Fragment numbers of one crossing. A first-column number is issued only in the bus's first
  // column, where no cluster closes, so the open table bounds it. A last-column number can be
  // issued at every row.
  localparam int unsigned FirstFragments = OpenClusterEntries;
  localparam int unsigned FirstFragWidth = $clog2(FirstFragments);
  localparam int unsigned LastFragments = NumRows;
  localparam int unsigned LastFragWidth = RowWidth;

  // Run of one fragment in a boundary column, or the end of the column
  typedef struct packed {
    logic [RowWidth-1:0]  first;
    logic [RowWidth-1:0]  last;
    logic [TimeWidth-1:0] time_min;
    logic                 eoc;
    logic [RowWidth-1:0]  frag;
  } cluster_run_t;

  // Walk entries of a boundary merger: runs with their bounds prepared for one-compare tests
  typedef struct packed {
    cluster_raw_t         record;
    logic                 wide;
    logic                 silent;
    logic                 lost;
    logic                 eoc;
    logic                 last_run;
    logic [RowWidth-1:0]  frag;
    logic [RowWidth:0]    first;
    logic [RowWidth:0]    last;
    logic [RowWidth:0]    last_plus;
    logic [TimeWidth-1:0] low;
    logic [TimeWidth-1:0] high;
  } merge_left_item_t;

  typedef struct packed {
    cluster_raw_t         record;
    logic                 wide;
    logic                 lost;
    logic                 eoc;
    logic                 last_run;
    logic [RowWidth-1:0]  frag;
    logic [RowWidth:0]    first;
    logic [RowWidth:0]    last;
    logic [RowWidth:0]    last_plus;
    logic [TimeWidth-1:0] time_min;
  } merge_right_item_t;

  // Cluster event of a boundary merger walk
  typedef struct packed {
    logic                 valid;
    cluster_raw_t         record;
    logic [SlotWidth-1:0] tag;
  } merge_event_t;

  // Clusterer input stage: a hit with its neighbour rows, time window and table keys
  localparam int unsigned ClusterKeyWidth = LocalColWidth + 1 + RowWidth + 1;

  typedef struct packed {
    logic                       valid;
    logic                       last;
    logic [LocalColWidth-1:0]   x;
    logic [LocalColWidth-1:0]   x_minus;
    logic [RowWidth-1:0]        y;
    logic [RowWidth-1:0]        y_minus;
    logic [RowWidth-1:0]        y_plus;
    logic                       has_minus;
    logic                       has_plus;
    logic [TimeWidth-1:0]       time_rel;
    logic [TotWidth-1:0]        tot;
    logic [TimeWidth-1:0]       low;
    logic [TimeWidth-1:0]       high;
    logic [ClusterKeyWidth-1:0] pos_key;
    logic [ClusterKeyWidth-1:0] close_key;
  } cluster_window_t;

  // Cluster store data word before SECDED
  typedef struct packed {
    logic [ColHalfWidth-1:0]    col_half;
    logic [RowHalfWidth-1:0]    row_half;
    logic [WidthClassWidth-1:0] width_class;
    logic [TimeWidth-1:0]       time_min;
    logic [TotSumWidth-1:0]     tot_sum;
    logic [3:0]                 spare;
  } store_data_t;

  localparam int unsigned StoreDataWidth = $bits(store_data_t);
  localparam int unsigned StoreCheckWidth = secded_check_width(StoreDataWidth);
  localparam int unsigned StoreWordWidth = StoreDataWidth + StoreCheckWidth;

  // Acceptance table address and entry
  typedef struct packed {
    logic [RegionWidth-1:0]     region;
    logic [BendWidth-1:0]       bend;
    logic [DtBinWidth-1:0]      dt_bin;
    logic [RtBinWidth-1:0]      rt_bin;
    logic [WidthClassWidth-1:0] width_class;
  } table_addr_t;

  typedef struct packed {
    logic                    accept;
    logic [QualityWidth-1:0] quality;
  } table_entry_t;

  localparam int unsigned TableCheckWidth = secded_check_width(TableWordBits);
  localparam int unsigned TableRamWidth = TableWordBits + TableCheckWidth;

  // Candidate from the correlator, looked up in the table
  typedef struct packed {
    table_addr_t             addr;
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
  } candidate_t;

  // Output stub word
  typedef struct packed {
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [BendWidth-1:0]    bend;
    logic [DtBinWidth-1:0]   dt_bin;
    logic [RtBinWidth-1:0]   rt_bin;
    logic [QualityWidth-1:0] quality;
  } stub_t;

  localparam int unsigned StubWidth = $bits(stub_t);
  localparam int unsigned StubCheckWidth = secded_check_width(StubWidth);

  // Output frame
  localparam logic [3:0] WordTypeHeader = 4'h1;
  localparam logic [3:0] WordTypeTrailer = 4'h2;
  localparam logic [3:0] WordTypeIdle = 4'hB;
  localparam logic [31:0] IdleWord = 32'hBCBC_BCBC;
  localparam logic [3:0] FrameTypeStub = 4'h0;
  localparam logic [3:0] FrameTypeSpy = 4'h1;
  localparam logic [3:0] FrameTypeTrigger = 4'h2;
  localparam logic [15:0] CrcInit = 16'hFFFF;
  localparam logic [15:0] CrcPoly = 16'h1021;

  typedef struct packed {
    logic [3:0]                  word_type;
    logic [3:0]                  frame_type;
    logic [1:0]                  reserved;
    logic                        bank_select;
    logic                        calibration;
    logic                        resync;
    logic                        inserted;
    logic                        late;
    logic                        id_mismatch;
    logic [CrossingNumWidth-1:0] number;
  } frame_header_t;

  // Per-crossing error flags in the trailer
  typedef struct packed {
    logic stub_buffer_double;
    logic mask_double;
    logic stub_truncated;
    logic table_double;
    logic correlation_aborted;
    logic window_overflow;
    logic store_double;
    logic store_region_full;
    logic cluster_table_full;
    logic hit_cap_reached;
    logic fragment_double;
    logic queue_double;
    logic edge_double;
    logic [2:0] reserved;
  } frame_flags_t;

  // Per-layer hit accounting for one crossing
  typedef struct packed {
    logic [CountWidth-1:0] received;
    logic [CountWidth-1:0] clustered;
    logic [CountWidth-1:0] masked;
    logic [CountWidth-1:0] rej_parity;
    logic [CountWidth-1:0] rej_range;
    logic [CountWidth-1:0] rej_duplicate;
    logic [CountWidth-1:0] rej_order;
    logic [CountWidth-1:0] rej_cap;
  } layer_counts_t;

  // Trailer body, sent as 16-bit pairs after the trailer header word; the CRC fills the last half word
  typedef struct packed {
    layer_counts_t [NumLayers-1:0]        layer;
    logic [NumLayers-1:0][CountWidth-1:0] clusters;
    logic [CountWidth-1:0]                fragments_merged;
    logic [CountWidth-1:0]                wide_clusters;
    logic [CountWidth-1:0]                table_full_clusters;
    logic [CountWidth-1:0]                clusters_discarded;
    logic [CountWidth-1:0]                store_region_full;
    logic [CountWidth-1:0]                store_double;
    logic [CountWidth-1:0]                window_dropped;
    logic [CountWidth-1:0]                bottoms_unprocessed;
    logic [CountWidth-1:0]                stubs_passed;
    logic [CountWidth-1:0]                stubs_emitted;
    logic [CountWidth-1:0]                stubs_truncated;
    logic [CountWidth-1:0]                table_double;
    frame_flags_t                         flags;
  } trailer_body_t;

  localparam int unsigned TrailerBodyWords = ($bits(trailer_body_t) + 16) / 32;

  // Per-crossing records collected by the framer
  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    layer_counts_t         counts;
    logic                  mask_double;
    logic                  hit_cap_reached;
  } front_stats_t;

  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [CountWidth-1:0] clusters;
    logic [CountWidth-1:0] fragments_merged;
    logic [CountWidth-1:0] wide_clusters;
    logic [CountWidth-1:0] table_full_clusters;
    logic                  fragment_double;
    logic                  queue_double;
    logic                  edge_double;
  } cluster_stats_t;

  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [CountWidth-1:0] clusters_discarded;
    logic [CountWidth-1:0] store_region_full;
  } store_stats_t;

  // Crossing end record that travels correlator, table, packer, framer in stream order
  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [CountWidth-1:0] store_double;
    logic [CountWidth-1:0] window_dropped;
    logic [CountWidth-1:0] bottoms_unprocessed;
    logic [CountWidth-1:0] table_double;
    logic [CountWidth-1:0] stubs_passed;
    logic [CountWidth-1:0] stubs_truncated;
    logic                  stub_buffer_double;
  } back_stats_t;

  // Crossing control view of one lane slot, for bus words FrontAlignDelay cycles old
  localparam int unsigned FrontAlignDelay = 2;

  typedef struct packed {
    logic                 open;
    logic                 first;
    logic                 last;
    logic [SlotWidth-1:0] index;
  } front_slot_t;

  // Cycles without an open window after which the lane pipelines are empty
  localparam int unsigned FrontDrainCycles = 16;

  // Watchdog settings
  typedef struct packed {
    logic        enable;
    logic [15:0] period;
    logic [7:0]  tolerance;
    logic [7:0]  guard;
  } watchdog_cfg_t;

  // Acceptance table state seen by the register bank
  typedef struct packed {
    logic                 init_done;
    logic                 write_refused;
    logic                 readback_busy;
    logic [1:0][15:0]     readback_crc;
    logic                 readback_single;
    logic                 readback_double;
  } table_status_t;

  // Register-bank access to the lane mask SRAMs
  typedef struct packed {
    logic                     req;
    logic                     we;
    logic                     layer;
    logic [LaneWidth-1:0]     bus;
    logic [MaskAddrWidth-1:0] addr;
    logic [MaskWordPixels-1:0] wdata;
  } mask_access_t;

  // Register-bank access to the time-correction tables
  typedef struct packed {
    logic       we;
    logic       layer;
    logic       is_offset;
    logic [5:0] index;
    logic [7:0] wdata;
  } tc_access_t;

  // Register-bank access to the acceptance table shadow banks
  typedef struct packed {
    logic                          write;
    logic [TableWordAddrWidth-1:0] addr;
    logic [TableWordBits-1:0]      wdata;
    logic                          readback_start;
  } table_access_t;

  // Event increments for the register counters, one cycle each
  typedef struct packed {
    logic [NumLayers-1:0][5:0][3:0] rejects;
    logic [4:0]                     mask_single;
    logic [4:0]                     mask_double;
    logic                           fcmd_invalid;
    logic                           watchdog_inserted;
    logic                           late_start;
    logic                           id_mismatch;
    logic                           swap_ignored;
    logic                           shadow_write_refused;
    logic                           seu;
    logic                           frame_sent;
    logic [4:0]                     store_single;
    logic [4:0]                     store_double;
    logic [4:0]                     table_single;
    logic [4:0]                     table_double;
    logic [4:0]                     scrub_single;
    logic [4:0]                     scrub_double;
    logic [1:0]                     stub_buffer_single;
    logic [1:0]                     stub_buffer_double;
    logic [4:0]                     cluster_table_full;
    logic [4:0]                     frag_single;
    logic [4:0]                     frag_double;
    logic [4:0]                     queue_single;
    logic [4:0]                     queue_double;
    logic [4:0]                     edge_single;
    logic [4:0]                     edge_double;
  } counter_events_t;

  // Intake reject causes
  typedef enum logic [2:0] {
    RejNone     = 3'd0,
    RejParity   = 3'd1,
    RejRange    = 3'd2,
    RejDuplicate = 3'd3,
    RejOrder    = 3'd4,
    RejCap      = 3'd5,
    RejWindow   = 3'd6
  } reject_cause_e;

  // CRC-16 step over one half word, MSB first, no reflection
  function automatic logic [15:0] crc16_half(input logic [15:0] crc_in, input logic [15:0] half);
    logic [15:0] crc;
    crc = crc_in;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (crc[15] ^ half[bit_index]) begin
        crc = {crc[14:0], 1'b0} ^ CrcPoly;
      end else begin
        crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // CRC-16 step over one 32-bit word
  function automatic logic [15:0] crc16_word(input logic [15:0] crc_in, input logic [31:0] word);
    return crc16_half(crc16_half(crc_in, word[31:16]), word[15:0]);
  endfunction

  // Auto-mask
  localparam int unsigned AutomaskEntries = 8;
  localparam int unsigned AutomaskCandidates = 8;
  localparam int unsigned AutomaskSlotWidth = 3;
  localparam int unsigned AutomaskPixelWidth = LocalColWidth + RowWidth;
  localparam int unsigned AutomaskMissedWidth = 2;
  localparam int unsigned AutomaskLayerCountWidth = 7;
  localparam int unsigned AutomaskLaneCountWidth = 4;
  localparam int unsigned AutomaskRegIndexWidth = 6;

  // Settings of one crossing as the lanes use them
  typedef struct packed {
    logic                          enable;
    logic [AutomaskCountWidth-1:0] needed;
    logic [AutomaskCountWidth-1:0] slack;
  } automask_set_t;

  typedef struct packed {
    logic                          valid;
    logic                          active;
    logic [AutomaskPixelWidth-1:0] pixel;
  } automask_entry_t;

  typedef struct packed {
    logic                           valid;
    logic [AutomaskPixelWidth-1:0]  pixel;
    logic [AutomaskCountWidth-1:0]  needed;
    logic [AutomaskCountWidth-1:0]  slack;
    logic [AutomaskMissedWidth-1:0] missed;
    logic                           repeat_seen;
    logic                           fired;
  } automask_candidate_t;

  // Register-bank access: clear request and the entry shown for reading
  typedef struct packed {
    logic                             clear;
    logic                             layer;
    logic [AutomaskRegIndexWidth-1:0] index;
  } automask_access_t;

  typedef struct packed {
    logic                               clear_pending;
    logic [AutomaskLayerCountWidth-1:0] used;
    logic [AutomaskLayerCountWidth-1:0] candidates;
    automask_entry_t                    entry;
  } automask_status_t;

  // Per-cycle counter increments of one layer
  typedef struct packed {
    logic [AutomaskLaneCountWidth-1:0] full;
    logic [AutomaskLaneCountWidth-1:0] entered;
    logic [AutomaskLaneCountWidth-1:0] masked;
  } automask_events_t;
  // Spy readout and occupancy histograms
  localparam int unsigned SpySegmentWords = 16;
  localparam int unsigned SpyCaptureWords = 512;
  localparam int unsigned SpyAddrWidth = 9;
  localparam int unsigned SpyCountWidth = SpyAddrWidth + 1;
  localparam int unsigned SpySegmentWidth = 5;
  localparam int unsigned SpyRatioWidth = 4;
  localparam int unsigned SpyDataWidth = 32;
  localparam int unsigned SpyCheckWidth = secded_check_width(SpyDataWidth);
  localparam int unsigned SpyRamWidth = SpyDataWidth + SpyCheckWidth;
  localparam int unsigned HistBinWidth = 16;
  localparam int unsigned HistAddrWidth = 10;
  localparam int unsigned HistPendingWidth = RowWidth + 1;

  typedef struct packed {
    logic                     enable;
    logic                     layer;
    logic [LaneWidth-1:0]     bus;
    logic [SpyRatioWidth-1:0] ratio;
  } spy_cfg_t;

  typedef struct packed {
    logic [1:0] held;
  } spy_status_t;

  // Closed capture, as the segment sender reads it
  typedef struct packed {
    logic [CrossingNumWidth-1:0] number;
    logic                        layer;
    logic [LaneWidth-1:0]        bus;
    logic [SpyCountWidth-1:0]    count;
    logic [CountWidth-1:0]       dropped;
  } spy_record_t;

  typedef struct packed {
    logic captured;
    logic skipped;
    logic dropped;
    logic segment_sent;
    logic single_error;
    logic double_error;
  } spy_events_t;

  typedef struct packed {
    logic                     enable;
    logic                     clear;
    logic [CountWidth-1:0]    crossings;
    logic [HistAddrWidth-1:0] addr;
  } hist_cfg_t;

  typedef struct packed {
    logic                  busy;
    logic                  done;
    logic [CountWidth-1:0] count;
  } hist_status_t;


  // Triggered readout buffer
  localparam int unsigned TriggerSlots = 4;
  localparam int unsigned TriggerSlotWidth = $clog2(TriggerSlots);
  localparam int unsigned TriggerSlotWords = 512;
  localparam int unsigned TriggerWordAddrWidth = $clog2(TriggerSlotWords);
  localparam int unsigned TriggerAddrWidth = TriggerSlotWidth + TriggerWordAddrWidth;
  localparam int unsigned TriggerCountWidth = TriggerWordAddrWidth + 1;
  localparam int unsigned TriggerDataWidth = 32;
  localparam int unsigned TriggerCheckWidth = secded_check_width(TriggerDataWidth);
  localparam int unsigned TriggerRamWidth = TriggerDataWidth + TriggerCheckWidth;
  localparam int unsigned TriggerLanes = NumLayers * BusesPerLayer;
  localparam int unsigned TriggerCountWords = TriggerLanes / 2;
  localparam int unsigned TriggerLatencyWidth = 2;

  typedef struct packed {
    logic                           enable;
    logic [TriggerLatencyWidth-1:0] latency;
  } trigger_cfg_t;

  typedef struct packed {
    logic [1:0] held;
    logic       sending;
  } trigger_status_t;

  typedef struct packed {
    logic received;
    logic served;
    logic refused_off;
    logic refused_gone;
    logic refused_busy;
    logic dropped;
    logic segment_sent;
    logic single_error;
    logic double_error;
  } trigger_events_t;


  // Raw segment offered by a source (spy or trigger readout) to the shared segment sender
  localparam int unsigned RawSegmentWords = 16;
  localparam int unsigned RawSegmentIndexWidth = 5;
  localparam int unsigned RawWordCountWidth = $clog2(RawSegmentWords + 1);
  localparam int unsigned RawSources = 2;
  localparam int unsigned RawSourceSpy = 0;
  localparam int unsigned RawSourceTrigger = 1;

  typedef struct packed {
    logic [3:0]                      frame_type;
    logic                            last;
    logic                            layer;
    logic [LaneWidth-1:0]            bus;
    logic [CrossingNumWidth-1:0]     number;
    logic [RawSegmentIndexWidth-1:0] segment;
    logic [RawWordCountWidth-1:0]    count;
    logic [CountWidth-1:0]           field;
    logic                            truncated;
    logic                            count_words;
  } raw_segment_t;

  // Hit word returned by a source two cycles after the sender's read
  typedef struct packed {
    logic [31:0] word;
    logic        single_error;
    logic        double_error;
  } raw_word_t;

endpackage
