// Testbench random streams

`timescale 1ns / 1ps

package hsl_tb_random_pkg;

  // Each process that draws has a stream of its own, so that the values it gets do not depend on
  // the order in which the simulator runs processes of the same time step. Parallel drivers of
  // lanes or instances take StreamLane plus their number.
  localparam int StreamMain = 0;
  localparam int StreamData = 1;
  localparam int StreamStray = 2;
  localparam int StreamUpset = 3;
  localparam int StreamReady = 4;
  localparam int StreamTiming = 5;
  localparam int StreamExtra = 6;
  localparam int StreamLane = 16;
  localparam int NumStreams = 128;

  longint unsigned random_state[NumStreams];
  bit              random_seeded = 1'b0;

  // Mix one 64-bit value (splitmix64 finalizer)
  function automatic longint unsigned random_mix(input longint unsigned value);
    longint unsigned mixed;
    mixed = value;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Start every stream from the seed and its own number
  function automatic void random_seed(input int seed);
    for (int stream = 0; stream < NumStreams; stream++) begin
      random_state[stream] = random_mix({32'(seed), 32'(stream)} ^ 64'h5DEE_CE66_D1CE_4E5B);
    end
    random_seeded = 1'b1;
  endfunction

  // Next 64 bits of one stream (splitmix64). A bench that does not seed the streams itself gets
  // them seeded from +seed at the first draw, whichever process makes it.
  function automatic longint unsigned random_next(input int stream);
    if (!random_seeded) begin
      int seed;
      if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: random stream drawn without +seed");
      random_seed(seed);
    end
    if (stream < 0 || stream >= NumStreams) $fatal(1, "tb: random stream %0d does not exist", stream);
    random_state[stream] += 64'h9E37_79B9_7F4A_7C15;
    return random_mix(random_state[stream]);
  endfunction

  // 32 random bits, in place of $urandom
  function automatic int unsigned random_word(input int stream);
    longint unsigned value;
    value = random_next(stream);
    return value[63:32];
  endfunction

  // A value between the two limits, both included and in either order, in place of $urandom_range
  function automatic int unsigned random_range(input int stream,
                                               input int unsigned maximum,
                                               input int unsigned minimum = 0);
    longint unsigned low;
    longint unsigned high;
    low = 64'((minimum < maximum) ? minimum : maximum);
    high = 64'((minimum < maximum) ? maximum : minimum);
    return 32'(low + random_next(stream) % (high - low + 1));
  endfunction

  // Random bits for a wide value, drawn 32 at a time from the low end
  function automatic logic [255:0] random_bits(input int stream, input int count);
    logic [255:0] bits;
    bits = '0;
    for (int low = 0; low < count && low < 256; low += 32) bits[low+:32] = random_word(stream);
    return bits;
  endfunction

endpackage
