Order table and execution path
==============================

The order table keeps every order of the gate that is live or closed. It is one
pipeline of ten stages that takes an order op in even cycles and a report op in
odd cycles, so stage *s* always holds the op granted *s* cycles ago and every op is older than
the ops below it. Each op looks up its key (session, token) in the token index,
reads its record, decides, and writes record, index slot and walker entry in its
own stage 10. Orders write in even cycles and reports in odd cycles, which gives
every RAM exactly one write port user per cycle.

The execution path stages 32-byte reports from the eight session ports, checks
their framing and grants one of them in every odd cycle. It also holds a report
while a replace of the same key is in flight, which is the only stall of the
core.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lpw_order_table``
     - op decode, stage registers, index hit select, forwarding, early order views
   * - ``lpw_otab_report``
     - report decision in stages 5 and 6, free guess, exact free in stage 8
   * - ``lpw_otab_decide``
     - order decision in stage 8, write formation in stage 9, the stage 10 write
   * - ``lpw_token_index``
     - two sub-tables of ``IdxBuckets`` buckets, one 1R1W RAM per slot (16 RAMs)
   * - ``lpw_record_store``
     - record RAM (``NumRecords`` words), walker view in eight banks, walker bits in two copies, readback
   * - ``lpw_free_list``
     - count of never-used pointers and a FIFO of freed pointers in a 1R1W RAM
   * - ``lpw_exec_path``
     - input registers, staging, framing checks, report hold, arbiter

The types and the forwarding functions that the three modules share are in the
package ``lpw_otab_pkg``.

The record RAM is read with two cycles of latency (``ReadStage`` of
``lpw_ram_1r1w``). At full size it is tiled from 256 rows of
``fakeregfile_128x64`` macros, and the row multiplexer after the macro access
takes most of a cycle, so it ends in a register. The index is read in stage 1.
Its slot compares are registered in stage 2, and the hit pointer is selected
from those registers in stage 3 and drives the record read, so the record
arrives in stage 5. Compare, select and the buffer tree to every record macro
took about two and a half clock periods when they shared one cycle. The record RAM
also takes one read address and enable per group of 1,024 records (at most 16
groups). Stage 2 registers the slot compares once per group, masked by the
group of the slot's pointer, so each group's address is selected from its own
registers and drives only the macros of that group.

The core needs the account of a cancel or replace in stage 4, before the
record arrives. An index slot therefore holds a valid bit, the key, the record
pointer and the record's account, which is written once, when the order is
inserted. Because each slot has its own RAM, an insert or delete writes one
slot without reading the bucket. The position set and way follow from the
record in stage 5. A report decides in stages 5 and 6. The core reads the state
of its account and position in R+6 and takes the amounts in R+7, in serializer
cycle 1, so the record part of the effect leaves in R+6 and the amounts a cycle
later.

The walker view has one entry per record (live, order bit, session, account,
token) in eight banks of ``NumRecords / 8`` words, so the init sweep clears it
in 4,096 cycles at full size. The record RAM is not swept. It is only read
through an index hit, and a record whose walker entry is not live reads back as
zero.

Walker view and cancel pending
------------------------------

The walker sets cancel pending bits at up to one a cycle while cancel acks close
orders at full report rate, so its writes cannot share the record write port. We
keep the cancel pending bit of a record as the XOR of two bits:

* The order bit is stored in the record and in the walker entry, and every record
  write stores its cancel pending XOR the walker bit it was formed with.
* The walker bit lives in two copies of ``NumRecords / 8`` words of eight bits, one
  read with the record and one read by the walker. Only the walker writes them,
  and a set flips the bit of its pointer.

A record read returns the XOR as ``cancel_pending`` and the walker bit beside it,
and every view in the pipeline carries both. A walker set is forwarded like a
record write that lands after the record write of the same cycle. It sets
``cancel_pending`` and takes the new walker bit in every view whose pointer it
names, and stage 5 applies the sets of the read cycle and of the row stage, which
the RAM misses. A
freed pointer keeps its walker bit in the free list, and the next order that
takes it stores that bit as its order bit, so a new order starts with no cancel
pending without a read of the walker bits.

The walker sees every record write as it lands (``walker_write_o``) and the keys
of the ops in stages 8 and 9 (``walker_key_o``). Those ops are decided without a
set that lands later, so the walker leaves such a key to another pass. A report
that clears the cancel pending of a live order raises ``cancel_cleared`` with its
write.

Ports
-----

``lpw_order_table`` (parameters ``IdxBuckets``, ``NumRecords``):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Cycle
     - Meaning
   * - ``init_i``, ``init_addr_i``, ``phase_i``
     - in
     -
     - sweep and phase from the top
   * - ``op_valid_i``, ``op_i``
     - in
     - G+1
     - order op
   * - ``replace_held_i``
     - in
     - G+1
     - the replace in ``op_i`` names a key whose report is held
   * - ``rpt_valid_i``, ``rpt_i``
     - in
     - R+1
     - report or release op
   * - ``ord_cfg_ok_i``
     - in
     - G+4
     - the order passed the session configuration check of the core
   * - ``ord_hit_o``, ``ord_account_o``
     - out
     - G+4
     - early hit and record account
   * - ``ord_pos_set_o``, ``ord_pos_way_o``
     - out
     - G+5
     - record position
   * - ``ord_view_o``
     - out
     - G+6
     - record view with older ops forwarded
   * - ``ord_struct_reason_o``
     - out
     - G+8
     - lowest table reason, ``RSN_ACCEPT`` if none
   * - ``ord_commit_valid_i``, ``ord_commit_i``
     - in
     - G+9
     - accept, account, position and reservation from the core
   * - ``rpt_effect_valid_o``, ``rpt_effect_o``
     - out
     - R+6
     - record of the report (live, unexpected, account, position, side)
   * - ``rpt_amount_o``
     - out
     - R+7
     - exposure change of the same report (ends, over-fill, decrements)
   * - ``tbl_req_valid_i``, ``tbl_req_i``, ``tbl_rsp_valid_o``, ``tbl_rsp_o``
     - both
     -
     - ``TBL_RECORD`` readback
   * - ``live_count_o``, ``free_count_o``
     - out
     -
     - records in use (live or closed) and free pointers, registered
   * - ``events_o``
     - out
     -
     - one-cycle pulses, see Events

``lpw_exec_path``:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``rpt_tvalid_i``, ``rpt_tready_o``, ``rpt_tdata_i``, ``rpt_tlast_i``
     - AXIS slave x8
     - session report streams, port *p* carries session *p*
   * - ``op_valid_i``, ``op_i``
     - in
     - order op in G+1, for the hold window
   * - ``release_valid_i``, ``release_i``, ``release_ready_o``
     - in, in, out
     - late-abort release, taken when ``release_ready_o`` is high
   * - ``rpt_valid_o``, ``rpt_o``
     - out
     - report or release op in R+1
   * - ``replace_held_o``
     - out
     - combinational, in G+1, for ``op_i``
   * - ``events_o``
     - out
     - one-cycle pulses, registered

Pipeline
--------

Stage numbers count from the grant (G for an order, R for a report).

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - decode, token hash, index read of both buckets
   * - 2
     - key compare of the 16 slots, registered
   * - 3
     - hit select, record read at the hit pointer
   * - 4
     - record RAM row multiplexer (registered in the RAM wrapper). Order:
       ``ord_hit_o``, ``ord_account_o``
   * - 5
     - record data. Order: ``ord_pos_set_o``. Report: leaves, fill sum, settle
       terms, low halves of the two reservation differences, whether it is
       live and expected
   * - 6
     - order: ``ord_view_o``. Report: ``rpt_effect_o``, high halves of the
       reservation differences, over-fill, new filled quantity, close,
       decrements, free guess
   * - 7
     - report: ``rpt_amount_o``
   * - 8
     - order: structural reason, insert bucket and slot. Report: free, with the
       verdict of the order of its own slot
   * - 9
     - write formation (order from ``ord_commit_i``)
   * - 10
     - record, walker, index and free-list writes

Every stage register holds the op's own copy of its record. In every cycle the
write of stage 10 is compared by key with each op in stages 1 to 9, and a match
replaces that copy (pointer, index location and record). A freed record keeps
its key with state ``REC_FREE``, so an op sees the free and a later reuse of the
pointer by another key leaves it alone. A decision then adds the ops that are
older but have not written yet:

* the write of stage 10 in the same cycle,
* the decided effect of every older report still in the pipeline.

The report decision in stage 5 leaves out the write of the same cycle. It is
the write of the order granted at R-5, which the visibility rules below keep
out of the decision, as they keep out the orders of R-3 and R-1.

A report also notes any free of its key that is forwarded after its stage 5, so
that at stage 8 it does not take a new order of the same key for the record it
decided on.

Visibility rules
----------------

The table behaves as if every op ran whole in serialization order (order of slot
*k*, report of slot *k*, order of slot *k+1*) with two exceptions that the
reference model applies:

* A report granted in R does not see new orders granted in R-1, R-3 or R-5.
  Their accepts are not known when the report decides. A report for a key that
  only such an order makes live is counted as an unknown token and changes
  nothing. A legitimate report cannot arrive this early, because the order's
  final beat is held until its verdict.
* The ``unexpected`` flag of an exchange reject of a cancel in ``rpt_effect_o``
  takes a cancel of the key granted in R-1 or R-3 as accepted. The
  ``EVT_UNEXPECTED`` count and the pending bit written back use the exact
  verdict, decided in stage 8.

Replaces never race a report of their own key, because of the report hold. All
other hazards are forwarded. Note that the early outputs do not see the order
granted at G-2:

* ``ord_hit_o`` and ``ord_account_o`` at G+4 also leave out the report of G-1.
  A new order of the same key granted at G-2 or G-4 shows as a hit with account 0.
* ``ord_view_o`` at G+6 shows a new order of the same key granted at G-2 as live,
  with its header fields and zero account, position and reservation. Its pending
  bits do not include a cancel or replace granted at G-2.
* A new order that failed the session configuration check (``ord_cfg_ok_i`` low
  in its G+4) is never shown by the early outputs, because the core rejects it
  and does not count it for the unsettled account. Shown as live, it would stand
  in for an older record of the key that a report frees between G+4 and G+6,
  and a cancel or replace that took that record's account and position at G+4
  and G+5 would see another record at G+6.
* Whether the report of G-1 (for ``ord_hit_o``, G-3) frees the record is not
  known before G+8, because it depends on the verdict of a cancel of the key
  granted just ahead of that report. The early outputs take every such cancel
  that is still undecided as accepted, so they show the record as closed where
  the report in fact frees it. ``ord_struct_reason_o`` is exact.
* A walker set can land on the record of a closing report in its stages 6 to 8,
  because the walker leaves alone only the keys in stages 8 and 9. The report
  guesses its free in stage 6 from the cancel pending bit it saw in stage 5. A
  set lands two cycles after its walker-view read, so in stage 6 the report
  drops the guess when the set landing then, or the walker-view read of that
  cycle or the cycle before, names the record's pointer. The report two slots behind and the early outputs then
  see the record closed, and the free decided at R+8 settles it.

Order checks
------------

``ord_struct_reason_o`` is the first of these that applies:

.. list-table::
   :header-rows: 1

   * - Op
     - Checks in priority order
   * - new
     - ``DUP_TOKEN`` (key live or closed), ``INDEX_FULL`` (both buckets hold eight),
       ``RECORDS_FULL``
   * - cancel
     - ``UNKNOWN_TOKEN``, ``NOT_OWNER`` (port differs from the owner), ``CANCEL_PENDING``
   * - replace
     - ``UNKNOWN_TOKEN``, ``NOT_OWNER``, ``REPLACE_MISMATCH`` (side byte or instrument),
       ``REPLACE_PENDING``, ``CANCEL_PENDING``, ``REPLACE_HELD``, ``REPLACE_BELOW_FILLED`` (q' <= F)

A cancel is accepted while a replace is pending, and on a closed order that
waits for a replace answer. The filled quantity F of the last check includes a
fill granted in the report cycle just ahead of the replace (R = G-1), which is
forwarded from its stage 5.

An op with a framing reason or an invalid kind takes no part and gets
``RSN_ACCEPT``. A new order is inserted in the sub-table whose bucket holds
fewer valid slots (sub-table 0 on a tie), in the lowest free slot. It takes the
head of the freed-pointer FIFO, or the next never-used pointer when the FIFO is
empty.

A pointer or index slot freed by the report of slot *k* can be taken by the new
order of slot *k+1*. The order decides in 2k+10 with the free counted and writes
in 2k+12, one cycle after the free is written.

Report effects
--------------

A record is live, closed or free. Leaves are ``max(0, max(q, q' if pending) - F)``
and the credit reservation is ``max(N, N' if pending)``. The effect of a report on
a live record is:

.. list-table::
   :header-rows: 1

   * - Report
     - Record
     - ``own_dec``
     - ``other_dec``
     - ``credit_dec``
   * - fill of *f*
     - F += min(f, leaves), closes when no leaves remain
     - 0
     - min(f, leaves)
     - reservation if it closes
   * - cancel ack
     - clears cancel pending, closes
     - leaves
     - 0
     - reservation
   * - unsolicited cancel, reject or release of new
     - closes
     - leaves
     - 0
     - reservation
   * - replace ack
     - terms := new, clears replace pending, closes if q' <= F
     - leaves before minus leaves after (all if it closes)
     - 0
     - reservation minus N' (all if it closes)
   * - reject or release of replace
     - terms kept, clears replace pending, closes if q <= F
     - as above with q
     - 0
     - reservation minus N (all if it closes)
   * - reject or release of cancel
     - clears cancel pending
     - 0
     - 0
     - 0

A cancel ack closes the order whether or not a cancel is pending, and it is the
answer to a pending cancel. An unsolicited cancel leaves a pending cancel waiting
for its own answer.

Closing sets ``ends`` in ``rpt_amount_o``, which takes one from the live count of
the position. It also sets both terms of the record to (F, 0), and the state to
``REC_ENDING``, which serves as the closed state. Whether an order closes never
depends on the cancel pending bit, so the effect at R+6 and the amounts at R+7
need no verdict of a cancel in flight.

A report to a closed record is a late answer. It clears the pending bit it
answers, but moves no exposure, and ``rpt_effect_o`` and ``rpt_amount_o`` are
all zero with ``live = 0``. A fill to a closed record finds no leaves and counts as an
over-fill.

A record is freed by the report after which it is closed with no replace and no
cancel pending. That is the closing report itself when nothing is pending, or
the last late answer. The free is decided at R+8, after the verdict of the order
of the report's own slot, and it releases the record, the index slot, the walker
entry and the pointer in stage 10. Until then a new order for the key is
rejected with ``DUP_TOKEN``, a replace with ``REPLACE_PENDING`` or
``CANCEL_PENDING``, and a cancel is accepted if no cancel is pending.

A fill above the leaves sets ``overfill``. A replace ack or replace reject with
no replace pending, and a cancel reject with no cancel pending, set
``unexpected`` and change nothing. A report whose key has no record gives
``live = 0`` and an all-zero effect, and counts as an unknown token. The walker
entry is live only while the record is live, so the walker skips closed orders
and a ``TBL_RECORD`` read of a closed record returns zero.

Report hold
-----------

A staged report for key K is not granted in odd cycle R while a replace of K
granted in R-1, R-3, R-5, R-7 or R-9 is in flight, unless that replace was
flagged ``replace_held_o``. A report blocked once is marked held.
``replace_held_o`` is set for a replace in ``op_i`` whose key matches a held
report of its session, or a held release. Such a replace gets ``REPLACE_HELD``
(or a lower code) and does not enter the window, so a report first blocked in R is
eligible again by R+10 at the latest, and then waits only for the round robin. Cancels and
new orders do not hold reports. A release is held in the same way as a report.

Execution path
--------------

Each port has an input register and a staging register for beats 0 to 2. A
port's ``rpt_tready_o`` is low while its staging holds a report that has not
been granted, during the init sweep and in reset. In every odd cycle the
release request is granted if it is not held, otherwise the first eligible port
from the round-robin pointer, which then moves past the granted port.

A report is malformed if it is not exactly four beats, its type is outside
0x11 to 0x15, its session byte differs from the port, an exchange reject names a
type outside 1 to 3, or a fill has zero quantity. A malformed report is retired
in an even cycle by its own round-robin, one per cycle, and raises
``EVT_MALFORMED_RPT``.

``rpt_o`` fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Report
     - Release
   * - ``op_class``
     - ``OP_REPORT``
     - ``OP_RELEASE``
   * - ``port``
     - session port
     - ``release_i.port``
   * - ``kind``
     - rejected kind for an exchange reject, else ``KIND_INVALID``
     - ``release_i.kind``
   * - ``rpt_type``, ``hdr.msg_type``
     - report type byte
     - ``RPT_EXCH_REJECT``
   * - ``rejected_type``
     - rejected type byte
     - message type of ``release_i.kind``
   * - ``hdr.session``
     - session byte
     - ``release_i.session``
   * - ``hdr.token``
     - token
     - ``release_i.token``
   * - ``hdr.quantity``
     - fill quantity
     - 0
   * - ``hdr.price``
     - fill price
     - 0
   * - ``framing_reason``
     - ``RSN_ACCEPT``
     - ``RSN_ACCEPT``

All other fields are zero.

Readback and events
-------------------

A ``TBL_RECORD`` read of pointer *i* returns ``order_record_t`` in data bits
322:0 and the walker entry from bit 352 (data word 11). A write or an index at
or above ``NumRecords`` returns an error. The record read uses a cycle in which
no op reads the record RAM. The walker view is read in the cycle after the
record read, in which the walker holds off, and the response is registered, so
it comes three cycles after the record read.

.. list-table::
   :header-rows: 1

   * - Event
     - Source
     - Raised
   * - ``EVT_FILL`` to ``EVT_UNSOL_CANCEL``
     - exec path
     - R+1 of a granted report, by type
   * - ``EVT_RELEASE``
     - exec path
     - R+1 of a granted release
   * - ``EVT_MALFORMED_RPT``
     - exec path
     - cycle after a malformed report is retired
   * - ``EVT_REPORT_HOLD``
     - exec path
     - cycle after an odd cycle with a blocked report
   * - ``EVT_UNKNOWN_TOKEN``, ``EVT_UNEXPECTED``, ``EVT_OVERFILL``
     - order table
     - R+10
   * - ``EVT_ORDER_END``
     - order table
     - R+10 of the report that frees a record

Verification
------------

The unit testbench (``dv/unit/order_table``) drives both modules and stands in
for ingress, the core and egress. Its model is written from the rules above, with
its own CRC-32C. It checks every structural reason, every report effect, the
view at G+6 (except where the report of G-1 follows a refused cancel of its
key), the hold window and the grant wait of every report (64 cycles at most),
each report grant against the round-robin rule with its own pointer, each
report op against the report that was sent, event counts, counts of records in
use and free pointers, and every record and walker entry by readback at the
end, followed by one read past the last pointer, which must be refused.

.. list-table::
   :header-rows: 1

   * - Test
     - Size (buckets, records)
     - Traffic
   * - ``otab_random``
     - 16, 64
     - 20,000 slots, 8 sessions, malformed reports and releases
   * - ``otab_races``
     - 16, 64
     - one session, two tokens: duplicates in flight, cancel in the next slot,
       replace below filled racing fills, fills back to back
   * - ``otab_cfg_fail``
     - 16, 64
     - as ``otab_races``, with 30 in 100 new orders failing the core's session
       configuration check. The view of the next slot must not show such an order
   * - ``otab_reset``
     - 16, 64
     - random traffic with a reset in mid-traffic
   * - ``otab_index_full``
     - 2, 64
     - bucket pairs full
   * - ``otab_records_full``
     - 16, 16
     - free list empty and refilled
   * - ``otab_rate``
     - 16, 64
     - an order in every slot and all ports loaded, at least 95 report grants per 100
       report cycles (2,000 of 2,000 measured)
   * - ``otab_fair``
     - 16, 64
     - reports started on every port in the same cycle and sent back to back,
       so ports tie at the report arbiter after idle report cycles
   * - ``otab_hold_bound``
     - 16, 64
     - a replace in every slot against a held fill
   * - ``otab_late_answer``
     - 16, 64
     - an exchange reject of a new order with a replace pending, then the
       replace reject, then reuse of the token. An unsolicited cancel with a
       replace and a cancel pending, then both answers and reuse
   * - ``otab_full_small``, ``otab_full``
     - 16, 64 and 4,096, 32,768
     - fill every record, one more refused, drain by cancel acks, refill half
   * - ``otab_walker_sets``
     - 16, 64
     - two sessions, four tokens, with the testbench landing walker sets as the
       walker does (never on a key in stage 8 or 9), some while a fill of the key
       is in stage 7
