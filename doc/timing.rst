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
- The order table is placed with ``GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0``.
  Global placement then runs without its own timing and congestion passes,
  which did not finish on a unit of this size before. The resizer's design
  repair still runs after global placement, so the figures are of a design
  with repaired fanout and slew, but the cells were not placed with timing
  weights.

Clock tree synthesis, routing and parasitic extraction (``make pnr``) were not
run, and neither was the gate-level reset test.

Placed units
------------

The whole block at full size (about 600,000 cells and 3,000 macros without
egress, which alone synthesizes to 405,920 cells) does not place on this
machine in the time a run can take, so we place unit by unit. A reduced order table keeps
every array that is over 4,096 bits at full size over 4,096 bits, so each still
maps to the same kind of macro, with fewer rows of tiles behind each read
multiplexer.

.. list-table::
   :header-rows: 1

   * - Unit (sizes)
     - Cells
     - Macros
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
     - Worst hold (ps)
   * - ``lpw_order_table`` (256 buckets per sub-table, 8,192 records)
     - 176,371
     - 560
     - -2,473.2
     - -2,473.2
     - 8,862
     - 11.7
   * - ``lpw_walker`` (full size)
     - 32,777
     - 32
     - -4.4
     - 62.9
     - 34
     - 6.3
   * - ``lpw_exec_path`` (full size, earlier RTL)
     - 13,826
     - 0
     - -89.1
     - 268.3
     - 173
     - 7.0

Every figure comes from ``make place`` with ``SYN_CORES=2``. The order table
did not get through detailed placement and timing repair in the time
available, so its row gives ``syn/timing.tcl`` run on the design after global
placement and the resizer's design repair (``3_4_place_resized.odb``).
Detailed placement failed after 27 minutes, because 643 cells, tie cells of the
record macros' pins, found no legal site among the macros (``DPL-0036``), so
timing repair was not reached. Timing repair would remove part of the failures, not the worst
paths below. The order table
ran with ``SYN_DESIGN=lpw_order_table SYN_PARAMS="IdxBuckets 256 NumRecords
8192"``. Its macros are all ``fakeregfile_128x64``: 384 for the record RAM
(64 rows of 6 tiles), 64 for the walker view (8 banks of 8 tiles), 64 for the
free list, 32 for the token index (16 slot RAMs of 2 tiles) and 16 for the two
walker bit RAMs. After floorplan the unit has about 124,000 cells, of which
about 47,000 are tie cells for the macros' write masks and unused data bits.
``lpw_exec_path`` was placed on an earlier RTL and not again.

Order table
~~~~~~~~~~~

The order table fails by more than a clock period on paths launched inside it.
The worst are these.

- Index hit into the record read address, -2,473.2 ps, 65 cells. The
  registered row select of an index slot RAM picks the slot word, the key
  compare and the hit select form the record pointer in H+4, and the pointer
  drives the address pins of all 384 record macros. The logic up to the pointer
  takes about 1.9 ns, and the buffer tree across the 650 um die adds about 2 ns.
  At full size the record RAM has 1,536 macros, so this path gets longer.
- Index slot read into the stage view (``view_q``), -870.1 ps, 30 cells, the
  same hit select feeding the forwarding of the record view.
- The stage 10 write register into the core's view of the order
  (``ord_struct_reason_o``, ``ord_account_o``, ``ord_pos_set_o``), -1,044.8 ps
  with the 500 ps output delay.
- The row select of a walker view bank into the control readback
  (``tbl_rsp_o``), -981.7 ps with the 500 ps output delay.
- The free list write and read enables, -96.7 ps, from the stage 10 write
  through the row decode of 64 macros.

The figures above are of the RTL before the changes below. Stage numbers count
from the grant of the op (G for an order, R for a report).

Index hit into the record read address. We made two attempts, both built and
tested.

- The slot compares are registered in stage 2, and the hit pointer is selected
  from those registers in stage 3, where it drives the record read. The record
  then arrives in stage 5 instead of stage 4. The core needs the account of a
  cancel or replace in G+4 for its limit read, so the index slot now holds the
  record's account beside the pointer (60 bits, still one column of 64-bit
  tiles). The position set and way go to the core from the record in G+5, one
  cycle before its state read needs them. A report decides in stages 5 and 6,
  so its record part (live, account, position, side) leaves in R+6 for the
  state read and its amounts in R+7, where serializer cycle 1 takes them as it
  takes the deltas of an order. The verdict stays at G+10. The logic in front
  of the record macros is now the 16-way select from registers.
- The pointer still fans out to every record macro. The record RAM therefore
  takes one read address and enable per group of 1,024 records (8 groups at
  8,192 records, 16 at full size, so 48 or 96 macros each). Stage 2 registers
  the slot compares once per group, each masked by the group of the slot's
  pointer, and stage 3 selects each group's address from its own registers.
  Identical register copies would not do, because Yosys merges them (a keep
  attribute through ``read_slang`` did not stop it in a small test), while the
  masked compares differ.

Index slot read into the stage view. The stage view no longer depends on the
index data in stage 2. Only a view captured from a write is carried there, and
the index view is formed from the registers in stage 3.

Stage 10 write into the early outputs. ``ord_pos_set_o`` and ``ord_pos_way_o``
now leave in G+5 from the record of stage 5. ``ord_account_o`` (G+4) and
``ord_struct_reason_o`` (G+8) are unchanged and still carry the forwarding of
the write landing in the same cycle, because the core uses them in that cycle
(the account addresses the limit read, the reason enters serializer cycle 2). A
register on them would need the write a cycle earlier, when its data still
comes from the core's commit of the op ahead.

Walker view into the control readback. The ``TBL_RECORD`` response is
registered in the record store, so it leaves one cycle later. A record
readback also starts one cycle later, because the record RAM is read in stage
3. Both fit the readback bound of the specification.

Report valid into the index read enables. The index is now read whenever an
order or report op is valid, and the report valid selects only the 24 bucket
bits, since each input is hashed on its own. The path from the port is then an
OR and the buffer tree to the index macros.

Walker
~~~~~~

The walker's longest path ran from the record write (``write_i``) through the
pointer compares of the check, the forward select of the entry fields, the
decode of the entry's account against the killed accounts, and the push into
the lane's walker queue, 24 cells and -280.0 ps under the input delay. The
check now judges each source of the entry (the walker view, the previous record
write and the current one) on its own and lets the pointer compares pick the
result, so the account decode runs beside the compares. The same path is now 21
cells and -4.4 ps under the input delay, and the worst internal path went from
+40.9 ps to +62.9 ps. Behaviour is unchanged, and the walker unit tests and
every ``top_tb_walker_*`` test pass.

The cancel pulse for the ``WALKER_CANCELS`` counter (``cancel_o``) used to leave
the walker straight from the check and was registered in the control block.
The register now sits in the walker, so the port is driven by a flop (+907.9 ps
under the output delay) and the counter counts in the same cycle as before.
This pulse was the only combinational path from ``write_i`` to an output. The
walker cancels that egress reads (``cancel_valid_o``, ``cancel_token_o``) come
from the walker queues, which are registered.

The walker figures were measured with a forward select that still carried every
entry field. The RTL now selects only the token there, which removes logic from
the same cone and leaves the judged paths as they were, and it was not placed
again.

Paths from input ports
~~~~~~~~~~~~~~~~~~~~~~

A failing path that starts at a port carries the SDC's 500 ps input delay. In
place, each port is driven by the neighbouring unit, and the delay it really
sees depends on that driver.

.. list-table::
   :header-rows: 1

   * - Port path
     - Slack under the SDC (ps)
     - Other end in ``lpw_top``
     - In place
   * - ``lpw_walker`` ``write_i`` to the walker queues
     - -4.4
     - order table stage 10 register (``write_q``), the account and token
       fields directly and the pointer through the allocation multiplexer (2
       cells)
     - real, but arrives about 100 ps after the clock, so it meets by about
       400 ps
   * - ``lpw_walker`` ``view_entry_i`` to the walker queues
     - +37.3
     - walker view macros in the order table (218 ps access), their row
       multiplexer and the bank select
     - real, and near the 500 ps assumed at full size (32 rows of tiles), so
       it is the walker's tightest cross-unit path
   * - ``lpw_walker`` ``bits_q`` to ``view_raddr_o``
     - -2.0
     - walker view read address in the order table (readback multiplexer, then
       the address pins of the view macros)
     - real, with a multiplexer, a buffer tree and the 50 ps macro setup in
       place of the 500 ps output delay, so it meets by about 250 ps
   * - ``lpw_exec_path`` ``op_i`` to ``rpt_o`` and ``events_o``
     - -89.1
     - header arbiter register in ``lpw_ingress``
     - not real, about 450 ps of the input delay is not there
   * - ``lpw_order_table`` ``rpt_valid_i`` to the index read enables
     - -1,334.7
     - report grant register in ``lpw_exec_path``, with no logic before the
       port
     - real, about 400 ps of the input delay is not there, and it still fails
       by about 900 ps

Full-size synthesis
-------------------

``make synth SYN_DESIGN=lpw_top SYN_CORES=2`` was started on the final RTL
and did not finish. After 1 hour and 43 minutes in Yosys, during the technology
mapping of the walker module, the run was killed from outside (ABC exit status
9), not stopped by the flow. A second run reached the technology mapping of
the exposure store's RAMs after 1 hour and 7 minutes and was stopped there,
because it could not finish in the time left. There is no netlist or timing
report of the final RTL at full size.

The two units that were still to be placed at full size did not get there
either:

- ``make place SYN_DESIGN=lpw_core SYN_CORES=3 GPL_TIMING_DRIVEN=0
  GPL_ROUTABILITY_DRIVEN=0`` synthesized the core to 185,470 cells and 456
  macros. Macro placement failed after 67 minutes, because the macro placer
  found no legal arrangement for the cluster of the exposure store's state RAM
  (``MPL-0040``).
- ``make place SYN_DESIGN=lpw_egress SYN_CORES=2`` synthesized the egress of
  that time, whose payload buffer per port was a flop array of 60 beats read
  by eight lanes, to 616,504 cells and no macros. The timing repair of the
  floorplan ended at -18.2 ns on the unbuffered reset of the lane state, and
  the run then stopped during floorplan.


The last complete full-size synthesis ran on the RTL before the kill walker and
the per-session egress were merged. Its failures in ``u_core`` (-13.3 ns,
7,147 endpoints) and ``u_order_table`` (-51.2 ns, 158,490 endpoints) were
unbuffered RAM fanout, and the other units met setup on every path. Hold failed
only where a flop drives a pin directly (-1.5 ps and -5.0 ps).

Egress
~~~~~~

The payload buffer is now a FIFO of 8 beats per (port, session), each read by
one lane (see ``doc/msgpath.rst``). ``make synth SYN_DESIGN=lpw_egress
SYN_CORES=2`` gives 405,920 cells and no macros, against 616,504 for the
shared buffer and 583,626 for the same queues with 16 beats. The run took 21
minutes. Every array is under 4,096 bits, so the cells are flops and their
multiplexers: 200,606 in the eight payload buffers, 93,120 in the late-abort
queues, 40,712 in the reject FIFOs and 39,882 in the lanes.

The timing report of the unplaced netlist (no wire parasitics) has these
figures.

.. list-table::
   :header-rows: 1

   * - Check
     - Worst (ps)
     - Internal (ps)
     - Failing endpoints
   * - Setup, slow corner
     - -175.1
     - +365.2
     - 501
   * - Hold, fast corner, internal paths
     - +42.2
     - +42.2
     - 0
   * - Hold, fast corner, paths at ports
     - -5.8
     - -5.8
     - 394

Every failing setup path starts at a grant input (``grant_session_i``,
``grant_forward_i``, ``grant_i``) and ends in the kill barrier counters
(``waiting_q``, ``before_kill_q``), 23 to 27 cells deep under the 500 ps input
delay. The worst runs from the grant through the barrier's kill-event term into
the lane's start pick and back into the counter of the started message. In
``lpw_top`` the grant comes from the header arbiter register in
``lpw_ingress``, so most of that input delay is not there. None of these paths
passes through the payload queues. The strategy-port ready (``pay_session_i``
to ``pay_ready_o``) is 6 cells deep and has +418.3 ps under the input delay.
The hold failures are paths where a flop drives an output pin directly
(``late_abort_o``, ``sess_tdata_o``), against the -50 ps minimum output delay.

``make place SYN_DESIGN=lpw_egress SYN_CORES=2`` was started on this netlist
and had not finished floorplan when these notes were written, so egress still
has no placed figures.

Misses
------

- 600 MHz is not shown for the whole block. The order table, placed at a
  reduced size, fails by 2,473.2 ps from the index hit select into the record
  read address and by up to 1,044.8 ps on four other internal paths (after
  global placement and design repair, before timing repair). No RTL change to
  these paths was tried yet. The core and the egress have no placed figures
  (the egress meets setup on its internal paths before placement), and the
  full-size netlist of the final RTL has no timing report.
- Cross-unit paths are timed only by the input and output delays of each unit
  run alone. The walker view read, from the order table's macros into the
  walker's check, is the one whose real delay is close to the 500 ps assumed.
- Hold is checked before clock tree synthesis only.
