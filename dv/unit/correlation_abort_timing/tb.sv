// Correlation abort timing corners

module tb;

  `include "abort_bench.svh"

  initial begin
    bench_start("correlation abort timing test");

    run_normal("warm_up", 20);

    // The lagging layer's bottoms of the victim arrive after the claim
    abort_unstarted("late_bottoms", '{40, 10, 0, 25, 5, 60, 33, 1}, LayerTop, 1'b1);
    abort_unstarted("late_tops", '{40, 10, 0, 25, 5, 60, 33, 1}, LayerBottom, 1'b1);
    abort_unstarted_twice("unstarted_twice_top_leads", '{7, 7, 0, 0, 100, 2, 1, 30},
                          '{44, 0, 6, 12, 0, 3, 90, 1}, LayerTop);

    // Claims after the lanes are done, across the settling time and handshake of the end record
    for (int delay = 0; delay < 14; delay++) begin
      abort_after_lanes($sformatf("after_lanes_%0d", delay), '{6, 0, 9, 2, 4, 11, 0, 3}, delay,
                        1'b0, delay % 2);
    end

    run_normal("after_aborts", 30);

    bench_finish();
  end

endmodule
