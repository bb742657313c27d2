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
- The core and the order table place their macros with ``syn/macro_place.tcl``
  (``MACRO_PLACEMENT_TCL``), which leaves nothing for the hierarchical macro
  placer. The script sets the tiles of each RAM side by side in shelves across
  the core, tallest RAMs first, and fills the shelves from the bottom and the
  top edge in turn, so the logic is placed in the band between them. Beside
  the 2 um halo of every macro there is a channel with 4 um of rows, where the
  tie cells and buffers of the macro pins are placed. The order table gets a
  core at 30% utilization (40% for every other unit), which widens that band.
- The core and the order table at 8,192 records are placed with
  ``GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0``. Global placement then runs
  without its own timing and congestion passes, which did not finish on the
  order table before. The core got the same settings from the start because
  its run had to fit in the time left. The resizer's design
  repair still runs after global placement, so the figures are of a design
  with repaired fanout and slew, but the cells were not placed with timing
  weights.

Clock tree synthesis, routing and parasitic extraction (``make pnr``) were not
run, and neither was the gate-level reset test.

Placed units
------------

The whole block at full size (about 600,000 cells and 3,000 macros before the
final egress, which alone synthesizes to over 600,000 cells) does not place on
this machine in the time a run can take, so we place unit by unit. A reduced
order table keeps every array that is over 4,096 bits at full size over 4,096
bits, so each still maps to the same kind of macro, with fewer rows of tiles
behind each read multiplexer.

.. list-table::
   :header-rows: 1

   * - Unit (sizes)
     - Cells
     - Macros
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
     - Worst hold (ps)
   * - ``lpw_ingress`` (full size)
     - 18,793
     - 0
     - -38.6
     - 255.6
     - 3
     - 7.1
   * - ``lpw_ctrl`` (full size)
     - 22,319
     - 0
     - 221.9
     - 440.1
     - 0
     - 9.5
   * - ``lpw_audit`` (full size)
     - 3,865
     - 4
     - 227.3
     - 362.1
     - 0
     - 13.0
   * - ``lpw_exec_path`` (full size)
     - 13,826
     - 0
     - -89.1
     - 268.3
     - 173
     - 7.0
   * - ``lpw_walker`` (full size)
     - 32,777
     - 32
     - -4.4
     - 62.9
     - 34
     - 6.3
   * - ``lpw_core`` (full size)
     - 525,072
     - 456
     - -4,609.9
     - -4,609.9
     - 56,317
     - 20.6
   * - ``lpw_order_table`` (128 buckets per sub-table, 1,024 records)
     - 86,817
     - 80
     - -576.6
     - -507.2
     - 934
     - 8.8
   * - ``lpw_order_table`` (256 buckets per sub-table, 8,192 records)
     - 176,371
     - 560
     - -2,473.2
     - -2,473.2
     - 8,862
     - 11.7

Every figure comes from ``make place SYN_DESIGN=<unit>`` with ``SYN_CORES=2``
(3 for the core), and ``syn/timing.tcl`` gives each column: the worst setup
slack at the slow corner over every endpoint, the worst of the paths launched
inside the unit, the count of endpoints with negative setup slack and the worst
hold slack at the fast corner. Cells are counted after placement and include
tie cells, buffers and tap cells. The ingress, control, audit and execution
path rows are of the current RTL after timing repair. The execution path RTL
has not changed since its first placement, and the new run gave the same
figures. The walker row is of an earlier walker RTL (see below). The core row
is of the current RTL before timing repair (see below), and its cells include
176,181 tap and end cells and 92,035 buffers of the design repair.

The two order table rows did not reach timing repair. The small build ran with
``SYN_PARAMS="IdxBuckets 128 NumRecords 1024"`` and the default global
placement, and was stopped after detailed placement, which it passed. Its row
gives ``syn/timing.tcl`` run on ``3_5_place_dp.odb`` (``LPW_PLACE_DB``). The
larger build ran with ``SYN_PARAMS="IdxBuckets 256 NumRecords 8192"`` before
the macro shelves existed, and its row gives the report after global placement
and the resizer's design repair (``3_4_place_resized.odb``). Its detailed
placement failed after 27 minutes, because 643 cells, tie cells of the record
macros' pins, found no legal site among the macros (``DPL-0036``). The macros
of the 8,192-record build are all ``fakeregfile_128x64``: 384 for the record RAM
(64 rows of 6 tiles), 64 for the walker view (8 banks of 8 tiles), 64 for the
free list, 32 for the token index (16 slot RAMs of 2 tiles) and 16 for the two
walker bit RAMs. After floorplan that build has about 124,000 cells, of which
about 47,000 are tie cells for the macros' write masks and unused data bits.

Ingress, control and audit
~~~~~~~~~~~~~~~~~~~~~~~~~~

These three units meet setup on every path launched inside them, and hold
everywhere.

- ``lpw_ingress``: the worst internal path, +255.6 ps and 18 cells, runs from
  the staged flag of a port (``staged_o``) through the header arbiter's
  candidate mask and round-robin select to the grant outputs
  (``grant_forward_o``, ``grant_queued_o``, ``grant_session_o``). The same
  select into the header register (``op_o``) is the worst path between
  registers, +355.8 ps and 20 cells, and inside the port blocks it is the
  grant into a port's header staging (``staged_hdr_o``, +367.1 ps, 21 cells). The three failing endpoints are
  the grant outputs again, from the reject credit input (``rej_credit_ok_i``),
  16 cells and -38.6 ps under the 500 ps input and output delays.
- ``lpw_ctrl``: the worst internal path, +440.1 ps and 14 cells, runs from the
  read address register (``rd_addr_q``) through the readback multiplexer into
  the AXI4-Lite read data register. The worst path overall is the verdict
  input into the reject counters, +221.9 ps under the input delay.
- ``lpw_audit``: the worst internal path, +362.1 ps and 11 cells, runs from the
  head pointer of the FIFO's output staging (``stage_head_q``) to the audit
  stream data (``aud_tdata_o``). Between registers the worst is the same
  pointer into the staging registers, +530.6 ps. The worst path overall is the
  high-water input into ``fail_closed_o``, +227.3 ps, 11 cells from port to
  port.

The ingress grant path is a loop through two units in ``lpw_top``. The egress
compares each port's reject FIFO level and reserved entries against its depth
(``rej_credit_ok_o``, an add and a compare after its registers), the ingress
arbiter masks its candidates with the result, and the grant returns to the
egress (``grant_forward_i``, ``grant_queued_i``). Placed alone, the ingress
sees 500 ps at each end for the egress logic, so whether the loop meets at the
top level depends on the egress side, which has not been placed.

Execution path
~~~~~~~~~~~~~~

The worst internal path, +268.3 ps and 23 cells, runs from the keys of recent
replaces (``hold_q``) through the token compares that hold a report back and
the session arbiter into the report register (``rpt_o``). Every failing
endpoint starts at the header input (``op_i``), whose replace key enters the
same compares, worst -89.1 ps and 24 cells into ``rpt_o``. The one failing
output is
``release_ready_o`` from ``op_i``, -61.9 ps and 14 cells. ``op_i`` is driven by
the header register of the ingress, so in place about 450 ps of the 500 ps
input delay is not there.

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

The small build (1,024 records, 80 macros) shows the same paths at a smaller
scale after detailed placement, without timing repair. The worst internal
path is the index hit (``info_q``) into the read address of the record macros,
-507.2 ps and 32 cells. Next come the same hit into the order bit RAM
(-469.2 ps, 35 cells) and into the stage view (``view_q``, -342.7 ps, 36
cells), and the stage 10 write register into ``ord_struct_reason_o``
(-270.8 ps, 24 cells, with the 500 ps output delay).

The record read address is the one the order budget cannot absorb. The hit
select is in H+4 so that the record is read in H+5 and registered in H+6, and
the record's row multiplexer already has a register of its own. A register on
the pointer moves the record read to H+6 and the record fields to H+7, which the
verdict at H+12 does not leave room for unless a later stage is removed. No
change has been made to the order table RTL for these paths yet.

Detailed placement among the macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hierarchical macro placer packs the order table's macros with nothing but
their 2 um halos between them. The tap cell step starts rows 2 um from every
macro (``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y``), so the 4 um gaps hold no
rows at all. Global placement still pulls each tie cell to its macro pin, and
detailed placement has to carry it out of the macro array to the nearest free
row. With 560 macros, 643 tie cells found none (``DPL-0036``).

The macro shelves fix this. Every macro has 4 um of rows beside its halo, so
the tie cells and pin buffers are placed next to their pins. We ran the
1,024-record build both ways, with the default global placement, and stopped
each after detailed placement.

.. list-table::
   :header-rows: 1

   * - Macro placement
     - Detailed placement
     - Largest move (um)
     - Average move (um)
   * - hierarchical macro placer, core at 40%
     - passed
     - 141.1
     - 1.7
   * - shelves, core at 30%
     - passed
     - 12.7
     - 0.3

At this size the old arrangement still found a site for every cell, but only
by moving cells up to 141 um, which at 560 macros was no longer enough. The
shelves keep every move short, and so should hold at the larger sizes, which
have not been placed with them yet.

The hierarchical macro placer is still used for the other units, whose macros
are few.

Core
~~~~

``make place SYN_DESIGN=lpw_core SYN_CORES=3 GPL_TIMING_DRIVEN=0
GPL_ROUTABILITY_DRIVEN=0`` synthesized the core to 185,470 cells and 456
macros (392 ``fakeregfile_128x64`` for the exposure store, 56
``fakeram7_2048x39`` for the instrument and reference price tables, 8
``fakeram7_256x256`` for the two limit banks). The floorplan has a die of
932.6 um at 40% utilization, and adds 40,662 tie cells and 176,181 tap and
end cells. The macro shelves placed all 456 macros in 9 shelves within 31
seconds. The hierarchical macro placer had failed on the same netlist after
67 minutes, because it found no legal arrangement for a cluster of the
exposure store's state RAM (``MPL-0040``).

Global placement took 31 minutes without the I/O pins and 32 minutes in full.
The resizer's design repair inserted 92,035 buffers in 15,215 nets and resized
9,913 cells. Detailed placement then legalized all 314,633 movable cells, at
most 26.6 um and on average 1.0 um from their global placement, with no
placement violation. The run was stopped at 2 hours 25 minutes, while detailed
placement wrote its metrics and before timing repair, so the core row gives ``syn/timing.tcl`` on
``3_4_place_resized.odb`` (``LPW_PLACE_DB``), after design repair and before
detailed placement and timing repair. Timing repair was not run on the core.

The core fails setup by up to 4.6 ns on paths launched inside it. Most failing
paths start at a macro output. The shelves stand at the bottom and top of a
932 um die, and the read data crosses up to half the die to the logic in the
band between them, on wires that only the design repair has buffered. The
worst are these.

- Limit RAM read data (bank 1, ``fakeram7_256x256``) into the rate limiter's
  stage 6 (``p6_d``), -4,609.9 ps, 23 cells, and into the order checks' stage
  6, -4,400.9 ps, 21 cells. The read data arrives about 3.4 ns after the clock.
- Tag RAM read data of the exposure store into its stage 2 register
  (``s2_q``), -4,486.3 ps, 43 cells, through the tag compare and way select of
  the four-way position table.
- Limit RAM bank 1 read data into the write data of bank 0, the copy made at a
  commit, -3,837.7 ps, 7 cells, nearly all of it wire.
- The exposure store's write-back register (``w1_q``) into the event outputs
  (-2,354.0 ps, 27 cells), the table response (-2,253.2 ps, 34 cells) and the
  rate limiter's session state (-1,051.7 ps, 32 cells).
- Instrument RAM read data into the lookup result (``inst_o``), -1,914.5 ps,
  14 cells.
- Order checks stage 4 into stage 5 (``p4_d`` to ``p5_d``), -293.8 ps, 22
  cells, the worst path between two registers with no macro on it.

These figures come before timing repair and with the macros at the die edges,
so the wire share of each path is larger than it needs to be. The 43-cell tag
compare and the 32 to 34 cells behind ``w1_q`` are deep enough to be judged
in the RTL as well.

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
   * - ``lpw_ingress`` ``rej_credit_ok_i`` to ``grant_forward_o``,
       ``grant_queued_o`` and ``grant_session_o``
     - -38.6
     - the egress reject credit (an add and a compare after its registers) at
       the input, and the egress grant logic at the outputs
     - real at both ends, and not timed through both units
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

The final egress has not been placed at full size.
``make place SYN_DESIGN=lpw_egress SYN_CORES=2`` synthesized it to 616,504
cells and no macros, since each port's payload buffer is a flop array read by
eight lanes. The timing repair of the floorplan ended at -18.2 ns on the
unbuffered reset of the lane state, and the run then stopped during
floorplan. The payload buffer is being rebuilt, so the egress was not placed
again.

The last complete full-size synthesis ran on the RTL before the kill walker and
the per-session egress were merged. Its failures in ``u_core`` (-13.3 ns,
7,147 endpoints) and ``u_order_table`` (-51.2 ns, 158,490 endpoints) were
unbuffered RAM fanout, and the other units met setup on every path. Hold failed
only where a flop drives a pin directly (-1.5 ps and -5.0 ps).

Misses
------

- 600 MHz is not shown for the whole block. The order table, placed at a
  reduced size, fails by 2,473.2 ps from the index hit select into the record
  read address and by up to 1,044.8 ps on four other internal paths (after
  global placement and design repair, before timing repair). No RTL change to
  these paths was tried yet. The core, at full size, fails by up to 4.6 ns
  after design repair and before timing repair, mostly on macro read data
  across the die. The final egress has no placed figures,
  and the full-size netlist of the final RTL has no timing report.
- The order table at 8,192 records and at full size has not been placed with
  the macro shelves, so detailed placement is shown to pass only at 1,024
  records.
- The ingress grant outputs fail by 38.6 ps under the port delays on a loop
  that runs from the egress through the ingress arbiter and back, which has
  not been timed through both units.
- Cross-unit paths are timed only by the input and output delays of each unit
  run alone. The walker view read, from the order table's macros into the
  walker's check, is the one whose real delay is close to the 500 ps assumed.
- Hold is checked before clock tree synthesis only.
