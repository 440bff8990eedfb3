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
edge and an output must be valid 5.0 ns after it, so two units that each meet the file also meet the path
between them, with 0.417 ns of the 10.417 ns cycle left for the wire. The minimum input delay is 0.5 ns and the
minimum output delay -0.5 ns, so every output must hold for 0.5 ns after the edge, which the receiving unit's
hold check assumes.

Two rules follow for the RTL. A unit has no combinational path from an input port to an output port, because
such a path would get 0.167 ns. For the same reason the top and the correlation block hold only instances and
wiring, and their own logic sits in a control module of its own (``hsl_top_ctrl`` and
``hsl_correlation_ctrl``) whose outputs leave from flops. A valid and ready handshake between two units must
therefore answer from flops. The framer grants a spy segment one cycle after the request and is ready for stubs
and the end record in every cycle of a stub frame, and the stub packer takes stubs and the end record through a
register slice (``hsl_stub_slice``) of two pairs per lane.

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
   * - ``hsl_cluster_store:Layer=0``, ``hsl_cluster_store:Layer=1``
     - ``hsl_cluster_store``, ``hsl_cluster_store_region``, RAM wrappers, SECDED, ``hsl_tmr_reg``
   * - ``hsl_correlation_ctrl``
     - ``hsl_correlation_ctrl``, ``hsl_tmr_reg``
   * - ``hsl_correlator_lane``
     - ``hsl_correlator_lane``, ``hsl_correlator_window``, ``hsl_correlator_compare``,
       ``hsl_correlator_rank``, ``hsl_fifo``, ``hsl_tmr_reg``
   * - ``hsl_packer_stage``
     - ``hsl_packer_stage``, ``hsl_stub_slice``, ``hsl_packer``, RAM wrappers, SECDED, ``hsl_fifo``,
       ``hsl_tmr_reg``
   * - ``hsl_framer``
     - ``hsl_framer``, ``hsl_tmr_reg``

``hsl_top`` and ``hsl_correlation`` hold no logic of their own. Two parts of the design are not covered by the
list above. The acceptance table (``hsl_table`` and ``hsl_table_lane``) is laid out by its own units once it is
split into lanes and a control module. The cluster layer's own logic in ``hsl_cluster_layer`` (the done-pulse
sequencing, the body staging registers and the statistics, about 100,000 cells over both layers) sits beside
its clusterer, merger and body queue instances and has no unit yet.
