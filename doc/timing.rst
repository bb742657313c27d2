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
  placer. The script finds each macro group of a RAM wrapper as the tiles whose
  address pins share one driver, the group's own address register, and sets
  the tiles of a group side by side in one shelf, column by column, so the rows
  of one column and their row select stay together. Shelves hold the tallest
  groups first and fill from the bottom and the top edge in turn, so the shared
  logic is placed in the band between them. Beside the 2 um halo of every macro
  there is a channel with 4 um of rows on the pin side, where the tie cells and
  buffers of the macro pins are placed, and along every shelf a channel of up
  to 12 um of rows holds the registers of its groups. The order table gets a
  core at 30% utilization (40% for every other unit), which widens the band.
- Synthesis buffers high-fanout nets as chains of small buffers, and global
  placement removes them only when it is timing driven. The floorplan
  therefore removes them (``REMOVE_ABC_BUFFERS = 1``), and the resizer's design
  repair builds each tree from the placement.
- The core, the order table and the egress are placed with
  ``GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0`` to shorten the runs. Global
  placement then runs without its own timing and congestion passes. The
  resizer's design repair and timing repair still run after it, but the cells
  were not placed with timing weights. ``SKIP_REPORT_METRICS=1`` skips the
  flow's own metrics reports, which took up to 15 minutes a stage on the core
  and change nothing in the design.
- Timing repair after detailed placement runs under limits of our own. The
  flow's step calls ``repair_timing`` with ``-repair_tns`` alone, which lets
  the resizer make up to 10,000 passes on an endpoint, sets no iteration limit
  and ends with a sizing pass over every failing endpoint. Its first pass over
  14,000 to 21,000 failing endpoints did not end in 45 to 82 minutes, and on
  the loaded machine one iteration on the egress takes about 3 s.
  ``syn/repair_timing.tcl``, which ``syn/config.mk`` gives to the flow as
  ``PRE_REPAIR_TIMING_POST_PLACE_TCL``, wraps the call. Setup repair takes the
  worst 1% of failing endpoints, at most 50 passes on one endpoint and 400
  iterations in all (past that, one pass on each remaining endpoint of the
  1%), and skips the last sizing pass. Hold repair follows without a limit,
  because the installed resizer does not apply ``-max_iterations`` to hold.
  The runs below still passed 500, and the core's hold repair made 4,889
  iterations of one buffer each in about 22 minutes.
- Endpoints are repaired worst first, and the first one follows the worst path
  of the design as it moves, so the limits leave the long tail of small
  failures. Worst first includes the paths from input ports under the 500 ps
  input delay, and on the egress those took the whole repair (see egress).
  ``TNS_END_PERCENT`` keeps its meaning for the other stages.
  ``SETUP_SLACK_MARGIN``, ``SKIP_LAST_GASP``, ``SKIP_GATE_CLONING`` and
  ``SKIP_PIN_SWAP`` are read by the repairs of the other stages (clock tree
  synthesis, global routing, and the floorplan when it keeps the synthesis
  buffers), not by this step.

Clock tree synthesis, routing and parasitic extraction (``make pnr``) were not
run, and neither was the gate-level reset test.

Placed units
------------

The whole block at full size (about 600,000 cells and 3,000 macros without
egress, which alone synthesizes to 291,699 cells) does not place on this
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
   * - ``lpw_core`` (256 accounts, 512 buckets, 1,024 sets), after timing
       repair
     - 268,632
     - 176
     - -1,563.7
     - -1,397.6
     - 17,732
     - 0.0
   * - ``lpw_order_table`` (128 buckets per sub-table, 8,192 records),
       after detailed placement
     - 352,606
     - 512
     - -2,742.8
     - -2,323.9
     - 14,982
     - -1.7
   * - ``lpw_egress`` (full size), after timing repair
     - 243,663
     - 0
     - -846.5
     - -752.2
     - 19,379
     - 15.1
   * - ``lpw_egress`` (full size) with the egress changes below, after
       timing repair
     - 249,768
     - 0
     - -795.0
     - -568.4
     - 7,761
     - 15.4

Every figure comes from ``make place SYN_DESIGN=<unit>`` with ``SYN_CORES=2``,
and ``syn/timing.tcl`` gives each column: the worst setup slack at the slow
corner over every endpoint, the worst of the paths launched inside the unit
(output ports included, under their 500 ps output delay), the count of
endpoints with negative setup slack and the worst hold slack at the fast
corner. Cells are counted after placement and include tie cells, buffers and
tap cells. The ingress, control, audit and execution path rows are of earlier
trees after timing repair. The execution path RTL has not changed since its
first placement, and a second run gave the same figures. The walker row is of
an earlier walker RTL (see below).

The core and the first egress row are of the RTL of commit ``56152b3`` after
the limited timing repair, the second egress row is of the egress changes
below, and the order table row is of the RTL of commit
``ba9e1a1``. All three use the macro script and flow settings given under flow
setup, and their commands are given in their sections. The order table row,
taken before timing repair, gives ``syn/timing.tcl`` run on the named stage
(``LPW_PLACE_DB``), on a copy of the database while the run went on. The worst
setup figures include the recovery checks of flops reset from ``rst_ni``,
whose tree is not yet buffered for timing, under the 500 ps input delay.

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

These figures were taken when the ingress still drove the egress with the
combinational grant and took the reject credit as an add and a compare after
the egress registers. Both ends are now flops: the egress registers the
credit (``rej_credit_ok_o``) and the ingress registers the grant toward the
egress (``egress_grant_o`` and its fields) beside the op register. The
ingress has not been placed again. The cross-unit signals that still carry
logic on both sides are listed under signals between units below.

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

The last order table row is the final RTL with the 8,192-record command, after
the flow's macro placement changed to shelves with a row channel beside every
macro and a core at 30% utilization (about 750 um wide). Detailed placement
then passed. Its first row is ``syn/timing.tcl`` on ``3_4_place_resized.odb``, with
``LPW_PLACE_DB=3_4_place_resized.odb``, taken while timing repair still ran.
Timing repair then finished after 33 minutes, and the last row is the report
of ``make place`` itself on ``3_6_place_repair_timing.odb``. It moved the worst
internal path by 134 ps, because the failures are wire across the die and the
depth of the paths, which repair cannot buy back. The same report on the detailed
placement (``3_5_place_dp.odb``) differs by less than 25 ps on every figure
quoted here (worst -4,425.7 ps, internal -4,343.2 ps, 11,548 failing endpoints),
and timing repair started from there. The two 8,192-record rows are of the
same flow step but of different floorplans, so a path's figure in one is not a measure of
the RTL change alone.

Order table
~~~~~~~~~~~

The order table was placed at 128 buckets per sub-table and 8,192 records,
with the retimed pipeline and the pipelined RAM wrappers (RTL of commit
``ba9e1a1``):

.. code-block:: sh

   make place SYN_DESIGN=lpw_order_table SYN_PARAMS="IdxBuckets 128 NumRecords 8192" \
     SYN_CORES=2 GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0

8,192 records is the smallest table at which every RAM that is over 4,096 bits
at full size still maps to macros: the two walker bit RAMs hold
``NumRecords / 8`` words of 8 bits, and at 4,096 records they fall to 4,096
bits and become flops. The record RAM also needs at least 24 rows of tiles for
its 24 macro groups. The 512 macros are all ``fakeregfile_128x64``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Tiles
     - Macro groups
   * - records
     - 384 (64 rows of 6)
     - 24 (16 of 3 rows, 8 of 2 rows)
   * - walker view
     - 64 (8 banks of 8)
     - 8, one a bank
   * - token index
     - 32 (16 slot RAMs of 2)
     - 16, one a slot RAM
   * - free list
     - 16
     - 1
   * - walker bits (two RAMs)
     - 16
     - 2

Synthesis gives 116,383 cells. The floorplan has a die of 740 um at 30%
utilization, and the macro script placed the 51 groups in 14 shelves with row
channels of 7.3 um along them. Detailed placement legalized every cell, at
most 14.7 um and on average 0.4 um from its global placement. The run started
before the floorplan removed the synthesis buffer chains
(``REMOVE_ABC_BUFFERS``), so its nets still carry them. Global placement took
51 minutes, design repair 16 minutes and detailed placement 10 minutes.

The order table fails setup by up to 2.3 ns on paths launched inside it. The
worst are these, after detailed placement.

- Index hit into the record read address, -2,313.6 ps, 57 cells: the
  registered slot compares (``u_index`` ``match_o``) through the hit select
  and the readback address select into the address register of record group 0
  (``g_group[0].raddr_q``). The same select reaches the walker bit address
  (-1,655.6 ps), the record row select (-1,392.9 ps), the stage view
  (``view_lk_q``, -1,795.2 ps) and ``ord_account_o`` (-2,323.9 ps with the 500
  ps output delay). Of the 3,966 ps arrival, 3,357 ps are buffers: the path
  crosses the die about four times, because the 24 record groups sit in shelves
  spread from the bottom to the top edge and the placement was not timing
  driven.
- Stage 10 write into the report decision, -1,522.0 ps, 50 cells: the stage
  10 op (``info_sp_q``) forms the write of the cycle, which is forwarded into
  the stage 6 record view and, through the report's own forwarding, into its
  quantity differences (``calc_q``). The same write reaches the order decision
  (``u_decide`` ``reason_o``, -1,721.9 ps, 45 cells), the free list
  (-1,291.4 ps), the token index write data (-1,205.7 ps), the walker view
  write address (-1,110.6 ps) and ``ord_pos_set_o`` (-2,315.6 ps with the
  output delay). On the path into ``reason_o`` 2,226 ps of the 3,370 ps are
  buffers.
- The core's commit (``ord_commit_i``) enters the same write under the 500 ps
  input delay, -2,742.8 ps at ``ord_pos_set_o``.

The report decision misses even before placement: its first cycle takes the
forwarded record view, applies the report of two slots ahead
(``apply_mod``), and forms the quantity differences and their clamps, 40 cells
and -185.1 ps on the unplaced netlist. Every other path launched inside the order
table meets setup on the unplaced netlist (worst +59.1 ps, into an output
port), so the rest of the misses are wire.

Hold after detailed placement fails by at most 1.7 ps, inside the token index
(1,177 endpoints) and the record store (68 endpoints).

Timing repair started on the detailed placement after 1 hour 39 minutes of
flow, and after 82 minutes it had not finished its first pass over the 14,982
failing endpoints. The run was stopped there, so the order table has no
figures after timing repair, and the row and the paths above are of
``3_5_place_dp.odb``.

The paths that miss are the two that the memory timing rule leaves in one
cycle, the hit select into the record group registers (G+4) and the fanout of
the stage 10 write, and neither is a small change. Both need the record groups
placed as one compact block next to the index compares and the write register,
as the architecture asks, instead of in shelves at the two edges of the die,
and the write to reach the group registers through a register of its own. The
order table was not placed again with the buffer chains removed.

Before the retimed pipeline, the order table at 256 buckets and
8,192 records (560 macros, 347,648 cells) failed by up to 4,220.2 ps on internal
paths after timing repair, on the walker view and free list read data across
the die and the record RAM row select. At 128 buckets and 1,024 records it
failed by 507.2 ps after detailed placement, on the index hit into the record
read address. These figures are of that RTL and its floorplans.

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
shelves keep every move short. With the shelves built from macro groups, the
8,192-record order table (512 macros) and the reduced core (176 macros, in
four macro shapes) of the current RTL passed detailed placement, with
largest moves of 14.7 um and 19.4 um. The two rows of the table are of the
earlier RTL.

The hierarchical macro placer is still used for the other units, whose macros
are few.

Core
~~~~

The core was placed at 256 accounts, 512 instrument buckets a way and 1,024
position sets, with the RTL of commit ``ba9e1a1``:

.. code-block:: sh

   make place SYN_DESIGN=lpw_core SYN_PARAMS="NumAccounts 256 InstBuckets 512 PosSets 1024" \
     SYN_CORES=2 GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 SKIP_REPORT_METRICS=1

At these sizes every RAM that is over 4,096 bits at full size still maps to
macros, and the state RAM keeps at least one row of tiles for each of its 8
macro groups (``PosSets`` of 1,024 or more). The 176 macros are 80
``fakeregfile_128x64`` for the position state (8 groups of 10), 32 for the
position tags (4 ways of 2 groups), 4 for the account state, 40
``fakeram7_256x32`` and 16 ``fakeram7_256x34`` for the instrument and
reference price RAMs, and 4 ``fakeram7_256x256`` for the two limit banks.
Synthesis gives 175,052 cells. The floorplan has a die of 476 um at 40%
utilization and removes 13,528 synthesis buffers, and the macro script placed
the 27 groups in 8 shelves with row channels of 6.2 um. Design repair
inserted 17,896 buffers in 4,134 nets, and detailed placement legalized every
cell.

Timing repair started on the detailed placement, and after 51 minutes it had
not finished its first pass over the 21,525 failing endpoints. The run was
stopped there, so the placed paths below are of ``3_4_place_resized.odb`` of
that run.

The core misses setup on paths launched inside it before any wire, so these
misses are in the RTL. On the unplaced netlist (``syn/timing.tcl`` on
``1_synth.odb`` of the same run) the worst internal paths are these.

- The exposure store's write-back register (``w1_q``, the result of serializer
  cycle 2) into the forwarding of the next op: into ``position_free_o``
  -213.1 ps and ``w1_q`` itself -207.1 ps, 33 cells, into the verdict's early
  register (``u_verdict.early_q``) -47.9 ps and into the rate limiter's session
  state (``sess_tat_o``) -11.5 ps.
- The order checks' replace flag (``ser_replace_o``) into serializer cycle 1
  (``s2_q``), -444.2 ps, 43 cells, of which about 400 ps is a synthesis buffer
  chain on the flag.

Placed, the same paths are the worst, and the wire across the serializer adds
a nanosecond and more. After design repair (``3_4_place_resized.odb``) the
worst internal paths are these.

- ``w1_q`` into ``position_free_o``, -1,980.7 ps, 52 cells, and into ``w1_q``,
  -1,978.8 ps, 55 cells. The bit fans out through an OR into every forwarding
  select of the state words, and on this path 2,511 ps are logic and 1,097 ps
  buffers.
- ``w1_q`` into ``u_verdict.early_q``, -1,574.4 ps, 53 cells, and into
  ``sess_tat_o``, -1,438.6 ps.
- Order check stage 8 (``p8_d``) into serializer cycle 1, -1,219.8 ps, 43
  cells, and an older write-back stage (``w5_q``) into it, -1,087.7 ps.
- The limit bank flag (``bank_o``) into the write data of the other limit
  bank, the copy made after a commit, -678.0 ps, 43 cells.
- The instrument and reference price registers of the lookup (``inst_o``,
  ``ref_o``) into the collar's partial products, -285.4 ps, 32 cells, where
  the unplaced netlist has +206.0 ps.

The serializer is a two-cycle loop, so its write-back register cannot take
one more stage without a change of the architecture. The fix is to split the
forwarding of ``w1_q`` by state word and select the candidates made with and
without the write in the cycle before, which is beyond a small change, and we
did not make it.

The first run of these sizes kept the synthesis buffer chains. It gave
-1,823.6 ps internal after design repair on the same path, 46 cells, of which
2,472 ps were the chain of ``w1_q``. Removing the chains did not improve that
path (-1,980.7 ps), because the net still reaches every state word across the
serializer, and the resizer's tree is as long as the chain was. The earlier RTL at full size (185,470 cells, 456 macros) failed by
up to 4,609.9 ps after design repair, mostly on macro read data crossing a
932 um die. That figure is of the earlier RTL.

The core of commit ``56152b3`` was placed with the same command and the
limited timing repair of flow setup, and the run finished in 1 hour 55 minutes
at a load average of about 20 on the machine. Synthesis took 18 minutes, the
floorplan 10, global placement 18, design repair 16, detailed placement 10,
timing repair 35 and the report 7, and no stage used more than 2.4 GB. Design
repair inserted 18,126 buffers in 4,252 nets, and detailed placement moved no
cell more than 19.2 um. Setup repair took 11 minutes on the worst 177 of
17,746 failing endpoints. Hold repair then took 22 minutes and inserted 4,889
buffers, nearly all on the data pins of the position state RAM and the limit
banks, which failed hold by up to 1.7 ps at the fast corner with an ideal
clock. The core row of the table is of ``3_6_place_repair_timing.odb``. The
same report on ``3_5_place_dp.odb`` gives -2,121.1 ps worst, -1,911.5 ps
internal, 17,746 failing endpoints and -1.7 ps worst hold, so timing
repair bought about 510 ps on the worst internal path. After timing repair the
worst internal paths are these.

- The order checks' replace flag (``ser_replace_o``) into serializer cycle 1
  (``s2_q``), -1,397.6 ps, 53 cells (-1,911.5 ps before timing repair).
- The write-back register ``w1_q`` into ``w1_q`` itself, -1,379.7 ps, 46
  cells, into ``position_free_o``, -1,369.3 ps, 44 cells, into
  ``u_verdict.early_q``, -1,248.9 ps, 48 cells, into ``s2_q``, -1,211.0 ps,
  47 cells, and into ``sess_tat_o``, -1,093.7 ps, 46 cells.
- Inside the position state RAM, a group's access register (``g_group[4]``
  ``access_q``) into the enable of its read data register
  (``rdata_q``), -640.8 ps, 56 cells.

The worst path overall is ``ord_view_i`` into ``s2_q``, -1,563.7 ps under the
500 ps input delay.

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
     - at the time, the egress reject credit (an add and a compare after its
       registers) at the input, and the egress grant logic at the outputs
     - gone: the credit is now an egress flop and the outputs toward the
       egress are ingress flops (not placed again)
   * - ``lpw_exec_path`` ``op_i`` to ``rpt_o`` and ``events_o``
     - -89.1
     - header arbiter register in ``lpw_ingress``
     - not real, about 450 ps of the input delay is not there
   * - ``lpw_order_table`` ``rpt_valid_i`` to the index read enables (earlier
       RTL)
     - -1,334.7
     - report grant register in ``lpw_exec_path``, with no logic before the
       port
     - real at the time. In the current RTL the report's lookup valid
       (``rpt_lookup_valid_i``) reaches the index address registers at
       -4.3 ps after detailed placement

Full-size synthesis
-------------------

``make synth SYN_DESIGN=lpw_top SYN_CORES=2`` ran on the retimed tree, at the
merge of the pipelined RAM wrappers, the header staging precompute and the
retimed core and order table. Later commits changed the RTL only by connecting
and checking the RAM read valids, removing two dead outputs of the lookup and
counting a release in its lookup as not blocked in the execution path. Yosys
took 1 hour 34 minutes (2.4 GB) at a load average of 10 to 16, and the setup
report on the unplaced netlist another 47 minutes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
   * - ``u_ingress``
     - 41,206
     - 0
     - 253.3
     - 253.3
     - 0
   * - ``u_session_cfg``
     - 10,123
     - 0
     - 773.6
     - 773.6
     - 0
   * - ``u_exec_path``
     - 17,351
     - 0
     - 129.9
     - 129.9
     - 0
   * - ``u_order_table``
     - 349,147
     - 2,944
     - -183.2
     - -183.2
     - 187
   * - ``u_core``
     - 225,297
     - 520
     - -1,321.5
     - -1,321.5
     - 1,922
   * - ``u_walker``
     - 34,406
     - 32
     - 67.4
     - 67.4
     - 0
   * - ``u_egress``
     - 231,082
     - 0
     - 184.6
     - 184.6
     - 0
   * - ``u_audit``
     - 3,040
     - 4
     - 186.6
     - 470.7
     - 0
   * - ``u_ctrl``
     - 18,247
     - 0
     - 478.5
     - 482.9
     - 0
   * - whole block
     - 932,812
     - 3,500
     - -1,321.5
     -
     - 2,109

The netlist is timed without placement and with pin loads only. On the earlier
tree, the address and enable nets of the tiled RAMs drove thousands of macro
pins with no buffer, and they made up the tens of nanoseconds reported for the
order table, core and walker (-83,007.5, -58,830.4 and -61,796.8 ps). Every
macro group now has its own address, enable and write data registers, so no
RAM net is among the worst paths any more, and no reset net either, because the
report times the data pins of registers and macros only. The failing paths are
logic, and two of their start points are high-fanout control registers, whose
nets the unplaced netlist leaves unbuffered:

- Order table serializer info (``u_order_table/info_sp_q``) into the exposure
  store's second serializer stage (``s2_q``), -1,321.5 ps through 60 cells.
  The same register reaches the report calculation (``u_report/calc_q``,
  -173.9 ps, 36 cells), the walker queues (+67.4 ps, 32 cells) and most other
  units. The netlist names one bit of the flattened array of serializer-stage
  op info registers, and which field it is was not traced.
- The slot phase (``phase_q``) into ``s2_q`` (-987.4 ps, 51 cells), into the
  order checks' stage 9 (-132.6 ps) and into the report calculation
  (-183.2 ps, 33 cells). ``phase_q`` selects between order and report fields
  in every unit, and its fanout is in the thousands.
- The store's write-back register (``w1_q``) into ``position_free_o``, the next
  ``w1_q``, the verdict's early reasons and the session rate buckets, -344.1 to
  -180.2 ps through 39 to 43 cells.
- The header register of the ingress (``op_o``) into the partial products of
  the notional, -191.8 ps, 36 cells.

Every other unit meets setup on every path before placement. Hold is met
inside every unit at the fast corner (worst +1.1 ps in the core, +7.3 ps in
the walker). It fails only at 450 output ports, by up to -5.1 ps, where a flop
drives the port directly and the output delay of -50 ps makes the check one of
the flop alone, as on the earlier tree.

Egress
~~~~~~

The payload buffer is a FIFO of 8 beats per (port, session), each read by
one lane (see ``doc/msgpath.rst``). Each FIFO is now an ``lpw_fifo_gated``,
whose words sit behind one clock gate each and are read through a registered
one-hot pointer. ``make synth SYN_DESIGN=lpw_egress SYN_CORES=2`` gives
291,699 cells, 512 of them ``ICGx1_ASAP7_75t_R`` clock gates, and no macros
(47,040 um2 of cells). With ``lpw_fifo`` queues the same run gave 405,920
cells (55,699 um2), against 616,504 for the shared buffer and 583,626 for the
same queues with 16 beats. Every array is under 4,096 bits, so the cells are
flops and their multiplexers: 86,505 in the eight payload buffers (200,606
with ``lpw_fifo``), 93,120 in the late-abort queues, 40,712 in the reject
FIFOs and 39,898 in the lanes. The run took 29 minutes at a load average of
about 20.

The timing report of the netlist with ``lpw_fifo_gated`` queues has these
figures.

.. list-table::
   :header-rows: 1

   * - Check
     - Worst (ps)
     - Internal (ps)
     - Failing endpoints
   * - Setup, slow corner
     - -191.3
     - +334.4
     - 665
   * - Hold, fast corner, internal paths
     - +42.2
     - +42.2
     - 0
   * - Hold, fast corner, paths at ports
     - -5.8
     - -5.8
     - 401

Like the table below, these are the rows of ``lpw_egress`` itself and of the
ports. Another 574 failing setup endpoints lie in the start queues of the
payload buffers (424 with ``lpw_fifo`` queues). The failing paths are the same
as with ``lpw_fifo`` queues, from the grant inputs into the kill barrier
counters and the start queue levels (28 cells at worst). Among the paths the
report lists, the worst endpoint in a beat queue has +665.3 ps, from
``sess_tready_i`` into a queue level. The report takes its endpoints at
register data pins and macro inputs, so it does not list the enables of the
clock gates, which are the push of the queue and its one-hot write pointer.

With ``lpw_fifo`` queues the timing report of the unplaced netlist (no wire
parasitics) had these figures.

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
the lane's start pick and back into the counter of the started message. At the
time the grant was not a register output in ``lpw_top``. It came through the
header arbiter in ``lpw_ingress``, and the full-size run above shows the joined
path 825 ps short. The grant inputs are now driven by the ingress grant
register and arrive in *G* + 1, and the kill event by a walker register, so
the barrier and the start pick no longer see a grant or a kill in the cycle it
is made. The lane's pick no longer reads the grant at all, because the barrier
holds every cancel in the cycle of the event instead of looking at that
cycle's grant, so the grant inputs end at the counters, the start and
in-flight queues and the credit register. These figures are of the netlist before that change. None of these paths
passes through the payload queues. The strategy-port ready (``pay_session_i``
to ``pay_ready_o``) is 6 cells deep and has +418.3 ps under the input delay.
The hold failures are paths where a flop drives an output pin directly
(``late_abort_o``, ``sess_tdata_o``), against the -50 ps minimum output delay.

``make synth SYN_DESIGN=lpw_egress SYN_CORES=2`` was run again after the grant,
the kill event and the reject credit were registered and the late-abort
queues cut to 21 entries of 36 bits. It gives 348,132 cells: 197,285 in the
payload buffers, 45,509 in the lanes, 40,712 in the reject FIFOs and 64,626 in
the rest, which holds the late-abort, in-flight, verdict and release queues
and the barrier counters. Setup at the slow corner on the unplaced netlist:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Failing endpoints
   * - ``kill_event_i`` through the lane pick and the beat 0 pop into a
       port's message count (``u_voq`` ``msgs_q``), 33 cells, under the 500 ps
       input delay
     - -336.2
     - 48 in the payload buffers, 6 per port
   * - ``kill_event_i`` into the barrier copies (``before_kill_q``)
     - -2.1
     - 1
   * - internal: a start queue pointer through the request, the lane pick and
       the beat 0 pop into a port's message count, 38 cells
     - -70.5
     - in the same 48
   * - grant inputs (``grant_i``) into the start queues
     - +578.9
     - 0
   * - internal, every other endpoint
     - +227.1 or more
     - 0

The grant no longer appears on a failing path. The new failures come from the
beat 0 pop of an idle lane, which runs from the pick in the same cycle into the
payload buffer, where the pop of a last beat counts a message out. Beat 0 is
never a last beat, but the netlist cannot know that. In place the kill event
comes from a walker flop, so most of its 500 ps input delay is not there, but
the internal path misses before any wire. A fix needs the message count of the
payload buffer to ignore the pop of the picked queue (for example by counting
messages out from a registered last-beat pop), which is in
``lpw_egress_voq.sv``, or the lane's requests to be registered, which would
move beat 0 to *G* + 4. We took the first. The buffer now counts a message
out a cycle after its last beat leaves, from a register, and the interface
specification counts the message in the buffer through that cycle.

On the final tree, the synthesis step of ``make place SYN_DESIGN=lpw_egress
SYN_CORES=2`` gives 237,481 cells (39,416 um2), with the late-abort queues at
21 entries of 36 bits, and the timing script of ``make synth`` on that
netlist gives these figures (no wire parasitics).

.. list-table::
   :header-rows: 1

   * - Check
     - Worst (ps)
     - Internal (ps)
     - Failing endpoints
   * - Setup, slow corner
     - -46.2
     - +232.7
     - 28, all from ``kill_event_i``
   * - Hold, fast corner, internal paths
     - +37.2
     - +37.2
     - 0
   * - Hold, fast corner, paths at ports
     - -5.8
     - -5.8
     - 478

Every internal path meets setup, the worst (+232.7 ps, 31 cells) running from
a start queue pointer through the lane's pick into the kill barrier copies
(``before_kill_q``). The failing endpoints all start at ``kill_event_i`` under
the 500 ps input delay and end in a beat queue level, a start queue level or
the barrier counters (-46.2 ps at worst, 26 cells). In ``lpw_top`` that input
comes straight from the second kill stage of the walker, a flop, so these are
limits of the unit's port budget and not of the block. The setup figure of
the message count, -70.5 ps before, is now inside the +232.7 ps. The hold
failures at the ports are, as before, flops that drive an output pin directly
against the -50 ps minimum output delay.

The egress of commit ``ba9e1a1``, whose lanes keep their source port one-hot
and whose late-abort pick is an AND-OR over the one-hot acknowledge, was placed
at full size:

.. code-block:: sh

   make place SYN_DESIGN=lpw_egress SYN_CORES=2 GPL_TIMING_DRIVEN=0 \
     GPL_ROUTABILITY_DRIVEN=0 SKIP_REPORT_METRICS=1

Synthesis gives 231,330 cells. The floorplan has a die of 315 um at 40%
utilization and removes 20,335 synthesis buffers, design repair inserted
14,121 buffers in 3,024 nets, and detailed placement legalized every cell (on
average 0.2 um from its global placement). Timing repair then started on 20,118
failing endpoints, and after 45 minutes it had not finished its first pass, so
the run was stopped and the egress row gives ``3_5_place_dp.odb``. After detailed
placement the worst internal paths are these.

- The room of a port's late-abort queue (``u_late_queue`` ``level_o``)
  through the lanes' late request eligibility, the round-robin pick and the
  AND-OR of the picked descriptor into the write data of every late-abort
  queue and of the release queue, -747.0 ps, 43 cells. Of the 2,404 ps arrival
  1,382 ps are buffers, most of them on the picked descriptor, which fans out
  to the queues of all eight ports.
- The read pointer of a port's start queue (``u_start_queue`` ``rd_ptr_q``)
  through a lane's pick into the start queue of another port on the same
  session (its ``rd_ptr_q`` and ``level_o``), -446.6 ps, 30 cells, into the
  beat queue level of the picked queue (``u_beat_queue`` ``level_o``),
  -332.4 ps, 27 cells, and into the lane's own registers (``late_token_o``,
  ``tdata_o``), -293.6 ps, 31 cells.
- The read pointer of a reject FIFO into the strategy reject stream
  (``rej_tdata_o``), -530.8 ps, 39 cells, under the 500 ps output delay.

Under the 500 ps input delay the kill event (``kill_event_i``) misses by up to
1,241.6 ps into the start queues and the barrier copies, the verdict
(``verdict_i``) by 1,206.1 ps into the reject FIFOs and by 1,012.6 ps into the
reject credit, and the grant by 170.8 ps (``grant_i``) and 96.5 ps
(``grant_port_i``). Hold is met at the fast corner, worst +14.9 ps at a
session data output, from ``report_checks -path_delay min -corner BC`` on the
same database.

The late-abort path is the one the one-hot pick was meant to shorten. The pick
still waits for the room of every late-abort queue, because a lane is picked
only if its port's queue can take the descriptor. Taking the room from a
register with a margin of one entry would cut the path in front of the pick,
but it moves the depth bound of the late-abort queue (see egress faults in
``doc/interface.rst``), so we did not make it here.

The egress of commit ``56152b3`` gives the same floorplan, design repair and
detailed placement figures as above, and with the limited timing repair of
flow setup the run finished. A first attempt on the worst 5% of failing
endpoints with 2,000 iterations made one iteration in about 3 s on the loaded
machine and was stopped after 8 minutes. The run was resumed from
``3_5_place_dp.odb`` with the limits of ``syn/repair_timing.tcl``, and setup
repair then took 24 minutes for 593 iterations on the worst 201 of 20,118
failing endpoints. Hold repair found no violation. Synthesis took 16 minutes,
the floorplan 7, global placement 18, design repair 9, detailed placement 11,
timing repair 26 and the report 18, and no stage used more than 2.4 GB.

Timing repair moved the worst slack from -1,241.6 to -846.5 ps and the
failing endpoints from 20,118 to 19,379, but left the worst internal path
where it was (-747.0 ps before, -752.2 ps after). The worst endpoints, which
the repair takes first, are reached from ``kill_event_i`` and ``verdict_i``
under the 500 ps input delay, and the repair spent its iterations there.
After timing repair the worst internal paths are these.

- The room of a port's late-abort queue (``level_o``) into the write data of
  the late-abort queues, -752.2 ps, 43 cells, and of the release queue,
  -724.8 ps, 42 cells.
- The read pointer of a reject FIFO into ``rej_tdata_o``, -535.4 ps, 39 cells,
  under the 500 ps output delay.
- The read pointer of a port's in-flight queue (``u_inflight_queue``
  ``rd_ptr_q``) into the start queue read pointer of another port,
  -334.2 ps, 25 cells.
- The read pointer of a start queue into the start queue level of another
  port, -311.8 ps, 30 cells.

Hold is met at the fast corner, worst +15.1 ps at an output port, from the
script's own hold search, which took about 13 minutes on this database.

Macro groups
------------

The memory timing rule allows about 64 tiles in one macro group.
``syn/macro_groups`` elaborates a build with ``LPW_ASAP7_MACROS`` (``lpw_top``
at full size unless ``--top`` and ``-G`` name a unit and its sizes), counts the
tiles behind each group register set of the RAM wrappers and fails when a
group holds more than 64 tiles (``--limit``). At full size it finds 53 tiled
RAMs with 3,500 tiles, and it fails on the record RAM.

.. list-table::
   :header-rows: 1

   * - RAM
     - Macro
     - Tiles
     - Groups
     - Largest group
   * - records (``u_records.u_records``)
     - ``fakeregfile_128x64``
     - 1,536 (256 rows of 6)
     - 24
     - 66 (16 groups of 11 rows, 8 of 10)
   * - free list
     - ``fakeregfile_128x64``
     - 64 (64 rows of 1)
     - 1
     - 64
   * - token index slot, 16 RAMs
     - ``fakeregfile_128x64``
     - 64 each (32 rows of 2)
     - 1
     - 64
   * - walker view bank, 8 RAMs
     - ``fakeregfile_128x64``
     - 32 each
     - 1
     - 32
   * - walker bits, 2 RAMs
     - ``fakeregfile_128x64``
     - 32 each
     - 1
     - 32
   * - position state
     - ``fakeregfile_128x64``
     - 320 (32 rows of 10)
     - 8
     - 40
   * - position tags, 4 ways
     - ``fakeregfile_128x64``
     - 32 each
     - 2
     - 16
   * - account state
     - ``fakeregfile_128x64``
     - 8 (4 rows of 2)
     - 1
     - 8
   * - instrument slots, 4 RAMs
     - ``fakeram7_2048x39``
     - 10 each (2 rows of 5)
     - 1
     - 10
   * - reference prices, 4 RAMs
     - ``fakeram7_2048x39``
     - 4 each
     - 1
     - 4
   * - account limits, 2 banks
     - ``fakeram7_256x256``
     - 4 each
     - 1
     - 4
   * - walker cursor bitmap, 8 RAMs
     - ``fakeregfile_128x64``
     - 4 each
     - 1
     - 4
   * - audit FIFO
     - ``fakeregfile_32x46``
     - 4 (1 row of 4)
     - 1
     - 4

The record RAM is two tiles over, because its 256 rows of tiles do not split
evenly into the 24 groups that ``lpw_record_store`` asks for. With 26 groups
no group would hold more than 60 tiles, and with 32 groups 48. The read
latency of a RAM of several groups is the same for any group count, but each
group adds a register set to the fanout of the hit select. The free list and
the token index slots hold exactly 64 tiles a group. At 8,192 records (the
placed order table) the largest record group holds 18 tiles.

Signals between units
---------------------

Every signal that joins two units in ``lpw_top`` is listed below with its
sender and receivers. ``lpw_top`` itself holds only the reset and kill
synchronizers, the init sweep and phase registers, the OR of the kill
registers and pins, the readback decode and the table response multiplexer.
A signal counts as driven by a flop only when a flop of the sender drives the
port with no logic between them, and a FIFO head (a read multiplexer after
flops) is marked as such. For every other signal the table gives the logic on
both sides and a budget that splits the 1,666 ps period between the sending
logic (from the clock, launching flop included), the wire and the receiving
logic (up to the setup of the capturing flop).

The levels were counted on each unit synthesized alone by Yosys at full size
in the macro build and mapped to generic gates (AND, OR, XOR, MUX, AOI and
OAI), from the launching flop or macro to the port and from the port to the
first flop or macro. No make target reproduces the count. The enable
multiplexer in front of a capturing flop is not counted. The count runs high
on adders and compare trees, where one ASAP7 cell does the work of several
levels. The ingress grant fields are 18 levels here and 18 cells in the placed
ingress, but the execution path's header input is 32 levels here against 24
cells placed. We estimate 45 ps a level, 50 ps for the launching flop and 30 ps
of setup, and take a placed or synthesized figure instead where one exists.

The grant toward egress, the kill event and kill state, the reject credit and
the audit space are listed as flops, as the interface specification has them
with the grant reaching egress in *G* + 1 and the kill two cycles after it. In
the combinational form they replace, these are the arbiter's grant (10 to 19
levels, into 35 to 37 levels in egress), the walker's kill edge detect (13
levels into 30), the credit's add and compare (5 levels into 19 in the
ingress) and the audit level's add and compare (5 levels into 20 in the
ingress, with ``grant_o`` back into the audit in the same cycle). The full-size
synthesis above shows that form 825 ps short.

The audit space is loaded from the level and in-flight counts that the next
cycle starts with, so the audit side now carries the record level update
(``aud_tready_i``, the verdict and its time-base decision) in front of the add
and compare. The audit block has not been synthesized again with this
register, so its levels are not counted.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 8 16 16 14

   * - Signal
     - Sender
     - Receivers
     - Flop
     - Sending logic (levels)
     - Receiving logic (levels)
     - Budget (send, wire, receive, ps)
   * - ``egress_grant_o``, ``egress_port_o``, ``egress_queued_o``, ``egress_forward_o``, ``egress_session_o``
     - ingress
     - egress
     - yes
     - -
     - -
     - -
   * - ``op_valid_o``, ``op_o``
     - ingress
     - execution path, order table, core
     - yes
     - -
     - -
     - -
   * - ``pay_valid_o``, ``pay_data_o``, ``pay_last_o``, ``pay_first_o``, ``pay_queued_o``, ``pay_session_o``
     - ingress
     - egress
     - yes
     - -
     - -
     - -
   * - ``rej_credit_ok_o``
     - egress
     - ingress
     - yes
     - -
     - -
     - -
   * - ``audit_ok_o``
     - audit
     - ingress
     - yes
     - -
     - -
     - -
   * - ``late_abort_o``, ``late_abort_port_o``
     - egress
     - control
     - yes
     - -
     - -
     - -
   * - ``kill_event_o``, ``kill_active_o``
     - walker
     - egress
     - yes
     - -
     - -
     - -
   * - ``set_o``, ``cancel_o``
     - walker
     - order table, control
     - yes
     - -
     - -
     - -
   * - ``rpt_valid_o``, ``rpt_o``, ``events_o``
     - execution path
     - order table, core, control
     - yes
     - -
     - -
     - -
   * - ``bank_o``, ``ord_commit_valid_o``, ``ord_commit_o``
     - core
     - ingress, control, order table
     - yes
     - -
     - -
     - -
   * - ``rpt_effect_valid_o``, ``rpt_effect_o``, ``rpt_amount_o``, ``walker_hold_o``, ``walker_key_valid_o``, ``walker_key_o``
     - order table
     - core, walker
     - yes
     - -
     - -
     - -
   * - ``tbl_req_valid_o``, ``tbl_req_o``, ``high_water_o``, ``stall_limit_o``, ``kill_global_o``, ``kill_session_o``
     - control
     - order table, core, audit, egress, ``lpw_top``
     - yes
     - -
     - -
     - -
   * - ``init_q``, ``init_addr_q``, ``phase_q``
     - ``lpw_top``
     - every unit
     - yes
     - -
     - -
     - -
   * - ``grant_o``
     - ingress
     - audit
     - no
     - arbiter, 10
     - in-flight count, 8, and behind it the audit space add and compare (not counted)
     - 500, 300, 866
   * - ``pay_ready_o``
     - egress
     - ingress
     - no
     - queue room by session, 9 (7 from the ingress input register)
     - input register enable and ``strat_tready_o``, 10
     - 300 in the ingress, 250 in the egress and 300 in the ingress, two wires of 250
   * - ``fail_closed_o``
     - audit
     - core, control
     - no
     - high-water compare, 7 (6 from the control register)
     - core 20, control 6
     - 400, 300, 966
   * - ``cancel_ready_o``
     - egress
     - walker
     - no
     - lane enable and queue room, 4
     - walker queue pop, 2
     - 200, 300, 200
   * - ``release_valid_o``, ``release_o``
     - egress
     - execution path
     - FIFO head
     - level compare and read multiplexer, 2
     - hold compares and report arbiter, 31
     - 150, 300, 1,216
   * - ``release_ready_o``
     - execution path
     - egress
     - no
     - hold compares and release grant, 16 (14 from ``release_o``)
     - release queue pop, 2
     - 900, 300, 200
   * - ``replace_held_o``
     - execution path
     - order table
     - no
     - token compares, 12 (10 from ``release_o``)
     - hold bit, 2
     - 900 (from the egress release queue), 300, 466
   * - ``verdict_valid_o``, ``verdict_o``
     - core
     - egress, audit, control
     - no
     - held verdict select, 2
     - egress 28, audit 9, control 39
     - 200, 300, 1,166
   * - ``account_killed_o``
     - core
     - walker
     - no
     - mode compare, 1
     - first kill stage and the check, 26
     - 150, 300, 1,216
   * - ``commit_busy_o``, ``events_o``
     - core
     - control
     - no
     - 3
     - 8
     - 200, 300, 1,166
   * - ``mode_rdata_o``
     - core
     - control
     - no
     - mode read multiplexer, 12 from ``mode_raddr_i``
     - read data register, 7
     - control 350, wire 250, core 550, wire 250, control 266
   * - ``tbl_rsp_valid_o``, ``tbl_rsp_o``
     - core, order table
     - control
     - no (core), yes (order table)
     - core 4, then the response multiplexer in ``lpw_top``, 1
     - 3
     - 350, 300, 1,016
   * - ``ord_hit_o``, ``ord_account_o``
     - order table
     - core
     - no
     - stage 4 forwarding, 13 and 14
     - limit and state read addresses, 17 and 14
     - 650, 300, 716
   * - ``ord_pos_set_o``, ``ord_pos_way_o``
     - order table
     - core
     - no
     - record row select and forwarding, 9
     - register, 0
     - 1,000, 300, 366
   * - ``ord_view_o``
     - order table
     - core
     - no
     - stage 6 forwarding, 18 (9 from the walker set register)
     - serializer cycle 1, 40
     - 850, 300, 516
   * - ``ord_struct_reason_o``
     - order table
     - core
     - no
     - stage 8 decision with forwarding, 31 (16 from the walker set register)
     - reason priority, 21
     - 1,000, 300, 366
   * - ``events_o``, ``live_count_o``, ``free_count_o``
     - order table
     - control
     - no
     - free list count and subtract, 22
     - counter and status registers, 7
     - 1,050, 300, 316
   * - ``walker_entry_o``
     - order table
     - walker
     - no
     - walker view macro data, row and bank select, 12
     - the check, 25
     - 700, 400, 566
   * - ``walker_word_o``
     - order table
     - walker
     - no
     - bitmap word select, 7
     - cursor bitmaps, 19
     - 400, 300, 966
   * - ``walker_write_o``
     - order table
     - walker
     - no (18 of 64 bits)
     - stage 10 write fields, 3
     - the check, 26
     - 200, 300, 1,166
   * - ``cancel_valid_o``, ``cancel_token_o``
     - walker
     - egress
     - FIFO head
     - level compare and read multiplexer, 2
     - lane start, 5
     - 150, 300, 1,216
   * - ``view_re_o``, ``view_raddr_o``
     - walker
     - order table
     - no
     - cursor pick, 13 and 35
     - readback select and macro address, 9 and 10
     - 1,150, 300, 216
   * - ``busy_o``, ``lane_busy_o``, ``pass_end_o``
     - walker
     - control
     - no
     - ORs of cursor registers, 8, 4 and 10
     - status and counters, 6
     - 300, 300, 1,066
   * - ``commit_req_o``, ``mode_we_o``, ``mode_addr_o``, ``mode_wdata_o``
     - control
     - core
     - no
     - AXI4-Lite write decode from the input pins, up to 8
     - commit and mode registers, up to 6
     - 500 at the pins, 400, 300, 466
   * - ``mode_raddr_o``
     - control
     - core
     - no
     - read address select, 6
     - see ``mode_rdata_o``
     - see ``mode_rdata_o``
   * - ``kill_global``, ``kill_session``
     - ``lpw_top``
     - ingress, walker, control
     - no
     - OR of the control register and the synchronizer, 1
     - op register 4, first kill stage, control 6
     - 100, 300, 1,266
   * - ``readback``
     - ``lpw_top``
     - ingress
     - no
     - table command decode on control registers, 3
     - readback wait register, 3
     - 200, 300, 1,166

By the estimate or by a measured figure these pairs miss their budget.

- ``ord_account_o`` and ``ord_pos_set_o`` (order table to core) miss the
  500 ps output delay by 2,323.9 and 2,315.6 ps on internal paths in the order
  table of the current RTL placed at 8,192 records (after detailed placement),
  so they leave about 3,490 ps after the clock against budgets of 650 and
  1,000 ps. ``ord_hit_o`` comes from the same forwarding and misses by
  1,382.5 ps. In the earlier RTL ``ord_struct_reason_o`` missed by 1,672.5 ps.
- ``walker_entry_o`` (order table to walker) arrived 5,579 ps after the clock
  in the shelf floorplan of the earlier RTL, against 700 ps. It now leaves the
  record store from a register and is not among the failing outputs of the
  current order table.
- ``ord_view_o`` (order table to core) is estimated at 860 ps to send and
  1,830 ps to receive, about 1,300 ps over. In the placed order table it
  leaves 2,892 ps after the clock (-1,726.1 ps under the output delay).
- The loop from ``mode_raddr_o`` through the core's mode read back into the
  control block is estimated about 40 ps over, and the order table's
  ``live_count_o`` and ``free_count_o`` into the control status registers
  about 30 ps over. Neither has been measured.

Every other pair meets its budget by the estimate, or, where the estimate is
over, by a figure of one of its units: ``release_o`` into the execution path
placed alone (no failing endpoint from it under the 500 ps input delay),
``verdict_o`` into the control block placed alone (+221.9 ps) and into the
unplaced egress (+566.1 ps, 13 cells), and ``walker_write_o`` and
``view_raddr_o`` as given for the walker above. No pair has been timed with
both of its units placed together, so the budgets are targets and not results.

Changes for the misses of the retimed tree
------------------------------------------

The misses above were taken on in the RTL, unit by unit, without moving any cycle of the interface
specification or the verdict. Each change was measured on the unplaced netlist of its unit with the
command given in its section. The placed figures of the changed units are under placed runs of the
changed RTL below, where a run finished.

Order table changes
~~~~~~~~~~~~~~~~~~~

We changed the order table for the three paths that missed at 8,192
records: the hit select into the record group registers, the fanout of the
stage 10 write into the report decision, and the outputs and phase toward the
core. Every cycle of the interface specification is kept, and the verdict
stays at H+12. The changes are these:

- The slot compares and slot pointers of the token index are registered in
  G+3 once more for each cluster of three record groups (eight copies). Each
  cluster forms its read enable and address from its own copies and from its
  own copy of the read condition, and the RAM wrapper takes these as equal
  read copies (``ReadCopies``), one for each cluster. The hit select of the
  pipeline now feeds only the view, the walker bit address, the row select and
  the outputs to the core.
- The readback slot of the record RAM is chosen one cycle ahead from the op at
  lookup position 3, so the readback multiplexer in front of the group
  registers is controlled by a register.
- A report's stage 10 write is formed in stage 9 and registered. In odd
  cycles the stage 10 write is always a report write, so the report in its
  first decision cycle forwards it from that register and the commit logic of
  the orders is no longer behind the report arithmetic.
- The order table keeps three local copies of the slot phase, which follow
  the rule of ``phase_q`` of the top and are compared with ``phase_i`` by an
  assertion. ``phase_i`` itself now drives nothing but the assertions.
- ``rpt_state_valid_o`` comes from a register, and ``ord_view_o`` is formed
  from the record view of the order's cycle without the phase select of
  stage 8.

Fanout of the record address
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both figures come from OpenSTA on the unplaced netlists of the commands below,
for bit 0 of the read address register of every record group
(``g_group[*].raddr_q``).

.. list-table::
   :header-rows: 1

   * - RTL
     - Loads of the net into the register
     - Cells from the last register
     - Start point
   * - before
     - 25 (every group, the walker bit address, the row select)
     - 4
     - ``u_index`` ``match_o``
   * - after
     - 3 (the groups of one cluster)
     - 2
     - ``u_index`` ``copy_match_o`` of the cluster

The select of each cluster is one AND-OR over the 16 slots of both
sub-tables and a readback multiplexer. Each slot compare now loads nine
registers (its own and eight copies) instead of one, and these copies add
about 4,100 cells to the index. The path into the group registers of the
placed design was not measured: the lead places the final RTL.

Unit synthesis
^^^^^^^^^^^^^^

Every row is
``make synth SYN_DESIGN=lpw_order_table SYN_PARAMS="IdxBuckets 128 NumRecords 8192" SYN_CORES=2``
on the unplaced netlist, with ``SYN_WORK`` set apart for each attempt. Slack
is in ps. "Internal" is the worst path launched by a register or macro, and
the port columns include the 500 ps input and output delays.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - ``u_report`` internal
     - ``u_decide`` internal
     - Worst internal into an output
     - Worst from an input
     - Failing endpoints
   * - before
     - 116,383
     - -185.1
     - +260.0
     - +59.1
     - -600.6 (``phase_i``)
     - 633
   * - report write registered
     - 116,992
     - +150.9
     - +170.8
     - +16.3
     - -489.2 (``phase_i``)
     - 531
   * - and address copies, phase copies
     - 124,675
     - +251.9
     - +180.5
     - +70.2
     - -244.7 (``ord_commit_i``)
     - 332

After the second attempt every path launched inside the order table meets
setup on the unplaced netlist. The worst internal path into an output is
``ord_view_o`` at +70.2 ps. Hold at the fast corner is as before the changes:
it fails by up to 2.3 ps at 1,232 endpoints inside the token index and by up
to 5.8 ps at output ports, and the new copy registers add no failing
endpoint. These hold paths were not traced.

A third attempt was synthesized the same way and not kept. Stages that hold
an op in one phase only (the order view of G+8, stage 7, and stage 8 in odd
cycles) forwarded the order write without the report select, or the
registered report write. The paths from ``ord_commit_i`` improved (into
``reason_o`` -75.1 ps, into ``ord_view_o`` -154.5 ps), but the registered
report write then fed two views without buffering, and the report decision
fell to +35.7 ps. The free list head from ``ord_commit_i`` moved from +86.7 ps
to -61.4 ps with no change to its logic, which shows how much these
input-port figures vary from one synthesis to the next. A copy of the report
write register for each view would be the next step.

What still misses
^^^^^^^^^^^^^^^^^

- Paths from ``ord_commit_i`` fail under the 500 ps input delay: into the
  order decision (``u_decide`` ``reason_o``, -118.3 ps), into ``ord_view_o``
  (-244.7 ps) and into the G+4 outputs (up to -38.0 ps). The commit of an
  order still forms its stage 10 write in the cycle it arrives, and that
  write is forwarded into every view and reaches the record, index, walker
  view and free list write registers. Only report writes come from a register.
- ``ord_view_o`` (G+8) and ``ord_hit_o`` with the index fields (G+4) still
  carry logic: the merge of the record with the writes and walker sets of
  G+8, and the hit select of G+4. They cannot come from a register without
  moving them a cycle later, which the core would have to take up. The
  outputs that the core reads from registers with no logic behind them are
  ``rpt_state_valid_o`` (newly), ``rpt_state_*``, ``rpt_effect_*``,
  ``rpt_amount_o`` and ``ord_struct_reason_o``.
- The order table has not been placed with these changes, and the full-size
  ``make synth`` of ``lpw_top`` has not been run, so the serializer path from
  ``info_sp_q`` into the core (-1,321.5 ps) and the phase paths of the
  full-size netlist are not measured again.

Core serializer changes
~~~~~~~~~~~~~~~~~~~~~~~

The serializer's second cycle is a loop through the write-back register W1
(``w1_q``), because the op in cycle 2 needs the result of the op just ahead of
it. We shortened that loop and the first cycle in four steps, each measured
on the unplaced netlist of the core alone at the sizes used for its
placement:

.. code-block:: sh

   make synth SYN_DESIGN=lpw_core SYN_PARAMS="NumAccounts 256 InstBuckets 512 PosSets 1024" \
     SYN_CORES=2 SYN_WORK=$PWD/build/syn-<step>

Every step keeps the cycle rules of the core and the verdict at H+12, and
each passed the ten core unit tests and the exposure proof at depth 10.

- Step 1 (commit ``4aecd4d``). The key compares against the op ahead (same
  set, same way, same account) moved from cycle 2 into cycle 1 and are
  registered, one select for the set and one for each state word. Cycle 1
  takes the op's own way out of the set word and registers the high halves of
  its four words, and W1 carries the high halves of the words the op ahead
  wrote, so cycle 2 selects between two 32-bit values instead of indexing a
  forwarded set word. A report frees its way when long and short each equal
  their decrement, so ``position_free_o`` no longer waits for the sums.
- Step 2 (commit ``7ef4263``). The high halves of both delta terms, and of
  both terms and the inverted limit, are summed in cycle 1, so each high-half
  sum and compare in cycle 2 has two operands. The write data in W1 is formed
  as if the op were accepted, and every reader takes it only with the write
  flag, so the accept no longer drives the data. The operands of cycle 1
  follow the account known at the state request, and the late known account
  (which waits for the order table's view) only gates registered flags and the
  firm word. The replace flag no longer selects operands, because a record's
  terms are zero for any other op. The core gives the limits, the lookup and
  the store their own copies of the slot phase.
- Step 3 (commit ``7cfe54c``). The write flag of the op ahead is registered with
  the key compares, in one register for the set and one for each word, so no
  select in cycle 2 fans out over the whole store.
- Step 4 (commit ``83c3d20``). The order checks gate the record's notional in G+8
  with a second replace flag, formed from the kind in G+7, so the flag that
  gates the record's quantity drives half the load.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - Step 1
     - Step 2
     - Step 3
     - Step 4
   * - Store, worst internal (cells)
     - -450.0 (43)
     - -132.1 (39)
     - -130.5 (37)
     - -350.7 (46)
     - -217.2 (42)
   * - Cycle 2 loop into ``w1_q`` (cells)
     - -39.9 (37)
     - +215.7 (30)
     - +244.4 (29)
     - -80.7 (37)
     - -52.4 (35)
   * - ``w1_q`` to ``position_free_o`` (cells)
     - -12.5 (35)
     - +210.6 (29)
     - +280.6 (26)
     - above +299.1
     - +193.0 (28)
   * - ``w1_q`` to ``u_verdict.early_q`` (cells)
     - +38.7 (36)
     - +192.3 (29)
     - -4.3 (37)
     - -231.5 (42)
     - -242.7 (42)
   * - ``w1_q`` to the session buckets (cells)
     - +64.9 (34)
     - +219.6 (29)
     - +69.0 (31)
     - -221.2 (40)
     - -195.1 (40)
   * - ``ord_view_i`` to ``s2_q``, under the 500 ps input delay (cells)
     - -597.1 (37)
     - -278.0 (33)
     - above +417.1
     - -335.5 (31)
     - -376.5 (35)
   * - Failing endpoints in the store
     - 175
     - 113
     - 30
     - 381
     - 542
   * - Cells of the core
     - 176,476
     - 176,673
     - 178,390
     - 177,662
     - 176,998

All figures are slacks in ps at the slow corner. The loop paths start at
``w1_q``, in step 3 at the new select registers in ``s2_q``. Up to step 3 the
worst internal path of the store starts at the order checks' replace flag
(``ser_replace_o``) and ends in ``s2_q``. Of its 37 cells in step 2, 13 are a
chain of synthesis buffers on the flag (about 460 ps). After step 4 that
path is no longer among the worst ten, and the worst internal path starts at
another stage 8 register of the order checks (``p8_d``, -217.2 ps).

Step 2 gave the best figures. Steps 3 and 4 measured worse on the loop into
the verdict and the session buckets, although step 3 only moves an AND gate
across the register and step 4 does not touch the loop. Paths whose logic did
not change at all moved as much between runs (``rpt_effect_i`` into
``s2_q``, +43.1 ps after step 2 and -310.3 ps after step 3), so these
unplaced figures carry a spread of a few hundred picoseconds from synthesis
alone. Step 3 was reverted, and the tree has steps 1, 2 and 4 together with
the core unit changes below. The same command on that RTL gives these
figures.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Cells
   * - worst internal path of the store, stage 8 of the order checks
       (``p8_d``) into ``s2_q``
     - -173.6
     - 39
   * - ``w1_q`` into ``w1_q``
     - -30.4
     - 34
   * - ``w1_q`` into ``position_free_o``
     - +83.8
     - 35
   * - ``w1_q`` into ``u_verdict.early_q``
     - -210.0
     - 41
   * - ``w1_q`` into the session buckets (``sess_tat_o``)
     - -131.4
     - 37
   * - ``ord_view_i`` into ``s2_q``, under the 500 ps input delay
     - -317.4
     - 31
   * - ``rpt_effect_i`` into ``s2_q``, under the 500 ps input delay
     - -226.8
     - 27

The core has 173,545 cells. Failing endpoints are 144 in the store (175
before the changes), 512 in the rate limiter (none before) and 70 in the
verdict (none before), and none in the order checks (147 before). Every
failing loop path starts at one bit of ``w1_q``, the write flag, which now
gates the write data in every reader since step 2 and reaches them through
an unbuffered net in this netlist. One copy of the flag per reader, or a
buffer tree after placement, is what these paths need, and neither was done.

Still to do:

- The core misses before placement on the loop from W1 into the verdict's
  early register (-210.0 ps) and the session buckets (-131.4 ps), into W1
  itself (-30.4 ps), and from stage 8 of the order checks into ``s2_q``
  (-173.6 ps).
- None of the steps was placed, and the placed misses (``w1_q`` into the
  forwarding, -1,980.7 ps, and stage 8 and ``w5_q`` into cycle 1) have not
  been measured again. The held state writes (W2 to W5) still meet in a
  priority select of whole set words in cycle 1.
- The order table's view of G+8 (``ord_view_o``: ``hit``, ``rec.qty`` and
  ``rec.notional_res``) still carries the key compare of stage 9, the stage-9
  report update, the record write of its cycle and the phase select. The core
  side now takes it through one AND gate and one three-operand add into
  ``s2_q``, so the rest of the path from ``info_sp_q`` and ``phase_q`` lies in
  the order table. Synthesis builds that add, like the others here, largely
  as a chain of majority gates (about 30 cells for 35 bits). It meets only
  when these fields come from flops loaded in G+7 with those updates merged
  there.
- The full-size synthesis of ``lpw_top`` was not run again.

Core units outside the serializer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three paths of the core that missed 600 MHz end in the limit banks, the
collar and the notional. We changed the RTL of each without moving any cycle
of the interface specification or of the core notes. The verdict stays at
exactly H+12, the notional and collar results reach the order checks in the
same cycles as before, and the bank copy reads and writes each entry in the
same cycles.

- Notional. The partial products started on the ingress header register
  (``op_o``), which fans out to every unit, after the sign test and the
  inversion of a negative price. The notional now registers the inverted
  price, the quantity and the sign in G+1, and the partial products start in
  G+2. The cycle is won back at the end. Bits 95:64 of the product only
  decide whether it reaches 2^63, so their sum is never formed. Beside the
  add of bits 63:32 we test whether they sum to zero and whether they sum to
  all ones (a + b is zero exactly when a ^ b equals (a | b) << 1, and all
  ones exactly when a ^ b is), and the carry out of that add picks the test.
  The magnitude and its saturation flag still leave in G+6.
- Collar. The band multiply started on the lookup's instrument and reference
  price registers (``inst_o``, ``ref_o``), which also feed the lot check and
  the order checks, after the inversion of a negative price. The collar now
  registers \|ref\|, the fraction and its other inputs in G+4 and multiplies
  in G+5. Its final add forms the high half for both carries beside the low
  half, and the low carry picks the sign, so the result is still registered
  for G+8.
- Limits. The copy register between the banks already held the entry, but
  the write port of each bank chose between it and the host by the bank flag
  (``bank_o``), and the copy read data was selected by the same flag. The
  copy register now also holds a write strobe per bank, set when it is loaded
  from a source bank register of its own, and the write data of a bank takes
  no bank decode at all, because a RAM keeps write data only with a write
  request. The copy read data, the firm limit copy and the host read response
  select by registers of their own. The source bank register is loaded when
  the copy starts and not at the flip, because Yosys merged it with the bank
  flag when both were loaded at the flip.

The tests of each change are the core unit tests, which check every verdict
against the testbench model, including notional saturation at both 64-bit
limits and collars in both modes. A fault planted by hand in a copy of the
tree for each of the three units (the zero test picked by the wrong carry,
the high half of the collar taken without the low carry, the copy written
into the active bank as well) failed ``core_extreme``, ``core_random`` and
``core_commit`` in turn, the last through the new assertion that the copy
writes the shadow bank only.

Figures
^^^^^^^

Every figure is of ``make synth SYN_DESIGN=lpw_core SYN_PARAMS="NumAccounts
256 InstBuckets 512 PosSets 1024" SYN_CORES=2`` (``lpw_timing.rpt``, slow
corner, unplaced netlist), at the sizes of the placed core. The first column
is the tree before these changes (commit ``56152b3``), the second the final
RTL of this work. A path that starts at a port carries the 500 ps input
delay.

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - After (ps)
   * - ``op_i`` (the ingress header register in ``lpw_top``) into the
       notional
     - -453.6, 35 cells, into the partial products (``u_notional/pp_q``)
     - +753.2, 5 cells, into the operand register ``u_notional/price_q``
   * - worst path into the notional launched inside the core
     - +162.1, 30 cells, the add of bits 63:32 (``sum2_q`` into ``mid_q``)
     - +283.2, 27 cells, the partial products (``price_q`` into ``pp_q``)
   * - add of bits 63:32 and the saturation flag
     - +162.1 (above), and +478.1, 25 cells, for the add of bits 95:64
       (``sum3_q`` into ``mag_big_o``)
     - +480.6, 25 cells, add and zero test together (``carry2_q`` into
       ``mag_big_o``)
   * - ``ref_o``, ``inst_o`` into the collar
     - +206.0, 30 cells, into the partial products (``u_collar/pp_q``)
     - +1,369.7, 4 cells, into the collar input register ``fix0_q``
   * - worst path into the collar
     - +206.0 (above)
     - +342.7, 29 cells, the partial products (``frac_q`` into ``pp_q``)
   * - collar final add
     - +535.2, 24 cells, high half (``carry_hi_q`` into ``fail_o``)
     - +472.2, 25 cells, both halves with the carry select (``carry_q`` into
       ``fail_o``)
   * - bank flag into the write data registers of the limit and rate RAMs
     - +1,098.9, 12 cells (``bank_o`` into a rate RAM ``wdata_q``)
     - +1,182.5, 8 cells (``bank_o`` into a rate RAM ``wdata_q``, through the
       write enable of the host write, which synthesis folds into the data
       pin of these flop RAMs)
   * - ``u_order_check`` worst slack and failing endpoints
     - -453.6 and 147
     - +283.2 and 0
   * - ``u_limits`` worst internal slack
     - +1,017.8
     - +1,057.5

The placed miss of the limits came from the bank flag's fanout, which the
unplaced netlist does not show. We counted the endpoints that the flag
reaches with ``find_timing_paths -from`` in OpenSTA on the ``1_synth.odb`` of
the same two runs. This query is not a make target.

.. list-table::
   :header-rows: 1

   * - Register
     - Endpoints before
     - Endpoints after
   * - bank flag (``bank_o``)
     - 2,146, of them 1,024 RAM write data registers
     - 356, of them 128 write data registers of the rate RAMs (write enable
       only)
   * - copy source bank (``copy_src_q``)
     - -
     - 799, of them the same 128
   * - bank of a host read (``host_bank_q``)
     - -
     - 449, none of them write data

The placed figures that named these paths (-678.0 ps from ``bank_o`` into
the other bank's write data and -285.4 ps from ``inst_o`` and ``ref_o`` into
the collar's partial products, both in the placed core after design repair)
and the full-size figure of the notional (-191.8 ps from the ingress
``op_o``) were not measured again. Neither ``make place
SYN_DESIGN=lpw_core`` nor the full-size ``make synth`` was run on this RTL.

What still misses
^^^^^^^^^^^^^^^^^

In the unit synthesis of the final RTL no path of the limits, the lookup,
the collar, the notional, the lot check or the reference price feed misses
setup. The core still fails in the exposure store, -530.6 ps worst and
-421.8 ps internal with 146 failing endpoints, which is not part of this
work. The account mode read (``mode_raddr_i`` to ``mode_rdata_o``) is still
combinational, +195.4 ps under the input and output delays. Its loop through
the control block was estimated about 40 ps over and has not been measured.
Whether the placed paths now meet is open until the core is placed again.

Egress changes
~~~~~~~~~~~~~~

The placed egress of commit ``ba9e1a1`` missed on four groups of paths (see
egress above). We changed the RTL of each so that the cone in front of the
late flops is shorter, with no cycle of the interface specification changed
and the late-abort bound left as it was.

- Late-abort pick. The pick reads the room of each late-abort queue and of
  the release queue from registers (``late_room_q``, ``release_room_q``),
  loaded with the exact level that the next cycle starts with, so the rule
  "has room at the start of *A*" is unchanged and the depth stays 17. The
  AND-OR of the picked descriptor now ends at one register
  (``late_desc_q``). In *A* + 1 that register is the newest entry of the
  release queue and of the port's late-abort queue, offered from the register
  when its FIFO is empty and written into the FIFO at the end of *A* + 1
  unless it is taken then. Only this register drives the FIFO words of the
  nine queues.
- Start queues. Each start queue keeps its oldest entry in a register, so a
  lane's pick starts at flops instead of the ``VoqMsgs``:1 read multiplexer.
  A grant loads the register directly when it is empty or being emptied, so
  the head is still valid in *G* + 2.
- Reject stream. ``lpw_egress_reject`` takes each push into an input register
  and shows the head from a register, so ``rej_tdata_o`` is a 2:1 and a beat
  multiplexer after flops, and beat 0 is still valid in *V* + 1.
- Kill event and verdict. The lane's round robin runs over the ports alone,
  and the barrier, which carries ``kill_event_i``, only gates the cancel
  queue's request at the end, because a cancel that is not first never
  changes which port is first. The reject push, its message and the next
  reject credit are formed for each outcome of the port's verdict, and
  ``verdict_i`` selects last. Its push ends at the reject input register
  instead of the FIFO words.

The unplaced figures below are of ``make synth SYN_DESIGN=lpw_egress
SYN_CORES=2`` before and after the change, under the unit's 500 ps input and
output delays. Path depths are counted in cells on the worst path of each
group, buffers included. The unplaced netlist has no wire, so the placed misses
(mostly wire and buffering on high-fanout nets) show here only as depth.

.. list-table::
   :header-rows: 1

   * - Path (worst of the group)
     - Before (ps, cells)
     - After (ps, cells)
   * - Late-abort queue level through the pick into the late-abort queue
       words (after: late-abort room register into the room register, and
       lane fields into ``late_desc_q``)
     - +578.0, 20
     - +694.5, 17 and +759.4, 17
   * - Into the late-abort queue words (after: from ``grant_port_i`` under
       the input delay)
     - +578.0, 20
     - +407.5, 18
   * - Into the release queue words
     - +651.0, 19
     - +818.3, 7
   * - Start queue read pointer into another port's start queue (after:
       start queue head register)
     - +254.9, 27
     - +372.0, 27
   * - Start queue read pointer into the kill barrier copies
     - +199.5, 29
     - no longer the worst, see internal worst
   * - Internal worst
     - +199.5, 29
     - +240.3, 30 (beat queue level through the pick into a start queue)
   * - Reject FIFO read pointer into ``rej_tdata_o`` (after: head register)
     - +746.2, 9
     - +804.1, 7
   * - ``kill_event_i`` into the start queues
     - +11.5, 24
     - +285.5, 18
   * - ``kill_event_i`` into the barrier copies
     - -22.1, 25
     - +376.7, 17
   * - ``verdict_i`` into the reject FIFOs (after: reject input and level)
     - +513.3, 14
     - +624.9, 12
   * - ``verdict_i`` into the reject credit
     - +450.9, 17
     - +630.2, 12
   * - ``verdict_i`` into the start queues
     - +20.5, 27
     - -117.3, 29
   * - ``verdict_i`` into the barrier copies
     - -30.3, 29
     - -33.5, 28
   * - Grant inputs, worst
     - +416.2, 16 (into the reject credit)
     - +138.2, 14 (``grant_port_i`` into ``pay_ready_o``)

Synthesis gives 236,199 cells (39,183 um2) against 231,330 (38,623 um2)
before. The new registers are the reject head and input registers (128 bits
each a port), the start queue heads, the room registers and
``late_desc_q``, and we did not split the growth by module. The synthesized netlist is buffered to a fanout
of 10, so the fanout of a net shows up as buffer cells in the depths above.
The fanout of the picked descriptor into the nine queues now starts at
``late_desc_q`` with a whole cycle in front of it. Before the change the
unplaced netlist had 8 failing endpoints (-30.3 ps worst, from
``verdict_valid_i`` into the barrier copies). The full report of
``syn/timing.tcl`` was not taken on the new netlist, so its failing count is
not known. The path figures were read with ``find_timing_paths`` on the
netlists of that command, with the depth rule of ``syn/timing.tcl``. No make
target reproduces them.

The changed egress was placed at full size with the same command as the
placed egress above and the limited timing repair of flow setup, in 1 hour 17
minutes and at most 2.4 GB:

.. code-block:: sh

   make place SYN_DESIGN=lpw_egress SYN_CORES=2 GPL_TIMING_DRIVEN=0 \
     GPL_ROUTABILITY_DRIVEN=0 SKIP_REPORT_METRICS=1

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
     - Worst hold (ps)
   * - before the change (commit ``56152b3``)
     - 243,663
     - -846.5
     - -752.2
     - 19,379
     - 15.1
   * - after the change
     - 249,768
     - -795.0
     - -568.4
     - 7,761
     - 15.4

The late-abort pick now meets after placement (the room register into the
descriptor register, +72.2 ps), and so does the reject stream
(``rej_tdata_o`` from the reject head register, +364.5 ps under the output
delay). The worst internal paths now start at the beat queue level of a
lane's request, which gates the lane's pick:

- into the start queue of another port on the same session, through the
  pick and the pop of the picked start queue, -568.4 ps, 32 cells;
- into the kill barrier copies (``before_kill_q``, ``waiting_q``), -379.8
  ps, 32 cells;
- into the lane's own registers (``late_token_o``, ``tdata_o``), -313.7 ps,
  33 cells.

The worst path overall, -795.0 ps, runs from ``verdict_i`` under the 500 ps
input delay into a start queue, the path that the change made longer (see
below). Hold is met at the fast corner on every path. The five worst internal
paths are within 32 cells of one register, so the next step is to take the
pick's requests from registers, which moves the start of a message and is a
change of the lane start rule.

What still misses:

- The verdict releases a held final beat, and the lane starts its next
  message in the same cycle. That path, from ``verdict_i`` through the
  in-flight queue head, the lane's verdict select, the start and the pop of
  the picked start queue, now misses by 117.3 ps before placement under the
  500 ps input delay (29 cells), where it had +20.5 ps. The start queue head
  register put the FIFO push behind the pop. A version that kept the push
  off the pop (commit ``b5d4271``) stopped ``msgpath_egress_backpressure`` on
  its own refill assertion (``StartHeadRefilled_A``, a ``|=>`` property), and
  it was taken out. A trace of that run shows the assertion's antecedent
  never true in the failing queue, so the failure looks like a problem of
  the simulator's ``|=>`` rather than of the design, but the change was not
  verified again. A precomputed lane verdict (the port
  compare against the lane's source as the only term of ``verdict_i``) is
  the next step on this path.
- ``verdict_i`` into the barrier copies is unchanged (-33.5 ps, 28 cells),
  through the same start.
- The worst internal path (+240.3 ps, 30 cells) now starts at a beat queue
  level, the payload head valid of a lane's request.

Report arbiter passing over
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The report arbiter now passes over a report whose key a replace at a strategy
port may take in the next order cycle (interface specification, Report arbiter
and report hold). Each strategy port gives the execution path two replace keys
straight from its registers, and the execution path compares them with the
staged report tokens and the release in the even cycle ahead. The odd-cycle
pick reads one registered mark a candidate, so no compare is added to it. Two
round-robin picks run side by side, over the candidates that are not deferred
and over all of them, and a 2:1 select by the first one's valid joins them.

To keep the pick no deeper than before, the hold window of ``op_i`` is now
formed per candidate. For a report or release that ``op_i`` matches,
``replace_held_o`` reduces to the held flags of that candidate and of the
release, so the session multiplexer of ``replace_held_o`` is no longer on the
pick.

We synthesized both units alone at full size, before (the tree at commit
``56152b3``) and after, with the commands below. The figures are of the
unplaced netlist at the slow corner, under the SDC's 500 ps input and output
delays.

.. code-block:: sh

   make synth SYN_DESIGN=lpw_exec_path SYN_CORES=2 SYN_WORK=$PWD/build/syn
   make synth SYN_DESIGN=lpw_ingress SYN_CORES=2 SYN_WORK=$PWD/build/syn

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup (ps)
     - Internal (ps)
     - Worst port path (ps)
     - Port path from registers (ps)
   * - ``lpw_exec_path`` before
     - 17,609
     - -98.4
     - +311.9
     - -566.8
     - -138.4
   * - ``lpw_exec_path`` after
     - 26,429
     - -78.6
     - +305.3
     - -582.5
     - -140.9
   * - ``lpw_ingress`` before
     - 40,553
     - +134.1
     - +432.0
     - -62.1
     - +288.6
   * - ``lpw_ingress`` after
     - 40,951
     - +108.1
     - +416.6
     - -62.1
     - +288.6

In the execution path the report grant paths between registers keep their
slack (``lookup_q`` +330.0 to +332.3 ps, ``rpt_o`` +345.5 to +344.9 ps, the
staging state +368.1 to +351.4 ps). The worst internal path is still the
bucket hash of beat 0 (+305.3 ps), which did not change. The new paths are
short: the replace compares into ``marked_q`` have +413.9 ps or more from the
ingress inputs, and the pass counts +478.5 ps between registers. The worst
setup path, from ``op_i`` to the lookup register, gained 19.8 ps from the per
candidate window. It still fails only by the input delay, since ``op_i`` comes
from the op register of the ingress.

Two port paths got worse. ``release_i`` to ``rpt_lookup_bucket_o`` went from
-540.0 to -582.5 ps, because the window of ``op_i`` now meets the release's
held flag before the pick, and ``op_i`` to ``replace_held_o`` from +68.2 to
+11.0 ps under the larger load on ``op_i``. Both ends of the first path are
registers in ``lpw_top`` (the release queue head in egress and the order
table's index address registers), and this path was already the worst port
path before the change. The execution path grew by 8,820 cells, most of them
the sixteen key compares a report port and the release compares.

The ingress grew by 398 cells. Its new outputs leave registers through at most
6 cells (+794.8 ps under the 500 ps output delay). The worst path inside a port
block, from ``rej_credit_ok_i`` through the header arbiter into a port's
staging registers, went from +134.1 to +108.1 ps, and the worst path between
registers, the instrument hash into ``inst_term_q``, from +432.0 to +416.6 ps.
The change adds no logic to either path. We take the difference as a result of
other synthesis choices and did not look further. The hold figures of both
units are unchanged (-5.8 ps on the ports under the SDC's minimum delays,
+30.8 ps and +38.1 ps inside).

Revision: oldest ungranted replace, held candidates
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A port now gives a replace key only for its oldest header that is not granted
at the end of the cycle, so the port's grant from the header arbiter is the
last term of both key valids, and a held report or release is not marked. The
grant now reaches the execution path's marks through the ingress outputs, which
is a new path between the two units. We synthesized both units again with the
commands above and ``SYN_WORK=$PWD/build/syn2`` (tree at commit ``4acb350``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup (ps)
     - Internal (ps)
     - Worst port path (ps)
     - Port path from registers (ps)
   * - ``lpw_exec_path``
     - 25,879
     - -111.3
     - +260.4
     - -628.0
     - -186.8
   * - ``lpw_ingress``
     - 40,393
     - +67.6
     - +380.0
     - -296.7
     - +60.9

The new path runs from the header arbiter's pointer to ``replace_valid_o``,
which it reaches at 1,105.3 ps (+60.9 ps under the 500 ps output delay). In
the execution path ``replace_valid_i`` reaches ``marked_q`` 426.7 ps after the
input (+705.3 ps under the 500 ps input delay, taken with a ``report_checks``
from those inputs on the same netlist). Added up, the path from register to
register arrives near 1,532 ps against 1,632 ps required, so it meets by about
100 ps before placement and wires. It must be checked in the placed top level.
The worst port path of the ingress, ``rej_credit_ok_i`` to ``replace_valid_o``
(-296.7 ps), is the same path under the 500 ps input delay, and
``rej_credit_ok_i`` comes from a register in egress.

The other changes against the first version are outside the logic we touched.
The worst setup paths of the execution path (``release_i`` to ``lookup_q``,
-111.3 ps) and its worst port path (``release_i`` to ``rpt_lookup_bucket_o``,
-628.0 ps) start at input ports under the 500 ps input delay, as before. The
bucket hash of beat 0 (+260.4 ps) and the instrument hash in the ports
(+380.0 ps) did not change in the RTL. We take these differences as other
synthesis choices and did not look further. The hold figures are unchanged
(-5.8 ps on the ports of both units, +30.8 ps and +38.1 ps inside).

Misses
------

- 600 MHz is not shown for the whole block.
- The order table at 8,192 records failed by up to 2,323.9 ps on internal
  paths after detailed placement, on the hit select into the record group
  registers and the fanout of the stage 10 write, both mostly wire. With the
  order table changes every internal path meets before placement, but the
  changed order table was not placed, and its timing repair never ran.
- The core at reduced sizes fails by up to 1,397.6 ps on internal paths after
  the limited timing repair, on the replace flag into the serializer and the
  forwarding of the serializer's write-back register, and misses before
  placement as well.
- The egress at full size fails by up to 568.4 ps on internal paths after the
  limited timing repair, from the beat queue level of a lane's request through
  the lane's pick into the start queues, the kill barrier copies and the
  lane's registers (752.2 ps before the egress changes, on the late-abort
  pick, which now meets).
- The core with the serializer changes was not placed. Its unplaced netlist
  misses by up to 317.4 ps (``ord_view_i`` into serializer cycle 1 under the
  input delay) and by 210.0 ps inside (the write-back register's write flag
  into the verdict's early register).
- Timing repair after placement works on the worst 1% of failing endpoints
  only, so the failing endpoint counts after it are not the least the resizer
  can reach.
- The full-size synthesis was not run on the tree with these changes. On the
  retimed tree before them it failed before placement in the
  core (-1,321.5 ps, 60 cells from the order table's serializer-stage info into
  the exposure store's second serializer stage) and in the order table
  (-183.2 ps, from the slot phase into the report calculation). The grant path
  into the egress kill-barrier counters, 825.2 ps short on the earlier tree, no
  longer appears, and the egress meets setup there (+184.6 ps). The payload
  ready into the strategy ports still carries logic on both sides (see signals
  between units).
- Cross-unit paths are otherwise timed only by the input and output delays of
  each unit run alone. The walker view read, from the order table's macros
  into the walker's check, arrived at ``walker_entry_o`` 5,579 ps after the
  clock in the shelf floorplan of the earlier RTL, far beyond the 500 ps
  assumed.
- Hold is checked before clock tree synthesis only.
