// Correlation abort accounting

module tb;

  `include "abort_bench.svh"

  initial begin
    bench_start("correlation abort test");

    run_normal("warm_up", 20);

    // Not started: every stored bottom is unprocessed
    abort_unstarted("unstarted", '{40, 10, 0, 25, 5, 60, 33, 1}, LayerBottom);
    abort_unstarted("unstarted_top_leads", '{0, 2, 7, 0, 90, 41, 128, 12}, LayerTop);
    for (int delay = 0; delay < 16; delay++) begin
      abort_unstarted_quick($sformatf("unstarted_quick_%0d", delay), '{9, 30, 2, 0, 12, 40, 5, 1},
                            delay % 2, delay, delay >= 12);
    end
    abort_unstarted_twice("unstarted_twice", '{20, 0, 3, 50, 9, 1, 0, 64},
                          '{0, 33, 8, 2, 70, 5, 17, 0}, LayerBottom);

    // Held lanes 0-3 with many bottoms, lanes 4-7 finish
    abort_running("held_low_lanes", '{100, 80, 120, 64, 12, 0, 20, 7}, OutcomeAbortRunning, 8'h0f,
                  LayerBottom, 3);

    // Held lanes 4-7 with many bottoms, lanes 0-3 finish
    abort_running("held_high_lanes", '{5, 17, 0, 9, 90, 128, 70, 100}, OutcomeAbortRunning, 8'hf0,
                  LayerTop, 40);

    // Every lane held, uneven counts
    abort_running("held_all_lanes", '{128, 3, 50, 90, 30, 0, 110, 75}, OutcomeAbortRunning, 8'hff,
                  LayerTop, 3);

    // Abort in mid-flow with a random table, checked by the invariant alone
    gap_percent = 20;
    abort_running("mid_flow", '{70, 100, 40, 128, 20, 90, 60, 110}, OutcomeAbortRunning, 8'h00,
                  LayerBottom, 1, 40, 60);
    gap_percent = 0;

    // Every bottom compared before the claim: nothing is unprocessed
    abort_running("compared_before_claim", '{8, 3, 0, 10, 6, 12, 1, 9}, OutcomeAbortFinished, 8'hff,
                  LayerTop, 10);

    // The second victim is stopped while the first still drains
    abort_chain("chain_running", '{60, 0, 90, 20, 100, 33, 0, 70}, OutcomeAbortRunning,
                '{12, 50, 3, 0, 0, 77, 20, 9}, LayerBottom);
    abort_chain("chain_compared", '{8, 3, 0, 10, 6, 12, 1, 9}, OutcomeAbortFinished,
                '{30, 0, 44, 5, 11, 0, 64, 2}, LayerTop);

    // Claims around the start of the victim's correlation
    for (int delay = 0; delay < 30; delay++) begin
      abort_near_start($sformatf("near_start_%0d", delay), '{60, 20, 90, 40, 128, 10, 70, 100},
                       delay, delay % 2);
    end

    // Claims while the end record waits for end_ready
    abort_after_lanes("end_record_held", '{6, 0, 9, 2, 4, 11, 0, 3}, 10, 1'b1, LayerBottom);
    abort_after_lanes("end_record_held_top", '{1, 1, 1, 1, 0, 0, 0, 0}, 3, 1'b1, LayerTop);

    run_normal("after_aborts", 30);

    bench_finish();
  end

endmodule
