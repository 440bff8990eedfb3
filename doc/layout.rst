Layout by units
===============

The whole design is too large for one run of the layout flow on a 24 GB machine, so ``make pnr`` lays it out
unit by unit. Every unit is synthesized alone and taken through the stock flow at the
slow and fast corners with the same settings (``syn/pnr/config.mk``) and the same constraints
(``syn/hsl_unit.sdc``), and its routed netlist is proved equal to its RTL. A unit passes when every net is
routed, the router reports no DRC or antenna violation, setup and hold slack are not negative at either corner
and the proof holds. You can run one unit with ``make pnr-unit PNR_UNIT=UNIT[:NAME=VALUE,...]``.

``make pnr`` runs every unit even after one has failed, prints the rows of all units at the end and fails if
any unit misses or has no complete row. ``PNR_JOBS`` units are laid out side by side (default 1), each on
``PNR_CORES`` cores, and the largest units (``PNR_FIRST``) are started first, so that they overlap. Two units at
a time on two cores each take about 5 GB together at their peak.

Budgets between units
---------------------

Every unit port is constrained as one end of a path between two units. An input arrives 5.0 ns after the clock
edge and an output must be valid 5.5 ns before the next edge. With the clock uncertainty of 0.25 ns, the two
budgets add up to the cycle less the uncertainty plus 0.333 ns, which is left for the wire between the units,
so two units that each meet the file also meet the path between them. The minimum input delay is 0.5 ns and
the minimum output delay -0.5 ns, so every output must hold for 0.5 ns after the edge, which the receiving
unit's hold check assumes.

Two rules follow for the RTL. A unit has no combinational path from an input port to an output port, because
such a path could never meet both budgets, and a block that holds several units keeps its own logic in a
control module whose outputs leave from flops (``hsl_top_ctrl``, ``hsl_correlation_ctrl``, ``hsl_table_ctrl``,
``hsl_cluster_layer_ctrl``). A valid and ready handshake between two units must therefore answer from flops.
Where it cannot, the parent forms it with a gate or two between registered outputs of its units, and that
path is timed in no unit: the table forms ``cand_ready_o``, ``end_ready_o`` and ``seu_o`` this way, the
cluster layer selects the flags of its body queues and routes the emitted clusters, and the correlation unit
clears the lanes' bottom and head copy requests with the control's registered ``read_hold``. The framer grants a spy
segment one cycle after the request, the stub packer takes stubs and the end record through a register slice
(``hsl_stub_slice``) of two pairs per lane, and the boundary merger takes runs through a slice of two entries
per side.

Units
-----

Each unit is laid out with the parameters of its instances in the default build. A parameter is listed where
the default build gives it a value other than the module's default, and where its instances differ in more
than a constant. The clusterers of the first and the last bus and the correlator lanes of the first and the
last region have no neighbour on one side, and the inner ones differ from each other only in constants, so
three clusterers cover the eight buses and three lanes cover the eight regions. The boundary mergers differ
only in the constant of their boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Modules
   * - ``hsl_reset_sync``
     - ``hsl_reset_sync``
   * - ``hsl_top_ctrl:NumSeuSources=14``
     - ``hsl_top_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_slow_ctrl``
     - ``hsl_slow_ctrl``, ``hsl_regbank``, ``hsl_counter_bank``, ``hsl_i2c_target``, ``hsl_i2c_filter``,
       ``hsl_sync``, ``hsl_tmr_reg``
   * - ``hsl_crossing_ctrl:TriggerEnable=1``
     - ``hsl_crossing_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_histogram_ctrl``
     - ``hsl_histogram_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_spy``
     - ``hsl_spy``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_raw_sender``
     - ``hsl_raw_sender``, ``hsl_tmr_reg``
   * - ``hsl_trigger``
     - ``hsl_trigger``, ``hsl_trigger_lane``, ``hsl_trigger_ctrl``, ``hsl_reset_stage``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_front_layer:Layer=0``, ``hsl_front_layer:Layer=1``
     - ``hsl_front_layer``, ``hsl_intake``, ``hsl_mask``, ``hsl_automask``, ``hsl_time_corr``,
       ``hsl_hit_stats``, ``hsl_histogram``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_clusterer:Bus=0``, ``hsl_clusterer:Bus=3``,
       ``hsl_clusterer:Bus=7``
     - ``hsl_clusterer`` and the ``hsl_cluster_*`` modules below it (edges, edge columns, links, scan and
       store, emitter, labeller, line buffer, numbers, records, roots, window, close keys), RAM wrappers,
       SECDED, ``hsl_tmr_reg``
   * - ``hsl_boundary_merger``
     - ``hsl_boundary_merger``, ``hsl_boundary_walk``, ``hsl_boundary_output``,
       ``hsl_cluster_fragment_store``, RAM wrappers, SECDED, ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_cluster_body_queue``
     - ``hsl_cluster_body_queue``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_cluster_body_stage``
     - ``hsl_cluster_body_stage``
   * - ``hsl_cluster_layer_ctrl``
     - ``hsl_cluster_layer_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_cluster_store:Layer=0``, ``hsl_cluster_store:Layer=1``
     - ``hsl_cluster_store``, ``hsl_cluster_store_region``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_correlation_ctrl``
     - ``hsl_correlation_ctrl``, ``hsl_correlation_reads``, ``hsl_slot_deadline``, ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_correlator_lane:Region=0``, ``hsl_correlator_lane:Region=3``,
       ``hsl_correlator_lane:Region=7``
     - ``hsl_correlator_lane``, ``hsl_correlator_issue``, ``hsl_correlator_bottom``,
       ``hsl_correlator_window``, ``hsl_correlator_compare``, ``hsl_correlator_rank``, ``hsl_fifo``,
       ``hsl_tmr_reg``
   * - ``hsl_table_lane``
     - ``hsl_table_lane``, RAM wrappers, SECDED
   * - ``hsl_table_ctrl``
     - ``hsl_table_ctrl``, SECDED, ``hsl_tmr_reg``
   * - ``hsl_packer_stage``
     - ``hsl_packer_stage``, ``hsl_stub_slice``, ``hsl_packer``, ``hsl_slot_deadline``, RAM wrappers, SECDED,
       ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_framer``
     - ``hsl_framer``, ``hsl_tmr_reg``

``hsl_top``, ``hsl_correlation``, ``hsl_table`` and ``hsl_cluster_layer`` hold only instances, wiring and
the few gates named above, so every module that holds logic lies in one of the units of the list.

Results
-------

The table gives the row that layout printed for every unit on the current RTL and settings. Slacks are in ns,
worst and total, after route with extracted parasitics, recovery and removal included. Time is the wall time of
the unit from synthesis to the end of the proof. Every net of every unit is routed.

Every row was made by ``make pnr-unit`` or ``make pnr`` with ``PNR_CORES=2``, with other units and
simulations running on the machine beside it. A unit is laid out again whenever a change touches its RTL or its
parameters.

Every unit meets setup and hold at both corners. Two units release or report from flops so that a signal
that reaches many endpoints or a port has a whole cycle. ``hsl_trigger`` holds 16 ring macros on a die of
20.4 mm², and its triplicated reset is released one edge late from flops of its own (``hsl_reset_stage``),
so the reset tree has the cycle instead of what is left after the port's input budget. The clusterer sends
its table-full report (``overflow_o``) from a flop one cycle after the hit, so the free count over the 66
open-table entries stays inside the unit.

.. list-table::
   :header-rows: 1
   :widths: 24 8 7 5 7 5 10 10 10 10 5 5 6

   * - Unit
     - Cells
     - Flops
     - Macros
     - Die (mm²)
     - Util. (%)
     - Setup slow
     - Setup fast
     - Hold slow
     - Hold fast
     - DRC, antenna
     - Equal
     - Time (s)
   * - ``hsl_reset_sync``
     - 33
     - 6
     - 0
     - 0.0225
     - 5.1
     - +2.019 / 0
     - +3.558 / 0
     - +0.597 / 0
     - +0.221 / 0
     - 0, 0
     - yes
     - 45
   * - ``hsl_top_ctrl:NumSeuSources=14``
     - 1,086
     - 139
     - 0
     - 0.0576
     - 45.7
     - +2.090 / 0
     - +3.589 / 0
     - +0.239 / 0
     - +0.203 / 0
     - 0, 0
     - yes
     - 116
   * - ``hsl_crossing_ctrl:TriggerEnable=1``
     - 12,862
     - 2,404
     - 0
     - 0.4441
     - 56.5
     - +0.849 / 0
     - +3.317 / 0
     - +0.260 / 0
     - +0.197 / 0
     - 0, 0
     - yes
     - 121
   * - ``hsl_slow_ctrl``
     - 15,950
     - 2,544
     - 0
     - 0.5198
     - 55.6
     - +0.133 / 0
     - +2.773 / 0
     - +0.229 / 0
     - +0.188 / 0
     - 0, 0
     - yes
     - 80
   * - ``hsl_histogram_ctrl``
     - 461
     - 64
     - 0
     - 0.0203
     - 60.4
     - +0.942 / 0
     - +3.122 / 0
     - +0.251 / 0
     - +0.223 / 0
     - 0, 0
     - yes
     - 43
   * - ``hsl_spy``
     - 4,833
     - 537
     - 2
     - 0.8392
     - 47.8
     - +0.059 / 0
     - +2.734 / 0
     - +0.267 / 0
     - +0.177 / 0
     - 0, 0
     - yes
     - 314
   * - ``hsl_trigger``
     - 97,501
     - 15,110
     - 16
     - 20.4035
     - 47.1
     - +0.174 / 0
     - +2.688 / 0
     - +0.064 / 0
     - +0.081 / 0
     - 0, 0
     - yes
     - 323
   * - ``hsl_raw_sender``
     - 2,310
     - 296
     - 0
     - 0.0781
     - 58.3
     - +0.517 / 0
     - +2.931 / 0
     - +0.244 / 0
     - +0.203 / 0
     - 0, 0
     - yes
     - 126
   * - ``hsl_front_layer:Layer=0``
     - 165,466
     - 27,745
     - 8
     - 7.8476
     - 51.4
     - +0.524 / 0
     - +3.043 / 0
     - +0.542 / 0
     - +0.129 / 0
     - 0, 0
     - yes
     - 966
   * - ``hsl_front_layer:Layer=1``
     - 170,253
     - 27,745
     - 8
     - 7.8603
     - 51.4
     - +0.504 / 0
     - +3.030 / 0
     - +0.427 / 0
     - +0.069 / 0
     - 0, 0
     - yes
     - 764
   * - ``hsl_clusterer:Bus=0``
     - 247,751
     - 26,660
     - 2
     - 6.7829
     - 53.9
     - +0.126 / 0
     - +2.819 / 0
     - +0.507 / 0
     - +0.129 / 0
     - 0, 0
     - yes
     - 890
   * - ``hsl_clusterer:Bus=3``
     - 287,430
     - 31,312
     - 3
     - 7.9336
     - 54.5
     - +0.074 / 0
     - +2.716 / 0
     - +0.364 / 0
     - +0.131 / 0
     - 0, 0
     - yes
     - 1079
   * - ``hsl_clusterer:Bus=7``
     - 164,458
     - 17,753
     - 1
     - 4.6530
     - 53.5
     - +0.558 / 0
     - +2.948 / 0
     - +0.166 / 0
     - +0.126 / 0
     - 0, 0
     - yes
     - 562
   * - ``hsl_boundary_merger``
     - 25,676
     - 3,701
     - 4
     - 1.8199
     - 50.7
     - +0.846 / 0
     - +3.058 / 0
     - +0.242 / 0
     - +0.177 / 0
     - 0, 0
     - yes
     - 147
   * - ``hsl_cluster_body_queue``
     - 7,882
     - 869
     - 2
     - 0.4800
     - 60.0
     - +0.308 / 0
     - +2.831 / 0
     - +0.231 / 0
     - +0.127 / 0
     - 0, 0
     - yes
     - 61
   * - ``hsl_cluster_body_stage``
     - 588
     - 104
     - 0
     - 0.0232
     - 84.1
     - +2.211 / 0
     - +3.636 / 0
     - +0.238 / 0
     - +0.204 / 0
     - 0, 0
     - yes
     - 53
   * - ``hsl_cluster_layer_ctrl``
     - 7,936
     - 911
     - 0
     - 0.1960
     - 70.7
     - +0.638 / 0
     - +2.993 / 0
     - +0.241 / 0
     - +0.168 / 0
     - 0, 0
     - yes
     - 60
   * - ``hsl_cluster_store:Layer=0``
     - 34,603
     - 5,110
     - 16
     - 3.5396
     - 49.6
     - +0.755 / 0
     - +3.021 / 0
     - +0.105 / 0
     - +0.098 / 0
     - 0, 0
     - yes
     - 565
   * - ``hsl_cluster_store:Layer=1``
     - 142,148
     - 22,818
     - 16
     - 6.7012
     - 53.0
     - +0.325 / 0
     - +2.941 / 0
     - +0.444 / 0
     - +0.141 / 0
     - 0, 0
     - yes
     - 329
   * - ``hsl_correlation_ctrl``
     - 47,566
     - 8,114
     - 0
     - 2.8900
     - 29.0
     - +0.350 / 0
     - +2.958 / 0
     - +0.333 / 0
     - +0.056 / 0
     - 0, 0
     - yes
     - 157
   * - ``hsl_correlator_lane:Region=0``
     - 125,166
     - 16,430
     - 0
     - 3.6712
     - 53.3
     - +0.577 / 0
     - +2.913 / 0
     - +0.403 / 0
     - +0.136 / 0
     - 0, 0
     - yes
     - 519
   * - ``hsl_correlator_lane:Region=3``
     - 126,154
     - 16,430
     - 0
     - 3.6711
     - 53.4
     - +0.416 / 0
     - +2.880 / 0
     - +0.452 / 0
     - +0.146 / 0
     - 0, 0
     - yes
     - 517
   * - ``hsl_correlator_lane:Region=7``
     - 124,593
     - 16,430
     - 0
     - 3.6637
     - 53.4
     - +0.318 / 0
     - +2.817 / 0
     - +0.560 / 0
     - +0.158 / 0
     - 0, 0
     - yes
     - 500
   * - ``hsl_table_lane``
     - 10,618
     - 874
     - 8
     - 1.2818
     - 48.8
     - +0.167 / 0
     - +2.764 / 0
     - +0.051 / 0
     - +0.162 / 0
     - 0, 0
     - yes
     - 81
   * - ``hsl_table_ctrl``
     - 5,421
     - 428
     - 0
     - 0.1338
     - 66.0
     - +0.102 / 0
     - +2.758 / 0
     - +0.257 / 0
     - +0.165 / 0
     - 0, 0
     - yes
     - 75
   * - ``hsl_packer_stage``
     - 22,517
     - 3,041
     - 3
     - 1.1775
     - 52.4
     - +0.306 / 0
     - +2.859 / 0
     - +0.275 / 0
     - +0.087 / 0
     - 0, 0
     - yes
     - 84
   * - ``hsl_framer``
     - 16,375
     - 2,602
     - 0
     - 0.5080
     - 58.5
     - +0.612 / 0
     - +2.983 / 0
     - +0.237 / 0
     - +0.197 / 0
     - 0, 0
     - yes
     - 183


Margins
-------

Every unit meets setup and hold at both corners. The spy readout (+0.059 ns), the inner clusterer (+0.074 ns)
and the table control (+0.102 ns) have the thinnest setup margins at the slow corner, and the table lane
(+0.051 ns) and the trigger buffer (+0.064 ns) the thinnest hold margins. The lanes and the
correlation control exchange requests, marks, start, abort and read results only from flops, as Cluster stores
and stub correlator describes under Lane reads, so no path crosses between the two units within a cycle.

Every unit is proved with each X of its RTL matched by any value.
