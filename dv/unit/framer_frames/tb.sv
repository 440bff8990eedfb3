// Output framer test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Crossings = 40;
  localparam int unsigned BodyWords = 16;
  localparam int unsigned Fields = 2 * BodyWords;
  localparam logic [31:0] Idle = 32'hBCBC_BCBC;

  logic                           rst_n;

  crossing_tag_t  [ NumSlots-1:0] tags;
  front_stats_t   [NumLayers-1:0] front_stats;
  logic           [NumLayers-1:0] front_valid;
  cluster_stats_t [NumLayers-1:0] cluster_stats;
  logic           [NumLayers-1:0] cluster_valid;
  store_stats_t   [NumLayers-1:0] store_stats;
  logic           [NumLayers-1:0] store_valid;
  logic                           stub_valid;
  stub_t                          stub;
  logic                           stub_ready;
  logic                           end_valid;
  back_stats_t                    end_in;
  logic                           end_ready;
  logic           [         31:0] out_data;
  logic                           out_ctrl;
  logic                           frame_sent;
  logic                           seu;

  // What each crossing sent into the framer
  crossing_tag_t                  tag_of            [Crossings];
  front_stats_t                   front_of          [Crossings] [NumLayers];
  cluster_stats_t                 cluster_of        [Crossings] [NumLayers];
  store_stats_t                   store_of          [Crossings] [NumLayers];
  back_stats_t                    end_of            [Crossings];
  stub_t                          stubs_of          [Crossings] [        $];

  int                             frames_seen;
  int                             frames_sent;
  int                             stubs_seen;
  int                             idle_in_frame;

  // Per-layer drivers, so that no two processes write one vector
  front_stats_t                   front_stats_lane  [NumLayers];
  logic                           front_valid_lane  [NumLayers];
  cluster_stats_t                 cluster_stats_lane[NumLayers];
  logic                           cluster_valid_lane[NumLayers];
  store_stats_t                   store_stats_lane  [NumLayers];
  logic                           store_valid_lane  [NumLayers];

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
    assign front_stats[layer]   = front_stats_lane[layer];
    assign front_valid[layer]   = front_valid_lane[layer];
    assign cluster_stats[layer] = cluster_stats_lane[layer];
    assign cluster_valid[layer] = cluster_valid_lane[layer];
    assign store_stats[layer]   = store_stats_lane[layer];
    assign store_valid[layer]   = store_valid_lane[layer];
  end

  hsl_framer u_dut (
      .clk_i                (clk),
      .rst_tmr_ni           ({3{rst_n}}),
      .rst_ni               (rst_n),
      .tags_i               (tags),
      .front_stats_i        (front_stats),
      .front_stats_valid_i  (front_valid),
      .cluster_stats_i      (cluster_stats),
      .cluster_stats_valid_i(cluster_valid),
      .store_stats_i        (store_stats),
      .store_stats_valid_i  (store_valid),
      .stub_valid_i         (stub_valid),
      .stub_i               (stub),
      .stub_ready_o         (stub_ready),
      .end_valid_i          (end_valid),
      .end_i                (end_in),
      .end_ready_o          (end_ready),
      .slot_i               ('0),
      .raw_request_i        (1'b0),
      .raw_grant_o          (),
      .raw_valid_i          (1'b0),
      .raw_word_i           ('0),
      .raw_ctrl_i           (1'b0),
      .raw_last_i           (1'b0),
      .out_data_o           (out_data),
      .out_ctrl_o           (out_ctrl),
      .frame_sent_o         (frame_sent),
      .seu_o                (seu)
  );

  `include "hsl_unit_crc16.svh"

  function automatic logic [15:0] sat_sum(input int a, input int b);
    return (a + b > 65535) ? 16'hFFFF : 16'(a + b);
  endfunction

  // Trailer fields in the order of the specification
  function automatic void expected_fields(input int crossing, input int emitted,
                                          output logic [15:0] field[Fields]);
    int index;
    logic [15:0] flags;
    back_stats_t record;
    record = end_of[crossing];
    index  = 0;
    for (int layer = 1; layer >= 0; layer--) begin
      layer_counts_t counts;
      counts = front_of[crossing][layer].counts;
      field[index++] = counts.received;
      field[index++] = counts.clustered;
      field[index++] = counts.masked;
      field[index++] = counts.rej_parity;
      field[index++] = counts.rej_range;
      field[index++] = counts.rej_duplicate;
      field[index++] = counts.rej_order;
      field[index++] = counts.rej_cap;
    end
    field[index++] = cluster_of[crossing][1].clusters;
    field[index++] = cluster_of[crossing][0].clusters;
    field[index++] =
        sat_sum(cluster_of[crossing][0].fragments_merged, cluster_of[crossing][1].fragments_merged);
    field[index++] =
        sat_sum(cluster_of[crossing][0].wide_clusters, cluster_of[crossing][1].wide_clusters);
    field[index++] = sat_sum(cluster_of[crossing][0].table_full_clusters,
                             cluster_of[crossing][1].table_full_clusters);
    field[index++] =
        sat_sum(store_of[crossing][0].clusters_discarded, store_of[crossing][1].clusters_discarded);
    field[index++] =
        sat_sum(store_of[crossing][0].store_region_full, store_of[crossing][1].store_region_full);
    field[index++] = record.store_double;
    field[index++] = record.window_dropped;
    field[index++] = record.bottoms_unprocessed;
    field[index++] = record.stubs_passed;
    field[index++] = 16'(emitted);
    field[index++] = record.stubs_truncated;
    field[index++] = record.table_double;
    flags = '0;
    flags[15] = record.stub_buffer_double;
    flags[14] = front_of[crossing][0].mask_double || front_of[crossing][1].mask_double;
    flags[13] = record.stubs_truncated != 0;
    flags[12] = record.table_double != 0;
    flags[11] = record.bottoms_unprocessed != 0;
    flags[10] = record.window_dropped != 0;
    flags[9] = record.store_double != 0;
    flags[8] = store_of[crossing][0].store_region_full != 0 || store_of[crossing][1].store_region_full != 0;
    flags[7] = cluster_of[crossing][0].table_full_clusters != 0 || cluster_of[crossing][1].table_full_clusters != 0;
    flags[6] = front_of[crossing][0].hit_cap_reached || front_of[crossing][1].hit_cap_reached;
    flags[5] = cluster_of[crossing][0].fragment_double || cluster_of[crossing][1].fragment_double;
    flags[4] = cluster_of[crossing][0].queue_double || cluster_of[crossing][1].queue_double;
    flags[3] = cluster_of[crossing][0].edge_double || cluster_of[crossing][1].edge_double;
    field[index++] = flags;
    field[index] = 16'h0000;
  endfunction

  // A count that is often zero, sometimes large
  function automatic logic [15:0] some_count(input int stream);
    case (random_range(stream,
        3
    ))
      0, 1: return '0;
      2: return 16'(random_range(stream, 20));
      default: return 16'(random_word(stream));
    endcase
  endfunction

  // Frame parser: idle, header, stubs, trailer header, body
  typedef enum int {
    ParseIdle,
    ParseStubs,
    ParseBody
  } parse_e;
  parse_e        parse;
  int            body_index;
  int            stub_index;
  logic   [15:0] crc;
  logic   [15:0] field      [Fields];

  always @(posedge clk) begin
    if (!rst_n) begin
      if (out_data !== Idle || out_ctrl !== 1'b1) begin
        errors++;
        $error("output %h ctrl %b during reset", out_data, out_ctrl);
      end
      parse <= ParseIdle;
    end else begin
      if (frame_sent) frames_sent++;
      case (parse)
        ParseIdle: begin
          if (out_ctrl && out_data == Idle) begin
          end else if (out_ctrl && out_data[31:28] == 4'h1) begin
            crossing_tag_t tag;
            tag = tag_of[frames_seen];
            if (out_data !== {4'h1, 4'h0, 2'b00, tag.bank_select, tag.calibration, tag.resync, tag.inserted,
                              tag.late, tag.id_mismatch, tag.number}) begin
              errors++;
              $error("frame %0d: header %h", frames_seen, out_data);
            end
            crc = crc_step(16'hFFFF, out_data, 32);
            stub_index = 0;
            parse <= ParseStubs;
          end else begin
            errors++;
            $error("word %h ctrl %b outside a frame", out_data, out_ctrl);
          end
        end
        ParseStubs: begin
          if (out_ctrl && out_data == Idle) begin
            idle_in_frame++;
          end else if (!out_ctrl) begin
            if (stub_index >= stubs_of[frames_seen].size() || out_data !== stubs_of[frames_seen][stub_index]) begin
              errors++;
              $error("frame %0d: stub %0d is %h", frames_seen, stub_index, out_data);
            end
            crc = crc_step(crc, out_data, 32);
            stub_index++;
            stubs_seen++;
          end else if (out_data === {4'h2, 12'h000, tag_of[frames_seen].number}) begin
            if (stub_index != stubs_of[frames_seen].size()) begin
              errors++;
              $error("frame %0d: %0d stubs, expected %0d", frames_seen, stub_index,
                     stubs_of[frames_seen].size());
            end
            crc = crc_step(crc, out_data, 32);
            expected_fields(frames_seen, stub_index, field);
            body_index = 0;
            parse <= ParseBody;
          end else begin
            errors++;
            $error("frame %0d: word %h ctrl %b in the stub section", frames_seen, out_data,
                   out_ctrl);
          end
        end
        ParseBody: begin
          logic [31:0] expected;
          if (body_index == BodyWords - 1) begin
            crc = crc_step(crc, {field[2*body_index], 16'h0}, 16);
            field[2*body_index+1] = crc;
          end else begin
            crc = crc_step(crc, {field[2*body_index], field[2*body_index+1]}, 32);
          end
          expected = {field[2*body_index], field[2*body_index+1]};
          if (out_ctrl !== 1'b0 || out_data !== expected) begin
            errors++;
            $error("frame %0d: body word %0d is %h ctrl %b, expected %h", frames_seen, body_index,
                   out_data, out_ctrl, expected);
          end
          body_index++;
          if (body_index == BodyWords) begin
            frames_seen++;
            parse <= ParseIdle;
          end
        end
        default: ;
      endcase
    end
  end

  // Stats records of one crossing at random times
  task automatic send_records(input int crossing, input int spread);
    int unsigned slot;
    slot = crossing % NumSlots;
    for (int layer = 0; layer < NumLayers; layer++) begin
      front_of[crossing][layer] = front_stats_t'(random_bits(StreamMain, $bits(front_stats_t)));
      front_of[crossing][layer].counts.rej_parity = some_count(StreamMain);
      front_of[crossing][layer].mask_double = (random_range(StreamMain, 4) == 0);
      front_of[crossing][layer].hit_cap_reached = (random_range(StreamMain, 4) == 0);
      front_of[crossing][layer].slot = SlotWidth'(slot);
      cluster_of[crossing][layer] = cluster_stats_t'(random_bits(StreamMain, $bits(cluster_stats_t)));
      cluster_of[crossing][layer].table_full_clusters = some_count(StreamMain);
      cluster_of[crossing][layer].fragments_merged = some_count(StreamMain);
      cluster_of[crossing][layer].slot = SlotWidth'(slot);
      store_of[crossing][layer] = store_stats_t'(random_word(StreamMain));
      store_of[crossing][layer].store_region_full = some_count(StreamMain);
      store_of[crossing][layer].clusters_discarded = some_count(StreamMain);
      store_of[crossing][layer].slot = SlotWidth'(slot);
    end
    for (int kind = 0; kind < 3; kind++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        automatic int k = kind;
        automatic int l = layer;
        automatic int delay = random_range(StreamMain, spread);
        fork
          begin
            repeat (delay) @(posedge clk);
            case (k)
              0: begin
                front_stats_lane[l] <= front_of[crossing][l];
                front_valid_lane[l] <= 1'b1;
                @(posedge clk);
                front_valid_lane[l] <= 1'b0;
              end
              1: begin
                cluster_stats_lane[l] <= cluster_of[crossing][l];
                cluster_valid_lane[l] <= 1'b1;
                @(posedge clk);
                cluster_valid_lane[l] <= 1'b0;
              end
              default: begin
                store_stats_lane[l] <= store_of[crossing][l];
                store_valid_lane[l] <= 1'b1;
                @(posedge clk);
                store_valid_lane[l] <= 1'b0;
              end
            endcase
          end
        join_none
      end
    end
    wait fork;
  endtask

  // Stubs of one crossing, then its end record
  task automatic send_stream(input int crossing, input int count);
    int unsigned slot;
    int truncated;
    int gap;
    slot = crossing % NumSlots;
    @(posedge clk);
    for (int index = 0; index < count; index++) begin
      stub_t value;
      gap = (random_range(StreamData, 2) == 0) ? random_range(StreamData, 4, 1) : 0;
      if (gap != 0) begin
        stub_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      value = stub_t'(random_word(StreamData));
      stubs_of[crossing].push_back(value);
      stub <= value;
      stub_valid <= 1'b1;
      @(negedge clk);
      while (!stub_ready) @(negedge clk);
      @(posedge clk);
    end
    stub_valid <= 1'b0;
    truncated = (random_range(StreamData, 3) == 0) ? random_range(StreamData, 50) : 0;
    end_of[crossing] = back_stats_t'(random_bits(StreamData, $bits(back_stats_t)));
    end_of[crossing].slot = SlotWidth'(slot);
    end_of[crossing].store_double = some_count(StreamData);
    end_of[crossing].window_dropped = some_count(StreamData);
    end_of[crossing].bottoms_unprocessed = some_count(StreamData);
    end_of[crossing].table_double = some_count(StreamData);
    end_of[crossing].stubs_truncated = 16'(truncated);
    end_of[crossing].stubs_passed = 16'(count + truncated);
    end_of[crossing].stub_buffer_double = (random_range(StreamData, 4) == 0);
    end_in <= end_of[crossing];
    end_valid <= 1'b1;
    @(negedge clk);
    while (!end_ready) @(negedge clk);
    @(posedge clk);
    end_valid <= 1'b0;
  endtask

  initial begin
    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    tags = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      front_stats_lane[layer]   = '0;
      front_valid_lane[layer]   = 1'b0;
      cluster_stats_lane[layer] = '0;
      cluster_valid_lane[layer] = 1'b0;
      store_stats_lane[layer]   = '0;
      store_valid_lane[layer]   = 1'b0;
    end
    stub_valid = 1'b0;
    stub = '0;
    end_valid = 1'b0;
    end_in = '0;
    errors = 0;
    frames_seen = 0;
    frames_sent = 0;
    stubs_seen = 0;
    idle_in_frame = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("tb: %0d crossings, records before and after the stubs", Crossings);

    fork
      // Records run up to two crossings ahead of the frames
      begin
        for (int crossing = 0; crossing < Crossings; crossing++) begin
          while (frames_sent + 2 < crossing) @(posedge clk);
          tag_of[crossing] = crossing_tag_t'(random_bits(StreamMain, $bits(crossing_tag_t)));
          tag_of[crossing].number = 16'(crossing + 100);
          tags[crossing%NumSlots] = tag_of[crossing];
          send_records(crossing, (crossing % 5 == 0) ? 300 : 40);
        end
      end
      begin
        for (int crossing = 0; crossing < Crossings; crossing++) begin
          while (frames_sent + 2 < crossing || tags[crossing%NumSlots].number != 16'(crossing + 100)) begin
            @(posedge clk);
          end
          send_stream(crossing, (crossing % 7 == 3) ? 0 : random_range(StreamData, 60));
          if (crossing % 10 == 9) $display("tb: %0d crossings sent", crossing + 1);
        end
      end
    join

    while (frames_seen < Crossings) @(posedge clk);
    repeat (10) @(posedge clk);
    $display("tb: %0d frames, %0d stubs, %0d idle words inside frames", frames_seen, stubs_seen,
             idle_in_frame);
    if (frames_sent != Crossings) begin
      errors++;
      $error("frame_sent pulsed %0d times for %0d frames", frames_sent, Crossings);
    end
    if (seu) begin
      errors++;
      $error("voter mismatch without upsets");
    end
    finish_test(errors);
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("TEST FAILED: time-out after %0d frames", frames_seen);
    $finish;
  end

endmodule
