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
   * - ``lpw_order_table`` (256 buckets per sub-table, 8,192 records, earlier
       RTL and floorplan)
     - 176,371
     - 560
     - -2,473.2
     - -2,473.2
     - 8,862
     - 11.7
   * - ``lpw_order_table`` (the same sizes, final RTL, macro shelves)
     - 347,972
     - 560
     - -4,412.9
     - -4,353.8
     - 11,519
     - 30.9
   * - ``lpw_order_table`` (the same, after timing repair)
     - 347,648
     - 560
     - -4,317.6
     - -4,220.2
     - 11,669
     - 7.6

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

The first two order table rows did not reach timing repair. The small build ran with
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

The final RTL, placed with the macro shelves (last row of the table), gives
these figures for the same paths.

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - Final RTL (ps)
   * - Index hit into the record read address (worst path into a record
       macro's read address, from the stage 3 read enable through the readback
       address select)
     - -2,473.2
     - -1,354.1
   * - Index data into the stage view, now the stage 3 view from the
       registered compares
     - -870.1
     - -279.5
   * - Index data and the stage 2 key into the registered compares
     - (part of the first path)
     - -1,371.8
   * - Stage 10 write into ``ord_struct_reason_o``, ``ord_pos_set_o``,
       ``ord_account_o`` (500 ps output delay)
     - -1,044.8
     - -1,672.5, -396.9, -356.7
   * - Walker view row select into the readback, now into its register
     - -981.7 (output port)
     - -4,353.8
   * - Report op into the index read enables and address (500 ps input delay)
     - -1,334.7
     - -927.6 (enable), -1,172.3 (address)

The worst paths of the final RTL are now the read data of macros across the
wider die: the walker view row and bank select into the readback register and
into ``walker_entry_o`` (-4,353.8 ps and -4,412.9 ps), the free list RAM into
its head register (-3,438.8 ps) and the record RAM into its row register
(-2,521.7 ps). The stage 10 write register fans out to every stage's
forwarding compare and reaches -1,808.6 ps at the walker view write address.
The placement was not timing driven, so cells of these paths are not placed
near their macros. After timing repair the same paths are at -4,220.2 ps (walker view into the
readback register), -3,446.3 ps (free list), -2,523.8 ps (record RAM row
register) and -1,378.8 ps (index hit into a record macro's read address).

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
shelves keep every move short, and so should hold at the larger sizes. The
8,192-record build of the final RTL passed detailed placement with them.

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
     - at the time, the egress reject credit (an add and a compare after its
       registers) at the input, and the egress grant logic at the outputs
     - gone: the credit is now an egress flop and the outputs toward the
       egress are ingress flops (not placed again)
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

Every other unit meets setup on every path before placement. Hold was not
reported when this note was written (see the known issues of the README).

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

``make place SYN_DESIGN=lpw_egress SYN_CORES=2`` was started on the earlier netlist.
Floorplan passed after 25 minutes, its timing repair ending at -15.1 ns on the
unbuffered reset of the lane state, and global placement took 41 minutes with
-499.8 ps estimated by its last timing-driven pass. The run had not reached
detailed placement when these notes were written, so the egress has no placed
figures.

``make place SYN_DESIGN=lpw_egress SYN_CORES=3`` was started again on the
netlist with ``lpw_fifo_gated`` queues. Floorplan passed after 17 minutes,
with a core of 117,469 um2 at 40% utilization and 7,158 tie cells, and its
timing repair ended at -17.2 ns on the unbuffered reset of the lane state, as
before. Global placement took 28 minutes, with -499.8 ps estimated by its last
timing-driven pass, and the resizer's design repair then inserted 74 buffers
in 46 nets with slew violations. The run was still writing the design repair
metrics when these notes were written, before detailed placement and timing
repair, so the egress still has no placed timing figures.

``make place SYN_DESIGN=lpw_egress SYN_CORES=2`` was started a third time on
the final tree (237,481 cells). Floorplan took 6 minutes with a core of
98,467 um2 at 40% utilization, and global placement took 27 minutes, with
-499.8 ps estimated by its last timing-driven pass, the same figure as in the
two runs before. Design repair then finished, and the run was in detailed
placement when these notes were written, so the final egress has no placed
figures either.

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

- ``ord_struct_reason_o``, ``ord_account_o`` and ``ord_pos_set_o`` (order
  table to core) miss the 500 ps output delay by 1,672.5, 356.7 and 396.9 ps
  in the order table placed at 8,192 records, so they leave about 2,840, 1,520
  and 1,560 ps after the clock against budgets of 1,000, 650 and 1,000 ps.
  ``ord_hit_o`` comes from the same stage 4 forwarding as ``ord_account_o``.
- ``walker_entry_o`` (order table to walker) arrives 5,579 ps after the clock
  in the shelf floorplan, against 700 ps.
- ``ord_view_o`` (order table to core) is estimated at 860 ps to send and
  1,830 ps to receive, about 1,300 ps over. It has not been measured.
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

Misses
------

- 600 MHz is not shown for the whole block.
- The order table at 8,192 records fails by up to 4,220.2 ps on internal paths
  after timing repair. After two attempts the index hit into the record read
  address is at -1,354.1 ps before timing repair and -1,378.8 ps after it (from
  -2,473.2 ps). The worst paths are macro
  read data across the die (walker view, free list and record RAM row selects)
  and the fanout of the stage 10 write.
- The core at full size fails by up to 4,609.9 ps after design repair, mostly on
  macro read data across the die, and timing repair was not run on it.
- The header arbiter's grant ran into the egress kill-barrier counters and
  start queues in the same cycle, 825.2 ps short in the unplaced full-size
  netlist. The grant, the walker's kill event and the reject credit now cross
  through registers, but neither the full-size synthesis nor the egress was
  run again, so no figure shows the repair. The audit space now crosses
  through a register as well. The payload ready into the strategy ports still
  carries logic on both sides (see signals between units).
- The egress has no placed figures, and the full-size netlist is of the tree
  before the 8-beat payload queues and the order-table stages.
- The egress alone, synthesized with the registered grant, misses by 70.5 ps
  before placement on the beat 0 pop of an idle lane into the payload buffer's
  message count (see egress).
- Cross-unit paths are otherwise timed only by the input and output delays of
  each unit run alone. The walker view read, from the order table's macros
  into the walker's check, arrives at ``walker_entry_o`` 5,579 ps after the
  clock in the shelf floorplan, far beyond the 500 ps assumed.
- Hold is checked before clock tree synthesis only.
