Synthesis and timing
====================

We time the block in two ways with the OpenROAD flow in ``FLOW_HOME``, both
outside CI and both writing under ``build/syn``. ``make synth`` synthesizes the
whole of ``lpw_top`` at full size and times the netlist before placement.
``make place`` takes one unit (``SYN_DESIGN``, with ``SYN_PARAMS`` for its
sizes) through floorplan, global placement, the resizer's design repair,
detailed placement and timing repair, and times the placed design with wire
parasitics estimated from the placement. Both use the same report script,
``syn/timing.tcl``, which gives per unit the worst setup slack at the slow
corner, the total negative slack, the worst slack of paths launched inside the
design (registers and macros, as opposed to input ports) and the worst paths.

Flow setup
----------

- ``syn/config.mk`` reads ``rtl/lpw.f`` through the slang frontend with
  ``LPW_ASAP7_MACROS`` defined, so every array over 4,096 bits is built from
  the platform's ``fakeram7`` and ``fakeregfile`` macros.
- Synthesis keeps the units as separate modules (``SYNTH_HIERARCHICAL = 1``),
  so area and paths can be told apart per unit.
- ``syn/constraints.sdc`` has one clock of 1,666 ps on ``clk_i``. Every input
  and output has a maximum delay of 500 ps (30% of the period), a minimum input
  delay of 50 ps and a minimum output delay of -50 ps. A unit run alone gets
  the same SDC, so its inputs see the top level's 500 ps input delay even where
  they come from a register of the neighbouring unit. The column of internal
  paths gives the slack without that assumption.
- The kill pins are asynchronous, so the path from each pin into its first
  synchronizer flop is false.
- Setup is reported at the slow corner (WC, 0.63 V, 100 C) and hold at the fast
  corner (BC, 0.77 V, 25 C). Recovery and removal checks are cut on the netlist,
  whose reset tree is not buffered, and kept on the placed design.

Clock tree synthesis, routing and parasitic extraction (``make pnr``) were not
run, and neither was the gate-level reset test.

Full-size synthesis
-------------------

``make synth`` ran on the RTL with the rate limiter, the reference price feed,
the unsettled-account rule and the two registered order-table paths, but before
the kill walker and the per-session egress queues were merged. It took about an
hour on two cores of a loaded machine. The final RTL was not synthesized in full
in this session.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um\ :sup:`2`)
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
   * - ``u_ingress``
     - 30,855
     - 16
     - 8,432
     - 161.7
     - 161.7
     - 0
   * - ``u_core``
     - 184,741
     - 456
     - 345,769
     - -13,261.6
     - -13,261.6
     - 7,147
   * - ``u_order_table``
     - 245,743
     - 2,560
     - 743,086
     - -51,170.9
     - -51,170.9
     - 158,490
   * - ``u_exec_path``
     - 12,927
     - 0
     - 1,844
     - 467.3
     - 467.3
     - 0
   * - ``u_egress`` (earlier egress)
     - 103,599
     - 0
     - 14,084
     - -270.9
     - -270.9
     - 8,298
   * - ``u_ctrl``
     - 16,823
     - 0
     - 2,290
     - 386.5
     - 386.5
     - 0
   * - ``u_audit``
     - 3,120
     - 4
     - 843
     - 231.8
     - 513.5
     - 0
   * - top level
     - 1,260
     - 0
     - 118
     - 1,175.6
     - 1,175.6
     - 0

The failures in ``u_core`` and ``u_order_table`` are still unbuffered nets, as
in the first run. The worst order-table path drives the write data of every
index slot RAM from ``write_q`` (5 cells deep, 52.8 ns), and the worst core path
is ``rpt_effect_o`` of the order table into the serializer's first stage (6
cells deep, 12.6 ns), a net that fans out to every state word. Neither is logic
depth. Hold fails only where a flop drives a pin directly (the ingress data
register into the payload path, -1.5 ps, and output ports, -5.0 ps), which hold
repair after clock tree synthesis is expected to fix.

The egress in this run is the earlier one with one payload FIFO per port. Its
40-cell path from the granted op through the execution path's release ready
into the reject FIFO is gone from the RTL, because the late-abort choice now
reads registered queue levels only.

The per-session payload buffer of the final egress did not pass the flow's
memory check at first: at 128 beats it was an 8,320-bit array per port, over
the flow's 4,096-bit limit, and up to eight lanes read it in one cycle, so it
cannot map onto a one-read macro. It now holds 60 beats (3,900 bits of flops per
port). ``make place SYN_DESIGN=lpw_egress`` with the 60-beat buffer was not run.

Placed units
------------

The placed runs are unit by unit, because the whole block at full size (about
600,000 cells and 3,000 macros) does not place on this machine in a session.

.. list-table::
   :header-rows: 1

   * - Unit (sizes)
     - Cells
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
     - Worst hold (ps)
   * - ``lpw_exec_path`` (full size)
     - 13,826
     - -89.1
     - 268.3
     - 173
     - 7.0
   * - ``lpw_walker`` (full size, 32 bitmap macros)
     - 31,967
     - -383.8
     - 40.9
     - 1,161
     - 11.6

Both placed units meet setup on every path launched inside them. Every failing
path starts at an input port and carries the SDC's 500 ps input delay:

- ``lpw_exec_path``: ``op_i`` (the granted op, a register of the header
  arbiter in ``lpw_ingress``) through the replace hold compare into ``rpt_o``
  and ``events_o``, 24 cells, -89.1 ps. With the op launched from its register
  in place, about 450 ps of the input delay is not there.
- ``lpw_walker``: ``write_i`` (the record write of the order table, from its
  stage 10 register) through the walker's check forwarding into its walker
  queues, 24 cells, -280.0 ps, and on to the ``cancel_o`` output, -383.8 ps.
  The path from ``write_i`` to ``cancel_o`` is combinational through the walker,
  so in place it continues into the push of the egress cancel queue. That
  cross-unit path has not been timed, and it is the walker path we expect to
  need a register if the whole block is placed.

``make place`` was also started on ``lpw_order_table`` with 256 index buckets
and 2,048 records (196,328 instances with its RAMs on macros) and on ``lpw_core``
with 4 accounts, 16 instrument buckets and 16 position sets (228,504
instances, its tables in flops). Neither finished global placement within the
session and both were stopped, so the core and order-table logic, the
registered serializer read address and the registered record row multiplexer
have no placed figures. ``lpw_egress`` with the 60-beat buffer was not run.

Misses
------

- 600 MHz is not shown for the whole block. The full-size netlist fails by tens
  of nanoseconds on unbuffered RAM fanout, which only placement repairs, and
  the units that hold those RAMs (``lpw_core``, ``lpw_order_table``) and the
  final egress have no placed run. Of the placed units, every internal path
  meets the clock, and the port paths fail only under the top level's input
  delay.
- The walker's combinational path from ``write_i`` to ``cancel_o`` and on into
  egress is untimed across the unit boundary.
- Hold is only checked before clock tree synthesis, where two flop-to-pin paths
  fail by 1.5 ps and 5.0 ps.
