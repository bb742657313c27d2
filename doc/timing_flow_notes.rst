Flow and constraints
--------------------

Unit constraints
~~~~~~~~~~~~~~~~

A unit of ``lpw_top`` run alone (``SYN_DESIGN=<unit>``) takes every port delay
from ``syn/unit_budgets.tcl``, which ``syn/constraints.sdc`` reads. The file
holds the table of signals between units, signal by signal, with the sending
and receiving ports of each. From a budget of *s* ps to send, *w* ps of wire
and *r* ps to receive, the sender's output gets a maximum output delay of
*w* + *r* and each receiver's input a maximum input delay of *s* + *w*. Where
several signals meet on one port (the event inputs of the control block, the
table responses), the strictest delay is kept, bit by bit where the bits come
from different units. Any other design, ``lpw_top`` included, keeps the flat
500 ps of the block SDC.

.. list-table::
   :header-rows: 1

   * - Kind of port
     - Max delay (ps)
     - Min delay (ps)
   * - Input from a flop of another unit
     - 450 (150 to leave the sender, 300 of wire)
     - 35
   * - Output that a flop drives
     - 1,516
     - 15
   * - Input of a budgeted signal
     - *s* + *w*
     - 35
   * - Output of a budgeted signal
     - *w* + *r*
     - 15
   * - Port of ``lpw_top`` reached through the unit
     - 500
     - 50 (input), -50 (output)

The figures for flops are ours, because the table gives no shares for them.
150 ps covers the launching unit's clock tree and the clock-to-output of a
``DFFHQNx1`` at the slow corner, and 300 ps is the wire that most budgets of
the table use. For hold, a flop launches no earlier than 35 ps after its clock
at the fast corner and a capturing flop needs up to 15 ps there, so a minimum
output delay of 15 ps assumes no logic at the receiver.

- Every delay counts from the clock at one flop of the unit
  (``-reference_pin``). Before clock tree synthesis that is the ideal clock.
  Afterwards a port sees the same insertion delay as the flops, because at the
  top the neighbours hang off one balanced tree. Without it every input needed
  hold buffers for the whole insertion delay, and the audit block stopped in
  clock tree synthesis with ``RSZ-0060`` (buffer limit) on the audit FIFO's
  write data.
- The payload ready loop is split as the table gives it: the egress sees the
  payload fields at 550 ps and ``pay_ready_o`` must leave it by 1,116 ps, and
  the ingress sees ``pay_ready_i`` at 1,050 ps.
- The control block's write decode starts at the AXI4-Lite pins (500 ps), so
  its outputs toward the core leave by 900 ps.
- The kill OR in ``lpw_top`` has 100 ps from the clock, so the control
  block's kill registers leave by 100 ps.

Ports that the table does not list are named in the file, each with its delay
and reason:

.. list-table::
   :header-rows: 1

   * - Port
     - Sender to receiver
     - Budget (send, wire, receive, ps)
     - Reason
   * - ``rst_ni``
     - ``lpw_top`` to every unit
     - flop
     - the reset synchronizer's last flop
   * - ``pre_valid_o``, ``pre_o``
     - ingress to order table and core
     - 500, 300, 866
     - the grant and the select of the granted port's staged fields, taken at
       the budget of ``grant_o``
   * - ``replace_valid_o``, ``replace_session_o``, ``replace_token_o``
     - ingress to execution path
     - 500, 300, 866
     - depend on the port's grant in the same cycle
   * - ``rpt_lookup_valid_o``, ``rpt_lookup_bucket_o``
     - execution path to order table
     - 1,150, 300, 216
     - enter the same lookup start register as the walker view address
   * - ``rpt_replay_o``
     - execution path to order table
     - 900, 300, 466
     - the token compare of ``replace_held_o``
   * - ``rpt_state_valid_o``, ``rpt_state_account_o``, ``rpt_state_pos_set_o``,
       ``rpt_state_pos_way_o``
     - order table to core
     - flop
     - registered in the order table
   * - ``cfg_next_o``
     - session configuration to ingress
     - 800, 300, 566
     - waits for ``commit_busy_o`` of the core (500 ps) and selects the shadow
       entry after it
   * - ``tbl_rsp_valid_o``, ``tbl_rsp_o``
     - session configuration to control
     - flop
     - registered in the session configuration

A unit port that the file does not cover stops the run in synthesis with the
names of the uncovered ports, and so does an entry that names a port the unit
does not have.

Synthesis
~~~~~~~~~

``make synth`` ends with ``syn/macro_groups --netlist`` on the synthesized
netlist. It takes the tiles whose address pins share one signal as one group,
so a lost ``keep`` on the group registers shows up as one group of every tile,
and it fails the run when a group has more than 64 tiles. On a pipelined
``lpw_ram_1r1w`` of 4,096 x 64 bits in four groups (``make synth
SYN_DESIGN=lpw_ram_1r1w SYN_PARAMS="Depth 4096 Width 64 Pipelined 1
MacroGroups 4"``) it counts 32 tiles in four groups of eight. The whole block
at full size was not synthesized again, so the record RAM's 66 tiles have not
been seen through this check.

Layout
~~~~~~

``make pnr`` runs the stock flow through floorplan, placement, clock tree
synthesis (the integrated clock gates of the payload queues are cells of the
tree), global routing, detailed routing, fill and the flow's final report,
with the same config and SDC as ``make synth`` and ``make place``. The final
report extracts the routed parasitics with OpenRCX and the platform's
``rcx_patterns.rules``. ``syn/timing.tcl`` then times the routed design with
those parasitics and the propagated clock (``lpw_route_timing.rpt``), and
``syn/pnr_report`` prints from the flow's reports the worst setup slack at the
slow corner, the worst hold slack at the fast corner, the router's DRC count,
the antenna count after detailed routing, cell area, macro count and clock
skew. It fails when a report or section is missing or cannot be parsed, and
``make pnr`` fails when any of setup, hold, DRC or antenna misses. The GDS
merge is not run.

Routed units
------------

Every routed run below is ``make pnr SYN_DESIGN=<unit> SYN_CORES=2
SKIP_REPORT_METRICS=1`` on a copy of the tree outside the repository, at full
size and under the unit constraints above. ``SKIP_REPORT_METRICS=1`` skips only
the flow's own metrics reports. The figures are those of ``syn/pnr_report``
and of ``lpw_route_timing.rpt``: setup at the slow corner and hold at the fast
corner on the extracted parasitics with the propagated clock. Cells exclude
fillers and include tap cells, tie cells and buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Worst setup (ps)
     - Internal (ps)
     - Failing endpoints
     - Worst hold (ps)
     - DRC
     - Antenna
     - Clock skew, setup / hold (ps)
     - Run time
   * - ``lpw_audit``
     - ``6375e44``, reports of ``dc4e4e3``
     - 4,178
     - -472.0
     - -98.5
     - 1
     - 7.9
     - 0
     - 0
     - 23.7 / -33.0
     - 48 min

The audit block meets everything but one output. ``fail_closed_o`` compares
the FIFO level with ``high_water_i``, which is a control register that arrives
at 450 ps, and the budget gives the whole path from the clock 400 ps. Routed,
the path from ``high_water_i[0]`` ends 472.0 ps late, and from the audit's own
``level_q[0]`` 98.5 ps late (642.0 ps arrival against 400 ps plus the clock
insertion). The table counts the control register into the audit's send
share, which cannot hold a wire of 300 ps, so the compare must move behind a
register in the audit block or the pair must get its own budget.

Units not routed to the end
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lpw_exec_path`` and ``lpw_ingress`` were still in detailed routing when
these notes were written, and ``lpw_ctrl`` and ``lpw_walker`` had not
started. The detailed routing of the execution path was stopped once by the
kernel for lack of memory and resumed from global routing. After clock tree
synthesis and its timing repair, with the propagated clock and parasitics
estimated from the placement, both units miss at the slow corner (hold is met
at the fast corner, worst 23.2 and 15.7 ps):

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing endpoints
     - Slack (ps)
     - Start
     - End
   * - ``lpw_exec_path``
     - 384
     - -623.7
     - ``release_i[4]``
     - ``rpt_lookup_bucket_o[11]``
   * -
     -
     - -582.0
     - ``release_i[4]``
     - ``rpt_o[353]`` register
   * -
     -
     - -540.6
     - ``op_i[78]``
     - ``rpt_replay_o``
   * -
     -
     - -514.8
     - ``op_i[78]``
     - ``replace_held_o``
   * -
     -
     - -382.2
     - ``op_i[78]``
     - ``release_ready_o``
   * - ``lpw_ingress``
     - 3,091
     - -850.5
     - ``rej_credit_ok_i[6]``
     - ``replace_valid_o[4]``
   * -
     -
     - -843.8
     - ``rej_credit_ok_i[6]``
     - ``pre_o[43]``
   * -
     -
     - -686.2
     - ``rej_credit_ok_i[0]``
     - ``grant_o``
   * -
     -
     - -137.3
     - ``rej_credit_ok_i[0]``
     - ``op_o[123]`` register
   * -
     -
     - -96.4
     - ``pay_ready_i[3]``
     - ``strat_tready_o[3]``

- The execution path forms the token index hash of a release from the egress
  in the cycle it arrives (450 ps), and its hold compares on ``op_i`` feed
  ``rpt_replay_o``, ``replace_held_o`` and ``release_ready_o`` in the same
  cycle. The hash wants a register after the release queue head, or the
  bucket carried with the release.
- In the ingress the arbiter starts from the reject credit (a flop of the
  egress, 450 ps) and its grant leaves 686 ps after the budget of
  ``grant_o`` (500 ps to send). The staged fields of the granted port follow
  it by another 160 ps. Even as signals captured in a flop at the receivers
  (300 ps of wire and 30 ps of setup), ``pre_o`` and ``replace_valid_o``
  would still miss by 8 and 15 ps.
- ``strat_tready_o`` is a port of ``lpw_top`` (500 ps) and depends on
  ``pay_ready_i``, which the payload ready loop delivers at 1,050 ps. The two
  figures leave 116 ps for the ready's own logic, and it misses by 96 ps, so
  the loop's budget and the block port delay do not fit together.

Gate-level reset test
---------------------

``make gls`` synthesizes a small ``lpw_top`` (4 accounts, 4 instrument
buckets, 8 position sets, 8 index buckets, 128 records) with the flow's
synthesis step and the RAM wrappers built as flops, because the macro build
does not elaborate at these sizes. The netlist has 1,064,789 cells, and Icarus
compiles it in about 3 minutes with 7.7 GB and runs it in about 10 minutes.
The testbench (``dv/gls/lpw_gls_tb.sv``) starts every flop and RAM bit at X,
applies reset for 10 cycles, waits out the init sweep, configures two
accounts, two sessions and one instrument over AXI4-Lite, and sends two new
orders that are accepted, one over the quantity limit that is rejected and
aborted on its session, a cancel, a fill, a cancel acknowledgement and three
readbacks. Every transfer on the session, reject, audit and register ports is
logged with its cycle, and the log must equal the log of the RTL run of the
same testbench in Verilator.

- The 225 transfers of the netlist run equal those of the RTL run, cycle for
  cycle (28 session beats with one abort, 2 reject beats, 10 audit beats and
  66 register reads).
- Some output of the netlist is X in 882 of the 1,209 cycles after reset,
  from the first cycle after reset ends until the first audit record, so the
  test fails. A run stopped in cycle 192 showed ``aud_tdata_o`` and
  ``aud_tlast_o`` as the only X outputs while ``aud_tvalid_o`` was low. The
  audit block takes ``aud_tlast_o`` from the FIFO head entry, whose storage is
  not reset, so the last flag must be qualified with the valid or the head
  entry must be cleared. Every other output, ``aud_tvalid_o`` included, was
  known in that cycle.
- The top-level tests' sizes (128 index buckets, 1,024 records) were not run,
  because synthesis of their flop tables had not ended after 50 minutes.
