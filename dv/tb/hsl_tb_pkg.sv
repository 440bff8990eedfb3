// Top-level testbench support

`timescale 1ns / 1ps

package hsl_tb_pkg;

  // Reference model
  import "DPI-C" function void hm_model_reset(input int time_walk_enable);
  import "DPI-C" function void hm_reg_write(input int addr, input int data);
  import "DPI-C" function int hm_reg_expect(input int addr);
  import "DPI-C" function int hm_reg_expect_slack(input int addr);
  import "DPI-C" function void hm_swap_request(input int running);
  import "DPI-C" function void hm_fcmd_calibration();
  import "DPI-C" function void hm_fcmd_resync();
  import "DPI-C" function void hm_fcmd_invalid();
  import "DPI-C" function void hm_rej_window(input int layer);
  import "DPI-C" function int hm_bank_select();
  import "DPI-C" function int hm_swap_pending();
  import "DPI-C" function void hm_table_set_double(input int bank, input int word, input int value);
  import "DPI-C" function longint unsigned hm_table_word(input int bank, input int word);
  import "DPI-C" function int hm_counter();

  import "DPI-C" function int hm_xing_new();
  import "DPI-C" function void hm_xing_push(input int handle, input int lane, input int offset,
                                            input int unsigned word);
  import "DPI-C" function int hm_xing_lane_count(input int handle, input int lane);
  import "DPI-C" function int unsigned hm_xing_lane_word(input int handle, input int lane,
                                                         input int index);
  import "DPI-C" function int hm_xing_lane_offset(input int handle, input int lane,
                                                  input int index);
  import "DPI-C" function int hm_xing_total(input int handle);
  import "DPI-C" function int hm_xing_start(input int handle, input longint cycle,
                                            input int payload, input int inserted);
  import "DPI-C" function void hm_xing_late(input int handle, input int payload,
                                            input int restart_offset);
  import "DPI-C" function void hm_xing_close(input int handle, input int close_offset,
                                             input int resync);
  import "DPI-C" function void hm_xing_discard(input int handle, input int running);

  import "DPI-C" function int hm_out_word(input longint cycle, input int unsigned data,
                                          input int ctrl);
  import "DPI-C" function int hm_frames_pending();
  import "DPI-C" function int hm_frames_checked();
  import "DPI-C" function int hm_errors();
  import "DPI-C" function int hm_latency_max();
  import "DPI-C" function void hm_latency_clear();
  import "DPI-C" function int hm_idle_fill();
  import "DPI-C" function int hm_aborted_frames();
  import "DPI-C" function int hm_passed_max();
  import "DPI-C" function int hm_expected_rej_total(input int layer, input int cause);
  import "DPI-C" function void hm_set_tolerant(input int on);
  import "DPI-C" function void hm_require_exact(input int on);
  import "DPI-C" function int hm_expected_field(input int number, input int index);
  import "DPI-C" function int hm_exact_frames();
  import "DPI-C" function int hm_loose_frames();
  import "DPI-C" function int hm_window_drop_frames();
  import "DPI-C" function int hm_window_drop_total();
  import "DPI-C" function int hm_band_load_max();
  import "DPI-C" function void hm_note(input string text);
  import "DPI-C" function void hm_mask_error(input int layer, input int bus, input int word,
                                             input int kind);
  import "DPI-C" function void hm_store_error(input int layer, input int col_half, input int row_half,
                                              input int kind);
  import "DPI-C" function void hm_queue_error(input int layer, input int bus, input int kind,
                                              input int dropped);
  import "DPI-C" function void hm_stub_buffer_error(input int kind);
  import "DPI-C" function void hm_set_buffer_loose(input int on);
  import "DPI-C" function int hm_buffer_truncated_frames();
  import "DPI-C" function int hm_buffer_double_dropped();

  import "DPI-C" function int unsigned hm_hit_word(input int col, input int row, input int toa,
                                                   input int tot);
  import "DPI-C" function int hm_secded_check_bits(input int data_bits);
  import "DPI-C" function int unsigned hm_secded_encode(input longint unsigned data,
                                                        input int data_bits);
  import "DPI-C" function int hm_secded_selftest(input int data_bits, input int seed);

  // Triggered readout model
  import "DPI-C" function void hm_trig_build(input int trigger_enable);
  import "DPI-C" function int hm_trig_command(input longint cycle, input int running);
  import "DPI-C" function int hm_trig_in_segment();
  import "DPI-C" function int hm_trig_outstanding();
  import "DPI-C" function int hm_trig_finish();
  import "DPI-C" function int hm_trig_segments_seen();
  import "DPI-C" function int hm_trig_served_seen();
  import "DPI-C" function int hm_trig_sending();
  import "DPI-C" function int hm_trig_sending_segments_left();
  import "DPI-C" function int hm_trig_held();
  import "DPI-C" function int hm_trig_newest_slot(input int back);
  import "DPI-C" function int hm_trig_newest_number(input int back);
  import "DPI-C" function int hm_trig_newest_kept(input int back, input int lane);
  import "DPI-C" function int hm_trig_word_error(input int back, input int lane, input int word,
                                                 input longint unsigned flip);
  import "DPI-C" function int hm_trig_double_segments();

  // Generator
  import "DPI-C" function void hm_gen_seed(input int seed);
  import "DPI-C" function void hm_gen_clear();
  import "DPI-C" function void hm_gen_pixel(input int layer, input int col, input int row,
                                            input int toa, input int tot);
  import "DPI-C" function void hm_gen_pairs(input int count, input int col_low, input int col_high,
                                            input int second);
  import "DPI-C" function int hm_gen_crossing(input int handle, input int signals,
                                              input int out_of_time, input int steep,
                                              input int wide, input int noise,
                                              input int fill_per_bus, input int spread);
  import "DPI-C" function int hm_gen_table(input int bend_max);
  import "DPI-C" function int hm_gen_table_wide(input int bend_max, input int region_mask);
  import "DPI-C" function int hm_gen_cluster_fill(input int hits_per_bus,
                                                  input int signals_per_region);
  import "DPI-C" function int hm_gen_even_grid(input int per_column, input int top_row_shift,
                                               input int bottom_toa, input int dt_min,
                                               input int dt_span);
  import "DPI-C" function int hm_gen_table_count();
  import "DPI-C" function int hm_gen_table_address(input int index);
  import "DPI-C" function int unsigned hm_gen_table_half(input int index, input int half);
  import "DPI-C" function int hm_gen_random(input int range);

  // Fast-command words
  localparam logic [2:0] FcmdNop = 3'b000;
  localparam logic [2:0] FcmdTrigger = 3'b001;
  localparam logic [2:0] FcmdStart = 3'b011;
  localparam logic [2:0] FcmdResync = 3'b101;
  localparam logic [2:0] FcmdCal = 3'b110;
  localparam logic [2:0] FcmdSwap = 3'b111;

  function automatic logic [7:0] fcmd_word(input logic [2:0] cmd_type, input logic [3:0] payload);
    logic [6:0] body;
    body = {cmd_type, payload};
    return {body, ^body};
  endfunction

  // Register addresses
  localparam int RegChipId = 'h0000;
  localparam int RegVersion = 'h0001;
  localparam int RegControl = 'h0002;
  localparam int RegStatus = 'h0003;
  localparam int RegOptions = 'h0004;
  localparam int RegWindowLength = 'h0010;
  localparam int RegIdleClose = 'h0011;
  localparam int RegHitCap = 'h0012;
  localparam int RegToaWindow = 'h0013;
  localparam int RegWdPeriod = 'h0014;
  localparam int RegWdTolerance = 'h0015;
  localparam int RegWdGuard = 'h0016;
  localparam int RegBendWindow = 'h0020;
  localparam int RegRowTolerance = 'h0021;
  localparam int RegDtMin = 'h0022;
  localparam int RegDtShift = 'h0023;
  localparam int RegRtEdge0 = 'h0024;
  localparam int RegRegionOffset0 = 'h0030;
  localparam int RegDefaultDecision = 'h0038;
  localparam int RegStubLimit = 'h0039;
  localparam int RegTimewalk0 = 'h0100;
  localparam int RegOffset0 = 'h0200;
  localparam int RegMaskAddr = 'h0300;
  localparam int RegMaskData = 'h0301;
  localparam int RegMaskCmd = 'h0302;
  localparam int RegTableAddr = 'h0400;
  localparam int RegTableData0 = 'h0401;
  localparam int RegCntRej0 = 'h0800;
  localparam int RegCntRej1 = 'h0808;
  localparam int RegCntFcmdInvalid = 'h0810;
  localparam int RegCntWatchdog = 'h0811;
  localparam int RegCntLateStart = 'h0812;
  localparam int RegCntIdMismatch = 'h0813;
  localparam int RegCntSwapIgnored = 'h0814;
  localparam int RegCntShadowRefused = 'h0815;
  localparam int RegCntSeu = 'h0816;
  localparam int RegCntFrames = 'h0817;
  localparam int RegReadbackCrc0 = 'h0405;
  localparam int RegReadbackCrc1 = 'h0406;
  localparam int RegCntMaskSingle = 'h0820;
  localparam int RegCntMaskDouble = 'h0821;
  localparam int RegCntStoreSingle = 'h0822;
  localparam int RegCntStoreDouble = 'h0823;
  localparam int RegCntTableSingle = 'h0824;
  localparam int RegCntTableDouble = 'h0825;
  localparam int RegCntScrubSingle = 'h0826;
  localparam int RegCntScrubDouble = 'h0827;
  localparam int RegCntStubBufferSingle = 'h0828;
  localparam int RegCntStubBufferDouble = 'h0829;
  localparam int RegCntClusterTableFull = 'h082A;
  localparam int RegAutomaskControl = 'h0500;
  localparam int RegAutomaskStatus = 'h0501;
  localparam int RegAutomaskN = 'h0502;
  localparam int RegAutomaskT = 'h0503;
  localparam int RegAutomaskUsed0 = 'h0504;
  localparam int RegAutomaskCandidates0 = 'h0506;
  localparam int RegAutomaskEntry0 = 'h0580;
  localparam int RegCntAutomask = 'h0830;
  localparam int RegCntFragSingle = 'h082B;
  localparam int RegCntFragDouble = 'h082C;
  localparam int RegCntQueueSingle = 'h082D;
  localparam int RegCntQueueDouble = 'h082E;
  localparam int RegCntEdgeSingle = 'h0836;
  localparam int RegCntEdgeDouble = 'h0837;
  localparam int RegCntSpyDouble = 'h083D;
  localparam int RegHistControl = 'h0600;
  localparam int RegHistCrossings = 'h0601;
  localparam int RegHistCount = 'h0602;
  localparam int RegHistStatus = 'h0603;
  localparam int RegHistAddr = 'h0604;
  localparam int RegHistData = 'h0680;
  localparam int RegSpyControl = 'h0700;
  localparam int RegSpySelect = 'h0701;
  localparam int RegSpyRatio = 'h0702;
  localparam int RegSpyStatus = 'h0703;
  localparam int RegCntSpy = 'h0838;
  localparam int RegTriggerControl = 'h0710;
  localparam int RegTriggerLatency = 'h0711;
  localparam int RegTriggerStatus = 'h0712;
  localparam int RegCntTrigReceived = 'h0840;
  localparam int RegCntTrigServed = 'h0841;
  localparam int RegCntTrigRefusedOff = 'h0842;
  localparam int RegCntTrigRefusedGone = 'h0843;
  localparam int RegCntTrigRefusedBusy = 'h0844;
  localparam int RegCntTrigDropped = 'h0845;
  localparam int RegCntTrigSegments = 'h0846;
  localparam int RegCntTrigSingle = 'h0847;
  localparam int RegCntTrigDouble = 'h0848;

  // Control and status bits
  localparam int ControlRunEnable = 0;
  localparam int ControlWatchdogEnable = 1;
  localparam int ControlSwapRequest = 2;
  localparam int ControlClearCounters = 3;
  localparam int ControlReadbackStart = 4;
  localparam int StatusInitDone = 0;
  localparam int StatusRunning = 1;
  localparam int StatusSwapPending = 2;
  localparam int StatusBankSelect = 3;
  localparam int StatusMaskBusy = 4;
  localparam int StatusShadowRefused = 6;
  localparam int StatusReadbackBusy = 5;
  localparam int StatusMaskRefused = 7;
  localparam int StatusReadbackSingle = 8;
  localparam int StatusReadbackDouble = 9;

  // Testbench state that the components share
  longint cycle = 0;
  longint progress_cycle = 0;
  int     errors = 0;
  bit     model_running = 1'b0;
  int     control_value = 0;
  longint next_start_cycle = -1;
  longint last_start_cycle = -1;

  // Outcomes of the trigger commands sent, oldest first
  int trigger_outcomes[$];

  function automatic void fail(input string text);
    errors++;
    $error("tb: %s", text);
  endfunction

  // Mark progress for the cycle watchdog
  function automatic void kick();
    progress_cycle = cycle;
  endfunction

  // Options of one driven crossing
  typedef struct {
    int cycles;
    int payload;
    bit send_start;
    bit inserted;
    int late_at;
    int late_payload;
    int resync_at;
    int swap_at;
    int swap2_at;
    int cal_at;
    int invalid_at;
    logic [7:0] invalid_word;
    int trigger_at;
    int trigger2_at;
    bit follows;
    bit model;
  } xing_opts_t;

  function automatic xing_opts_t xing_defaults(input int cycles = 640);
    xing_opts_t opts;
    opts.cycles = cycles;
    opts.payload = -1;
    opts.send_start = 1'b1;
    opts.inserted = 1'b0;
    opts.late_at = -1;
    opts.late_payload = -1;
    opts.resync_at = -1;
    opts.swap_at = -1;
    opts.swap2_at = -1;
    opts.cal_at = -1;
    opts.invalid_at = -1;
    opts.invalid_word = 8'h00;
    opts.trigger_at = -1;
    opts.trigger2_at = -1;
    opts.follows = 1'b1;
    opts.model = 1'b1;
    return opts;
  endfunction

  // Upset injection: every bound injector registers its path here at time zero
  int    seu_registered = 0;
  string seu_paths[$];
  int    seu_target = -1;
  int    seu_copy = 0;
  int    seu_bit = 0;
  int    seu_done = 0;
  string seu_last_path;
  event  seu_fire;

  function automatic void seu_register(input string path);
    seu_paths.push_back(path);
    seu_registered++;
  endfunction

  // Number a register by the order of its path, since simulators start the injectors in their own
  // order and seu_target must pick the same register in each
  function automatic int seu_rank(input string path);
    seu_rank = 0;
    foreach (seu_paths[index]) begin
      if (seu_paths[index] < path) seu_rank++;
    end
  endfunction

  // RAM error injection: every bound probe whose RAM matches the request flips the mask in one word
  typedef enum int {
    RamFlipNow,
    RamFlipAfterWrite,
    RamFlipAfterRead,
    RamFlipBeforeRead,
    RamWriteNow,
    RamCheckNow
  } ram_mode_e;

  int           ram_registered = 0;
  string        ram_paths[$];
  int           ram_applied = 0;
  int           ram_limit = 0;
  int           ram_generation = 0;
  int           ram_target_width = 0;
  int           ram_target_depth = 0;
  int           ram_target_word = 0;
  string        ram_target_path = "";
  ram_mode_e    ram_mode = RamFlipNow;
  bit           ram_verbose = 1'b1;
  logic [511:0] ram_target_mask;
  int           ram_mismatches = 0;
  int           ram_last_index = -1;
  string        ram_last_path = "";
  event         ram_fire;
  // Accesses of the RAM that ram_watch_path names, counted from the last ram_watch_fire
  string        ram_watch_path = "";
  int           ram_watch_writes = 0;
  int           ram_watch_reads = 0;
  int           ram_watch_peak = 0;
  // Accesses that break the queue order of the watched RAM: a write over a word not yet read, a read
  // of a word not written since the watch began or already read, a write out of address order
  int           ram_watch_overwrites = 0;
  int           ram_watch_stray_reads = 0;
  int           ram_watch_order_errors = 0;
  // Cycles of the first write and the first read of the watched RAM, -1 before them
  longint       ram_watch_first_write = -1;
  longint       ram_watch_first_read = -1;
  event         ram_watch_fire;

  function automatic void ram_register(input string path, input int depth, input int width);
    ram_registered++;
    ram_paths.push_back($sformatf("%0d x %0d %s", depth, width, path));
  endfunction

  // A path matches when it holds every comma-separated part of the pattern
  function automatic bit ram_path_matches(input string path, input string pattern);
    int start;
    start = 0;
    for (int index = 0; index <= pattern.len(); index++) begin
      if (index == pattern.len() || pattern[index] == ",") begin
        if (index > start && !contains(path, pattern.substr(start, index - 1))) return 1'b0;
        start = index + 1;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit contains(input string text, input string part);
    for (int index = 0; index + part.len() <= text.len(); index++) begin
      if (text.substr(index, index + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage
