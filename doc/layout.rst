Layout by units
===============

The whole design is over four million cells, too large for one run of the layout flow on a 24 GB machine, so
``make pnr`` lays it out unit by unit. Every unit is synthesized alone and taken through the stock flow at the
slow and fast corners with the same settings (``syn/pnr/config.mk``) and the same constraints
(``syn/hsl_unit.sdc``), and its routed netlist is proved equal to its RTL. A unit passes when every net is
routed, the router reports no DRC or antenna violation, setup and hold slack are not negative at either corner
and the proof holds. You can run one unit with ``make pnr-unit PNR_UNIT=UNIT[:NAME=VALUE,...]``.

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
path is timed in no unit: the table forms ``cand_ready_o``, ``end_ready_o`` and ``seu_o`` this way, and the
cluster layer selects the flags of its body queues and routes the emitted clusters. The framer grants a spy
segment one cycle after the request, the stub packer takes stubs and the end record through a register slice
(``hsl_stub_slice``) of two pairs per lane, and the boundary merger takes runs through a slice of two entries
per side.

Units
-----

Each unit is given with the parameters of its instances in the top. A parameter is listed only where it
changes the netlist beyond a constant. The clusterers of the first and the last bus have no neighbour on one
side, and the inner buses differ from each other only in constants, so three clusterers cover the eight. The
boundary mergers differ only in the constant of their boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Modules
   * - ``hsl_reset_sync``
     - ``hsl_reset_sync``
   * - ``hsl_top_ctrl``
     - ``hsl_top_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_slow_ctrl``
     - ``hsl_slow_ctrl``, ``hsl_regbank``, ``hsl_counter_bank``, ``hsl_i2c_target``, ``hsl_i2c_filter``,
       ``hsl_sync``, ``hsl_tmr_reg``
   * - ``hsl_crossing_ctrl``
     - ``hsl_crossing_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_histogram_ctrl``
     - ``hsl_histogram_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_spy``
     - ``hsl_spy``, ``hsl_spy_sender``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_front_layer:Layer=0``, ``hsl_front_layer:Layer=1``
     - ``hsl_front_layer``, ``hsl_intake``, ``hsl_mask``, ``hsl_automask``, ``hsl_time_corr``,
       ``hsl_hit_stats``, ``hsl_histogram``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_clusterer:Bus=0,NumBanks=2``, ``hsl_clusterer:Bus=3,NumBanks=2``,
       ``hsl_clusterer:Bus=7,NumBanks=2``
     - ``hsl_clusterer`` and the ``hsl_cluster_*`` modules below it (edges, edge columns, links, scan and
       store, emitter, labeller, line buffer, numbers, records, roots, window, close keys), RAM wrappers,
       SECDED, ``hsl_tmr_reg``
   * - ``hsl_boundary_merger:NumBanks=2``
     - ``hsl_boundary_merger``, ``hsl_boundary_output``, ``hsl_cluster_fragment_store``, RAM wrappers,
       SECDED, ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_cluster_body_queue``
     - ``hsl_cluster_body_queue``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_cluster_body_stage``
     - ``hsl_cluster_body_stage``
   * - ``hsl_cluster_layer_ctrl``
     - ``hsl_cluster_layer_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_cluster_store:Layer=0``, ``hsl_cluster_store:Layer=1``
     - ``hsl_cluster_store``, ``hsl_cluster_store_region``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_correlation_ctrl``
     - ``hsl_correlation_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_correlator_lane``
     - ``hsl_correlator_lane``, ``hsl_correlator_bottom``, ``hsl_correlator_window``,
       ``hsl_correlator_compare``, ``hsl_correlator_rank``, ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_table_lane``
     - ``hsl_table_lane``, RAM wrappers, SECDED
   * - ``hsl_table_ctrl``
     - ``hsl_table_ctrl``, SECDED, ``hsl_tmr_reg``
   * - ``hsl_packer_stage``
     - ``hsl_packer_stage``, ``hsl_stub_slice``, ``hsl_packer``, RAM wrappers, SECDED, ``hsl_fifo``,
       ``hsl_tmr_reg``
   * - ``hsl_framer``
     - ``hsl_framer``, ``hsl_tmr_reg``

``hsl_top``, ``hsl_correlation``, ``hsl_table`` and ``hsl_cluster_layer`` hold only instances, wiring and
the few gates named above, so every module that holds logic lies in one of the units of the list.

Results
-------

Each row below is the line that ``make pnr-unit`` prints for the unit, on the RTL and settings of this
revision. Slacks are in ns, worst and total, after route with extracted parasitics, recovery and removal
included. Every routed netlist is proved equal to its RTL.

.. list-table::
   :header-rows: 1
   :widths: 26 9 8 6 8 6 11 11 11 11 5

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
   * - ``hsl_reset_sync``
     - 33
     - 6
     - 0
     - 0.0225
     - 5.1
     - +2.489 / 0
     - +4.045 / 0
     - +0.614 / 0
     - +0.221 / 0
     - 0, 0
   * - ``hsl_top_ctrl``
     - 1,045
     - 139
     - 0
     - 0.0290
     - 100.0
     - +2.481 / 0
     - +4.038 / 0
     - +0.023 / 0
     - +0.153 / 0
     - 0, 0
   * - ``hsl_crossing_ctrl``
     - 12,853
     - 2,391
     - 0
     - 0.4418
     - 56.5
     - +0.085 / 0
     - +3.043 / 0
     - +0.255 / 0
     - +0.195 / 0
     - 0, 0
   * - ``hsl_slow_ctrl``
     - 14,972
     - 2,381
     - 0
     - 0.4870
     - 55.8
     - +0.107 / 0
     - +3.060 / 0
     - +0.207 / 0
     - +0.141 / 0
     - 0, 0
   * - ``hsl_histogram_ctrl``
     - 462
     - 64
     - 0
     - 0.0203
     - 61.1
     - +1.297 / 0
     - +3.564 / 0
     - +0.340 / 0
     - +0.207 / 0
     - 0, 0
   * - ``hsl_spy``
     - 5,631
     - 649
     - 2
     - 0.8650
     - 47.7
     - +0.894 / 0
     - +3.457 / 0
     - +0.263 / 0
     - +0.132 / 0
     - 0, 0
   * - ``hsl_front_layer:Layer=0``
     - 163,351
     - 27,745
     - 8
     - 7.8462
     - 51.0
     - +0.179 / 0
     - +3.123 / 0
     - +0.279 / 0
     - +0.144 / 0
     - 0, 0
   * - ``hsl_front_layer:Layer=1``
     - 166,245
     - 27,745
     - 8
     - 7.8910
     - 51.1
     - +0.530 / 0
     - +3.301 / 0
     - +0.180 / 0
     - +0.127 / 0
     - 0, 0
   * - ``hsl_cluster_body_queue``
     - 7,420
     - 869
     - 2
     - 0.4800
     - 59.4
     - -0.976 / -2.897
     - -0.313 / -0.927
     - +0.193 / 0
     - -0.023 / -0.028
     - 0, 0
   * - ``hsl_cluster_store:Layer=0``
     - 34,814
     - 5,110
     - 16
     - 3.5392
     - 49.5
     - +1.921 / 0
     - +3.821 / 0
     - +0.093 / 0
     - +0.100 / 0
     - 0, 0
   * - ``hsl_cluster_store:Layer=1``
     - 139,284
     - 22,818
     - 16
     - 6.7066
     - 52.5
     - +0.833 / 0
     - +3.354 / 0
     - +0.163 / 0
     - +0.067 / 0
     - 0, 0
   * - ``hsl_correlation_ctrl``
     - 31,931
     - 5,281
     - 0
     - 2.8900
     - 19.1
     - -1.112 / -1303.686
     - -0.370 / -342.173
     - +0.241 / 0
     - -0.030 / -0.080
     - 0, 0
   * - ``hsl_correlator_lane``
     - 116,747
     - 14,912
     - 0
     - 3.4430
     - 52.4
     - -1.002 / -5.424
     - -0.316 / -1.586
     - +0.346 / 0
     - +0.005 / 0
     - 0, 0
   * - ``hsl_packer_stage``
     - 21,912
     - 2,885
     - 3
     - 1.1383
     - 53.8
     - +0.724 / 0
     - +3.265 / 0
     - +0.387 / 0
     - +0.163 / 0
     - 0, 0
   * - ``hsl_framer``
     - 16,413
     - 2,587
     - 0
     - 0.5063
     - 58.4
     - +0.648 / 0
     - +3.291 / 0
     - +0.317 / 0
     - +0.191 / 0
     - 0, 0

Misses
------

Three units miss setup at the slow corner. Two of the misses are paths through the top store read port of a
lane, which the budget between units cannot carry as the port is built today.

``hsl_correlation_ctrl`` misses by -1.112 ns, from ``read_double_i`` to ``top_data_o`` (total -1,303.686 ns).
The arbiters grant a lane's top read in the cycle of its request, and the read data and its valid go to the
lane in the cycle they leave the store, because the lane counts a read as returned exactly
``StoreReadLatency`` cycles after its grant. Inside the flat correlation block these paths had the whole
cycle. As a unit of their own they run from an input to an output and get 0.167 ns. To close them, the lane
must take its grant from a flop and its top read data one cycle later, with its in-flight register one stage
longer, so that the control can register both.

``hsl_correlator_lane`` misses by -1.002 ns, from ``right_marks_i`` to ``top_req_o``, because the lane's top
read request is decided from the neighbour's band marks in the same cycle. The request must come from a flop,
or the marks must be registered in the lane ahead of its start.

``hsl_cluster_body_queue`` misses by -0.976 ns, from ``out_slot_i`` to ``waiting_o``, and by -0.023 ns of hold
at the fast corner, from a pointer copy to ``slot_empty_o``. The queue tells the region output of the cluster
layer in the same cycle whether a cluster of the requested crossing is waiting. Its outputs must leave from
flops, which belongs to the rework of the cluster layer's region outputs.

The clusterers and the boundary merger are listed for the layout, and their rows follow the rework of the
boundary merge. The acceptance table is laid out by its own units after its split.
