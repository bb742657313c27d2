Synthesis and timing
====================

The block is synthesized at full size for ASAP7 with the OpenROAD flow, and the
netlist is timed with OpenSTA before placement. ``make synth`` does both. It
needs ``FLOW_HOME`` to point at the flow, runs outside CI, and writes
everything under ``build/syn``. The numbers on this page come from one run of
the same flow steps and report script (``syn/timing.tcl``) started by hand on
the whole of ``lpw_top``, on the RTL of the first complete integration. The RTL
has changed since, so ``make synth`` must be rerun to refresh them. No unit was
synthesized alone.

Flow setup
----------

- ``syn/config.mk`` reads ``rtl/lpw.f`` through the slang frontend with
  ``LPW_ASAP7_MACROS`` defined, so every array over 4,096 bits is built from
  the platform's ``fakeram7`` and ``fakeregfile`` macros.
- Synthesis keeps the units as separate modules (``SYNTH_HIERARCHICAL = 1``),
  so area and paths can be told apart per unit. Logic is not optimized across
  unit boundaries.
- ``syn/constraints.sdc`` has one clock of 1,666 ps on ``clk_i``. Every input
  and output has a maximum delay of 500 ps (30% of the period). The minimum
  input delay is 50 ps, and the minimum output delay is -50 ps, which stands for
  a 50 ps hold time at the receiver.
- The kill pins are asynchronous, so the path from each pin into its first
  synchronizer flop is false.
- ``syn/timing.tcl`` reports setup at the slow corner (WC, 0.63 V, 100 C) and
  hold at the fast corner (BC, 0.77 V, 25 C). Recovery and removal checks are
  cut there because the reset tree is not buffered before placement.

The netlist is timed with pin loads only. There is no placement, no wire
parasitics, no clock tree (the clock is ideal) and no buffering. Nothing past
synthesis was run: floorplan, placement, clock tree synthesis, routing and
parasitic extraction are left to ``make pnr``, which has not been run.

Results
-------

Synthesis of the whole block took 44 minutes on one core, and the timing
report took 4 minutes. Most of the synthesis time goes to the read multiplexers
of the tiled order record RAM.

Area
~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um\ :sup:`2`)
   * - ``u_ingress``
     - 29,766
     - 16
     - 8,352
   * - ``u_core``
     - 170,477
     - 456
     - 343,475
   * - ``u_order_table``
     - 243,593
     - 2,560
     - 742,450
   * - ``u_exec_path``
     - 12,623
     - 0
     - 1,831
   * - ``u_egress``
     - 103,701
     - 0
     - 14,083
   * - ``u_ctrl``
     - 17,498
     - 0
     - 2,356
   * - ``u_audit``
     - 3,120
     - 4
     - 843
   * - top level
     - 1,250
     - 0
     - 117
   * - total
     - 582,028
     - 3,036
     - 1,113,506

Cells are standard cells. Area counts standard cells and macros at their LEF
size, without the placement halo, and the macros are nearly all of it.

Setup at the slow corner
~~~~~~~~~~~~~~~~~~~~~~~~

A path is counted in the unit of its endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Failing endpoints
     - Endpoints
   * - ``u_ingress``
     - 239
     - 0
     - 11,595
   * - ``u_core``
     - -24,104
     - 6,947
     - 165,448
   * - ``u_order_table``
     - -86,908
     - 158,086
     - 751,448
   * - ``u_exec_path``
     - 433
     - 0
     - 2,562
   * - ``u_egress``
     - -301
     - 8,308
     - 21,279
   * - ``u_ctrl``
     - -6
     - 6
     - 7,230
   * - ``u_audit``
     - 234
     - 0
     - 1,660
   * - output ports
     - 461
     - 0
     - 1,188

The failures in ``u_core`` and ``u_order_table`` come from unbuffered nets,
not from logic depth. The synthesized netlist drives the address and write
data pins of every tile of a tiled RAM from one flop, with fanouts in the
thousands, and without buffers such a net takes tens of nanoseconds. These
numbers say nothing yet about the logic in those units.

Worst paths
~~~~~~~~~~~

Depth counts the cells between the launching flop (or port) and the endpoint.
Where many bits of one bus fail together, one bit is listed.

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Depth
     - Start
     - End
     - Path
   * - -86,908
     - 5
     - ``u_order_table/write_q[325]``
     - index slot macro ``wdata_in``
     - The stage-10 write register of the order table drives the write data
       of all 16 index slot RAMs through ``wr`` without buffers.
   * - -70,011
     - 6
     - ``u_order_table/write_q[323]``
     - ``u_order_table/write_q[323]``
     - The same net, through the record forwarding compares back into
       ``write_next``.
   * - -68,789
     - 9
     - ``u_order_table/write_q[325]``
     - walker view bank macro ``wen_in``
     - The same net into the row decode of the eight walker view banks.
   * - -24,104
     - 13
     - ``u_order_table/wr[321]``
     - ``u_core/u_exposure_store/s1_q[190]``
     - The in-flight write is forwarded into the record view of a cancel or
       replace (``view_mid`` in ``lpw_order_table``), whose position set is
       picked by ``ser_rd_set_o`` in ``lpw_order_check`` and becomes the
       serializer read address (``rd_id`` and ``pos_raddr`` in
       ``lpw_exposure_store``) and ``s1_q``. The start net has a fanout of 263
       and takes 8.2 ns alone.
   * - -301
     - 40
     - ``u_ingress/op_o[8]``
     - reject FIFO write pointer in ``u_egress``
     - The granted op is compared against held replaces in
       ``lpw_exec_path`` (``replace_held_o``, ``hold_now``, ``release_blocked``),
       which gates ``release_ready_o``. In the same cycle ``lpw_egress`` picks a
       late abort by that ready (``late_eligible``, ``late_ack``) and steers it
       into ``rej_push`` and the reject FIFO.
   * - -6
     - 31
     - ``u_core/u_exposure_store/w1_q[1155]``
     - ``u_ctrl/event_count_q[317]``
     - The saturation event (``saturation_o`` from ``w1_q``) goes through
       ``events_o`` of ``lpw_core`` into the 32-bit event counter add of
       ``lpw_ctrl``.
   * - 234
     - 12
     - ``time_i[20]``
     - ``u_audit/next_epoch_q[46]``
     - The epoch compare of the audit time base, from the input port.
   * - 239
     - 32
     - ``u_audit/inflight_q[2]``
     - ``u_ingress`` staged header
     - Audit room for in-flight records gates the header grant, which loads
       the staging register.

Hold at the fast corner
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Failing endpoints
   * - ``u_ingress``
     - -1.5
     - 520
   * - output ports
     - -5.0
     - 373
   * - every other unit
     - 12 or more
     - 0

Both failures are flops that drive a pin with no logic between them. In
``u_ingress`` the input data register feeds the payload RAM write data
directly, and at the ports an output flop meets the 50 ps receiver hold. Hold
repair after clock tree synthesis is expected to fix both with a buffer. Note
that the macro libraries come in one corner only, so macro pins are timed with
the same model at both corners.

Findings
--------

- The tiled RAMs need their address, write data and enable nets buffered, or
  a register copy per row of tiles. Placement will buffer them, but we expect
  the read multiplexer of ``lpw_ram_1r1w`` over 256 rows of
  ``fakeregfile_128x64`` tiles (the order records) to cost most of a cycle
  after the macro access, so the record read should get a registered row
  multiplexer stage.

Since this run two of these paths were changed in the RTL, and neither change
has been through ``make synth`` yet:

- The record RAM now ends its row multiplexer in a register (``ReadStage`` of
  ``lpw_ram_1r1w``). The order table takes the record in stage 4 instead of 3,
  which the early index read leaves room for, so the verdict stays at *H* + 12.
- The serializer state read (``rd_id``, ``pos_raddr``) is addressed from
  registers of ``lpw_order_check``. The record position comes with the account
  at *G* + 4, and ``view_mid`` only masks the op in serializer cycle 1.
- The late abort path in egress must not depend on ``release_ready_o`` of the
  same cycle. Registering the ready, or taking a late abort only while the
  release register is empty, breaks the 40-level path.
- The event counters in ``lpw_ctrl`` should take a registered copy of the
  event vector. One cycle of counter delay is not visible to software.
- Yosys infers the order table's ``view_q`` pipeline array as a memory. With
  the units flattened it is one 5,680-bit word, and the flow's memory check
  stops synthesis. Kept as a separate module it is 3,195 bits and passes.
