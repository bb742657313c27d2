Model checking
==============

The order life between the gate and an exchange session, and the serializer
pipeline that reads the order table and exposure state and writes them
later, are checked in Murphi with Rumur. Both models are small on purpose.
They stop at the smallest size at which requests collide, and every rule
whose removal breaks a property is kept in the model as a switchable
constant, so the counterexample that motivated it can be rerun.

``make model`` runs both models outside CI, and then three variants of the
serializer model (``MODEL_VARIANTS`` in the Makefile). A variant is a copy
of the model with one of the constants ``BucketIndex``, ``ReleaseStream`` or
``ReportsBeforeInsert`` set to true, which adds one kind of collision at a
size of its own. Each model is run as follows, and we measured it the same
way on the shared 8-core machine with two threads::

   rumur --threads 2 dv/murphi/order_life.m -o build/murphi/order_life.c
   cc -O2 -mcx16 build/murphi/order_life.c -o build/murphi/order_life -lpthread
   build/murphi/order_life

The checker exits non-zero and prints a trace when a property fails. To
rerun a counterexample, copy the model, change the one constant named in the
findings below, and run it the same way. Run times vary with the load on the
machine, and the table gives the range of our runs. Our runs of the
serializer model and its variants were made with the machine loaded by other
jobs (load average between 9 and 25 on 8 cores).

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - order_life.m
     - 2,805,531
     - 11,110,371
     - 50 to 175 s
     - no error
   * - serializer.m
     - 4,283,187
     - 5,610,213
     - 148 to 521 s
     - no error
   * - serializer.m, ``BucketIndex``
     - 136,340
     - 176,646
     - 7 to 10 s
     - no error
   * - serializer.m, ``ReleaseStream``
     - 209,429
     - 294,346
     - 16 to 29 s
     - no error
   * - serializer.m, ``ReportsBeforeInsert``
     - 108,349
     - 140,585
     - 7 to 26 s
     - no error

Each checker runs under a time-out of 1,800 s (``MODEL_TIMEOUT``) in ``make
model``, which fails on a run that reaches it. The default serializer model took
398 s and 521 s in two runs at a load average of 9 to 16. One of these runs of
``make model`` took 19 minutes, most of them spent generating and compiling the
five checkers. One variant's checker took 36 s to compile on its own.

Order life model
----------------

The model (``dv/murphi/order_life.m``) holds the gate, one exchange session
and the egress lane between them. The gate side applies the exposure
formulas and record states of the specification to every message
atomically, in the order it serializes them. The exchange side is a
faithful exchange, and a message that its state for the order does not
expect is an error.

What it contains:

- two tokens and two records on one position of one account; token 0 buys
  and token 1 sells, so both position words are in play
- strategy new order, replace and cancel; token 0 also replaces and picks
  its notional (1 or 2), token 1 keeps a notional of 1
- exchange partial and full fills, cancel ack, replace ack, exchange reject
  of a new order, a replace or a cancel, and unsolicited cancel
- the egress lane with a port FIFO of two messages and a walker cancel queue
  of two, which may cut the message at its head and send an internal
  release instead
- a kill of the account with the walker sweeping both entries, and a kill
  clear once the sweep is done
- a report stream of two reports and one release, each in order

Quantities run from 0 to 2. The exchange answers every replace and cancel
exactly once and in the order it received them, sends no acknowledgement
of a new order, and fills only up to its own leaves. Ghost flags mark every
message and report that belongs to an earlier order of the same token, so
the model can tell a late answer from a current one.

Properties:

- The reserved words equal the sum over live records of their leaves and
  credit reservation, and the live count equals the open records.
- Every order open at the exchange is covered at the gate by at least its
  leaves and notional.
- With nothing in flight, gate and exchange agree on every order, with no
  replace or cancel pending.
- No order stays live at the gate once no message or report for its token
  is in flight and the exchange does not hold it (no leak).
- Every record has exactly one live owner.
- With the kill sweep done and nothing in flight, no order of the killed
  account is open at the exchange.
- No report of an earlier order is applied to a later order of the same
  token, and a faithful exchange never sends a report that the record does
  not expect.
- Every reachable state has a successor (Rumur deadlock check).

What it leaves out: prices and limits (every message is accepted unless its
record state forbids it), more than one session or account, net position
(the words are kept as long minus net and short plus net), fills above the
exchange's leaves, and more than two messages queued on the lane. The
variant with exchange over-fills (``ExchangeOverfills``) did not finish
within five minutes and found no error in the part it explored.

Serializer model
----------------

The model (``dv/murphi/serializer.m``) steps the core one clock at a time
through the pipeline, in which every table read is registered beside its
macros before it is used. The order table and the execution path
(:doc:`order_table`) follow this schedule. The rules behind M3 to M6 in
:doc:`design_review` are among the rules below, at the stages of this
pipeline.

Orders are granted in even cycles. A report is granted at the report arbiter
two cycles ahead of its own slot, so its lookup starts in R-2 and it is
serialized in R, one cycle behind the order of its slot. A reference side
applies every op in serialization order: an order at its grant and a report
in R. The two sides are compared at each order verdict and whenever the
pipeline is empty.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Cycle
     - Order (from G)
     - Report (from R)
   * - -2
     -
     - granted at the report arbiter, lookup starts
   * - -1
     -
     - index accessed
   * - 1
     - index accessed, and the set's tag word for a new order
     - index usable, writes held since R-1 merged
   * - 2
     -
     - hit select: position from the index slot
   * - 3
     - index usable, writes held since G+1 merged
     - record accessed
   * - 4
     - hit select: pointer, account and position from the index slot, with
       the index write of this cycle. Tag word usable, writes held since G+1
       merged, and it then takes every later write until the verdict
     -
   * - 5
     - record, set state word and account state accessed
     - set state word and account state accessed
   * - 6
     -
     - record usable, writes held since R+3 merged. Record update and deltas
       formed and forwarded to younger ops
   * - 7
     -
     - the record takes the cancel pending bit of each later write until R+9
   * - 8
     - serializer first cycle: record and state usable, writes held since
       G+5 merged
     - serializer first cycle: state usable, writes held since R+5 merged
   * - 9
     - serializer second cycle: takes the set word and any record free of
       the report ahead, then verdict, set hit, allocation, record pointer
     - serializer second cycle: takes the write of the order of its slot,
       then exposure, position free, record free
   * - 10
     - record, index and set write (even cycle)
     - record, index and set write (odd cycle)

Every table the model holds (token index, records, the set word and the free
list) is written only in stage 10, so orders write in even cycles and reports
in odd cycles. Reads of the record fall in odd cycles for orders (G+5) and in
even cycles for reports (R+3), which the model asserts. Index and state reads
split by phase in the same way.

Each op keeps its own view of every table it reads. A view starts as the RAM
word at the access. A read in the cycle of a write returns the old word, and
the write is then one of the held writes. From the access until the word is
usable the view takes every write to its key (held writes). After that it
takes every later write as a travelling word, until the op decides. The view
keeps, of all the updates it is offered, the one of the op nearest ahead of
it in serialization order, whatever the cycle in which each update arrives,
so held writes are merged newest first. The key of the index and the record
is the token, and the key of the set word is the set.

The op in the serializer's second cycle reaches the op behind it as its
write in stage 10, which that op takes in its own second cycle before it
decides. This stands for the serializer's forwarding from its write
register. An order takes only the set word and a record free this way,
because its record amounts enter the first serializer cycle from their
register. Besides the writes, the model forwards one update that is not yet
written: the record update a report forms in R+6, to every younger op that
has read the record. A report that has formed its effect takes only the
cancel pending bit from later writes, and passes it on to the ops behind
it.

What it contains:

- two tokens, two records, two accounts and two positions. Both positions
  fall in one set of one way, so they collide. An account's state is held
  in the set word of its position, because each account has one position
- new order, replace and cancel, and the reports fill, cancel ack, cancel
  reject, replace ack, replace reject and unsolicited cancel
- the position limit (3) and the account credit limit (3), the set-full,
  duplicate-token and records-full rejects, and the rejects for a held
  report and an unsettled account
- the report hold at the arbiter and the replay of a report from staging
- bursts of up to two orders and one report with any gaps between them,
  two bursts after reset, then reset again

A report is presented only when the exchange could send it, as the
reference stands: fills up to the leaves, answers only after their request
has left the pipeline, and reports for an idle token. A new order for a
token whose report is staged or in its lookup is not generated.

Properties:

- Every order verdict equals the reference verdict.
- With the pipeline empty, records, index, set word and free list equal the
  reference.
- The reference words equal the sum over its live orders.
- With the pipeline empty, every open order has its position allocated to
  its own key, and no record has two owners.
- An accepted replace read its state at the position of its record.
- A report reads its state at the position of its record, and no older op
  changes its record after it has formed its effect, except for the cancel
  pending bit.
- At most one record read is issued in a cycle.
- A staged report is granted for the last time within seven report cycles
  of being staged.
- Every reachable state has a successor (Rumur deadlock check).

What it leaves out: net position and the free of a position on a non-zero
net (a position is freed when its last order closes), the firm total, rate
buckets, modes, kill, the walker's pending bit, more than one report port,
internal releases from egress, index buckets shared by tokens, reports for a
token whose new order is in flight (the last three are in the variants
below), and bursts longer than two orders and one report. Account state and limits are held with the set word and
read in G+5 with it, so the model merges them in G+8, a cycle later than
the account's own single-group read allows. The record is keyed by token,
so a pointer freed and taken by another key in flight is not modelled.
Token 1 always trades one lot and never replaces. Stages are fixed, so no
other stage of the record view limit, the report free or the report write is
explored. The instrument slots and reference prices, read in G+1, are not
modelled.

Serializer model variants
-------------------------

Each variant keeps the whole pipeline and every rule above, and runs one
burst from reset, so it is small enough to run beside the default. The burst
is two orders and one report, as in the default, except where stated.

Shared index buckets (``BucketIndex``)
   In the default model the index view of an op is keyed by its token, and
   an insert never meets another token's entry. Here the token index is two
   buckets of one slot, sub-table 0 and sub-table 1, and both tokens have
   these two buckets as their candidates. A start state picks whether the
   sub-table 1 bucket is free or held by a foreign token that never leaves,
   so a new order either chooses between two free buckets or finds one free
   slot in the pair. A new order reads both buckets in G+1 and keeps a view
   of each, keyed by bucket, which takes every insert and removal in that
   bucket from the read on and the index write of the op ahead in its second
   serializer cycle. It picks the bucket with fewer valid slots, sub-table 0
   on a tie, rejects when both are full, and writes only the slot it picked.
   Cancels, replaces and reports find their key by comparing it with both
   slots, so an entry that another insert has overwritten is lost. The
   reference keeps the occupancy of both buckets in serialization order. With
   the pipeline empty both slots must match it, each with the token the
   reference put there.

Internal release (``ReleaseStream``)
   Token 0 starts live with quantity 1 and an accepted replace to 2 pending,
   and egress cuts that replace. Its release enters the release queue at any
   order cycle and acts as an exchange reject of the replace. A release that
   is waiting, not held and not in its lookup takes the report arbiter ahead
   of the session report. The release is held, replayed and counted as held
   by the same rules as a staged report, and a replace of its key checks both
   for REPLACE_HELD. The burst is three replaces of token 0 and no other
   order, each granted in any order cycle the model chooses, so back-to-back
   streams and a replace in the order cycle after each grant of the release
   are both covered, and one session report may arrive as in the default. Properties added: the release
   is granted for the last time within seven report cycles of entering the
   queue, a release that has left the queue has been applied, and the session
   report's bound grows by the two report cycles the release can take ahead
   of it.

Reports ahead of the insert (``ReportsBeforeInsert``)
   The default model presents no report for a token whose new order is in
   flight and generates no new order for a token whose report is staged. Here
   both are allowed, so a report can be placed in any cycle around a new order
   of its token. A report that misses its index entry at the hit select (R+2)
   reads no record, as the order table fixes liveness there. The reference
   applies the exception in Serialization: a report placed in R does not see
   a new order granted in R-1, R-3, R-5 or R-7 (``UnseenInsert``), and then
   changes nothing.

What the variants leave out:

- ``BucketIndex``: more than one slot per bucket, more than one bucket pair,
  and a slot freed and taken by another key while an op that found it is in
  flight.
- ``ReleaseStream``: more than one release, releases of new orders and
  cancels, exchange answers to a replace, and new orders and cancels.
- ``ReportsBeforeInsert``: a second burst, so a report around a new order
  that reuses a freed token.

Rules the specification must state
----------------------------------

Each rule below was needed to pass. Removing it gives the counterexample
named in the findings.

- An order closes when a report leaves it with no leaves under any active
  term, or when the exchange ends it (cancel ack, unsolicited cancel,
  exchange reject or internal release of the new order). Closing releases
  its remaining quantity and credit reservation, decrements the live
  count, and sets both terms to the filled quantity with zero notional.
- A closed order keeps its record, index slot and key until no replace and
  no cancel of it is unanswered. It is freed with the last answer. While it
  waits, a new order for its key is rejected DUP_TOKEN and answers move no
  exposure.
- Closing never depends on a pending cancel, so a report's exposure effect
  never waits for the verdict of a cancel in flight.
- A replace while a cancel is pending is rejected CANCEL_PENDING. A cancel
  while a replace is pending is accepted.
- An exchange reject of a new order is applied whenever the record is live.
  No extra condition is needed, because no answer of an earlier order can
  reach a later order of the same token under the rules above.
- A lane sends a kill's cancels only after every message granted before the
  kill and routed to that lane has left.
- When a cancel pending bit of an open order of a killed account, session
  or firm is cleared (exchange reject of the cancel, or release of a cut
  cancel), the walker runs another pass once the current one ends. The
  kill sweep is complete after a pass during which no such bit was cleared.
  The walker skips closed orders.

The rules below are those of the serializer model.

- Every table read takes every write to its key from the cycle of its macro
  access until its data is usable, and merges them in that cycle, newest
  first in serialization order. A read issued in the cycle of a write
  returns the old word, so that write is one of the held writes.
- From the cycle its data is usable until the op decides, the word travels
  with the op and takes every later write to its key.
- The index hit select in G+4 takes the index write of its own cycle, which
  is the insert of a new order of the key three slots ahead.
- A cancel or replace whose key has a new order granted in G-2 or G-4 has an
  unsettled account, whatever that order's verdict, and such a replace is
  rejected ACCOUNT_UNSETTLED. The new order's index write in G+10 comes after
  the hit select of both.
- Hit, allocation and set-full are decided in the serializer's second cycle
  from the tag word read in G+1, as corrected by the held and travelling
  writes and by the op ahead in the serializer, never from the read alone.
- An op takes the result of the op ahead of it in the serializer in its own
  second cycle, from that op's write register. This is how an order sees
  the set word and the record free of the report of the slot ahead, and a
  report sees the order of its own slot. An order's record amounts are
  final in G+8, so the record update of that report must reach the order
  from the report's R+6, not from its write.
- A report is granted at the report arbiter in R-2 and reads the index in
  R-1, its record in R+3 and its set state in R+5, all even cycles. It forms
  its record update and deltas in R+6 and forwards the update from then to
  every younger op that has read the record.
- Once a report has formed its effect, no older op may change its record
  except for the cancel pending bit, which it takes from later writes until
  R+9. A report decides the record free in R+9, after the verdict of the
  order of its own slot.
- Record, index and set writes land in stage 10, an order in G+10 and a
  report in R+10, so they are in slot order and split by phase.
- A report is held at the arbiter in the report cycles G+1 to G+9 of every
  replace of its key granted in G, except one rejected REPLACE_HELD. A report
  whose lookup has started when a replace of its key is granted in R-1, the
  order cycle of its own slot, changes nothing in R and is granted again from
  staging once the hold of that replace ends, at the arbiter in R+10 at the
  earliest and serialized in R+12. Cancels neither
  hold nor replay a report, because the report takes their pending bit
  through forwarding.
- A replace of a key whose staged report has been held or replayed, whether
  or not that report's lookup has started again, is rejected REPLACE_HELD and
  neither holds nor replays it. A staged report is then granted for the last
  time within seven report cycles.
- A new order's index view is keyed by bucket. It takes every insert and
  removal in either of its two buckets from its read in G+1, newest first,
  and the slot is picked in its second serializer cycle with the index write
  of the op ahead, taken from that op's write register. An index slot freed
  by report k can then be taken by order k+1.
- An internal release stays at the head of the release queue until its last
  grant. It is held and replayed like a staged report, and counts as held in
  the same way, so a replace of its key is rejected REPLACE_HELD and the
  release is held or replayed at most once. With priority over session
  reports, it is granted for the last time within seven report cycles.
- A report placed in R does not see a new order of its key granted in R-1,
  R-3, R-5 or R-7, and does see one granted in R-9 or earlier. The report's
  hit select in R+2 comes before the insert of the order of R-7 in its G+10,
  and takes the insert of the order of R-9 in R+1.

Some of these rules are choices rather than fixes, where the architecture
leaves the detail open. The model passes with these choices:

- The report lead is two cycles. The report's index read in R-1, record read
  in R+3 and state read in R+5 fall in even cycles, and its record is usable
  in R+6, which leaves R+6 and R+7 for its deltas. So exactly one order, the
  one of its own slot, is granted after its lookup starts and serialized
  ahead of it.
- The position tags are several groups at full size, so the tag word is
  usable in G+4, three cycles after its access.
- A forwarded update replaces the whole word of its key. Among several, the
  one of the op nearest ahead in serialization order wins.
- A replace's hold ends with the report cycle G+9, so a replayed report is
  granted again at the arbiter in R+10 at the earliest.
- REPLACE_HELD covers a staged report that has been held or replayed also
  while its lookup runs again, so a replace granted in the cycle after that
  lookup starts does not replay it a second time.
- The index of the ``BucketIndex`` variant has buckets of one slot, one of
  which may be held by a foreign token from reset. The rule it checks is the
  same with eight slots, because an insert that misses a write to its bucket
  goes wrong whenever one slot is left.
- A release takes a report cycle ahead of the session report. The session
  report's bound in the ``ReleaseStream`` variant is therefore seven report
  cycles plus the two grants of the one release.
- Cancels neither hold nor replay reports (see M10 in
  :doc:`design_review`). The replay rule of the architecture (Lapwing-PTR
  architecture, Order timing) also names cancels, and this is the one place
  where the model departs from it.

Findings
--------

.. list-table::
   :header-rows: 1

   * - Model and constant
     - Counterexample
     - Directed test
   * - order_life, ``KillCancelsWait = false``
     - New order and replace wait on a stalled lane, the account is killed,
       and the walker cancel leaves first. The exchange gets a cancel for
       an order it has never seen.
     - ``murphi_kill_cancel_after_order.txt``
   * - order_life, ``EndAfterAnswers = false``
     - A new order with a replace pending is rejected by the exchange and
       freed at once. The token is reused with a new replace, and the
       exchange reject of the first replace settles the new one.
     - ``murphi_reject_new_with_replace_pending.txt``
   * - order_life, ``KillResweep = false``
     - The walker skips an order whose cancel is pending, then egress cuts
       that cancel. The order stays open at the exchange on a killed
       account.
     - ``murphi_kill_cut_cancel.txt``
   * - serializer, ``HeldTag = false``
     - Two new orders for two positions in a set with one free way, four
       slots apart. The first order's tag write lands in G+2 of the second,
       before its tag word is usable, and both take the way.
     - ``murphi_two_misses_slots_apart.txt``
   * - serializer, ``TravelTag = false``
     - The same in consecutive slots. The first order's tag write lands in
       G+8 of the second, after its tag word is usable.
     - ``murphi_two_misses_one_set.txt``,
       ``murphi_two_misses_slots_apart.txt``
   * - serializer, ``HeldRecord = false``
     - Two new orders with one token two slots apart are both accepted. The
       first order's record write lands in G+6 of the second.
     - ``murphi_dup_token_slots_apart.txt``
   * - serializer, ``TravelRecord = false``
     - A cancel is granted in R-3, the slot ahead of a full fill. Its
       pending bit is written in R+7, after the fill formed its effect, and
       the fill frees the record under the pending cancel.
     - ``murphi_fill_races_cancel.txt``
   * - serializer, ``HeldState = false``
     - A buy and a sell on one position two slots apart. The first order's
       set write lands in G+6 of the second, which loses its live count and
       credit used.
     - ``murphi_orders_one_position_slots_apart.txt``
   * - serializer, ``HeldIndex = false``
     - A replace four slots behind the new order of its key misses the
       index insert, which lands in its G+2, and is rejected as unknown.
     - ``murphi_replace_after_new.txt``
   * - serializer, ``TravelIndex = false``
     - A replace three slots behind the new order of its key misses the
       index insert, which lands in its hit select cycle (G+4).
     - ``murphi_replace_after_new.txt``
   * - serializer, ``UnsettledRule = false``
     - A replace in the slot after the new order of its key finds no index
       entry at its hit select and is rejected, where the serialized order
       accepts it.
     - ``murphi_replace_after_new.txt``
   * - serializer, ``ReplayRule = false``
     - A fill is granted at the report arbiter in R-2 and a replace of its
       key in R-1. The fill forms its effect on the old terms in R+6, and the
       replace then writes new terms under it.
     - ``murphi_fill_behind_replace.txt``
   * - serializer, ``SerializerForward = false``
     - A fill frees a token in R+9, and a new order for the token granted in
       R+1 misses the free in its second serializer cycle and is rejected
       DUP_TOKEN.
     - ``murphi_reuse_after_free.txt``
   * - serializer, ``EffectForward = false``
     - A fill of 1 on an order of 2 in R, and a replace to 1 in R+1. The
       replace's record amounts are final in R+9, before the fill's record
       write, so it is accepted where the serialized order rejects it
       REPLACE_BELOW_FILLED.
     - ``murphi_replace_below_filled_after_fill.txt``
   * - serializer, ``NewestFirst = false``
     - A new order granted in R-1 and a fill in R both write the set word
       while a new order of R+3 waits for its state read, and the older
       write wins the merge.
     - ``murphi_two_writes_one_window.txt``
   * - serializer, ``CancelsReplay = true``
     - A replace and a cancel of one key two slots apart keep a fill
       waiting past seven report cycles, and a longer stream holds it
       longer.
     - ``murphi_hold_bound.txt``, ``murphi_hold_replay_bound.txt``
   * - serializer, ``ReplaceHeldRule = false``
     - A second replace granted while the fill waits extends the hold past
       seven report cycles.
     - ``murphi_hold_bound.txt``, ``murphi_hold_replay_bound.txt``
   * - ``BucketIndex``, ``BucketView = false``
     - The sub-table 1 bucket is full. New orders for tokens 0 and 1 are
       granted in G and G+2. The second reads the buckets in G+3, misses the
       first one's insert in G+10 and takes the same slot, where the
       serialized order rejects it INDEX_FULL.
     - ``murphi_index_insert_behind_insert.txt``
   * - ``BucketIndex``, ``BucketForward = false``
     - The pair is full. A fill ends and frees the order of token 0 in R, and
       a new order for token 0 is granted in R+1. The removal is written in
       its second serializer cycle, and the new order is rejected INDEX_FULL.
     - ``murphi_index_insert_behind_removal.txt``
   * - ``ReleaseStream``, ``ReleaseHeldRule = false``
     - The release is held by a replace granted in the order cycle before it
       reaches the arbiter, and two more replaces of its key each extend the
       hold. It is granted in its eighth report cycle.
     - ``murphi_release_held.txt``
   * - ``ReleaseStream``, ``ReleaseKept = false``
     - The release is granted in L and popped from its queue, and a replace
       of its key granted in L+1 replays it. The release is lost and the cut
       replace stays pending.
     - ``murphi_release_kept.txt``
   * - ``ReportsBeforeInsert``, ``UnseenInsert = 5``
     - A new order is granted in G and a fill for its token is placed in
       G+7. The fill misses the index insert and changes nothing, where the
       reference with the shorter exception applies it.
     - ``murphi_report_before_insert.txt``

With ``UnseenInsert = 9`` the ``ReportsBeforeInsert`` variant fails on a
fill placed in G+9, which the design applies, so the exception of R-1 to R-7
is exact.

With ``HoldBound = 6`` the serializer model fails on a fill granted in L and
replayed behind a replace granted in L+1, which is granted for the last time
in its seventh report cycle, so the bound of seven is exact.

The cases of M3 to M6 in the design review give their expected outcome at
the ports of this pipeline, with one exception. ``murphi_hold_bound.txt``
states the hold bound of an earlier schedule, and
``murphi_hold_replay_bound.txt`` gives the bound of this pipeline. In
``murphi_dup_token_next_slot.txt`` the first order's record write lands in
G+8 of the second, the cycle in which its record becomes usable, so no single
rule above breaks it in this model.

With the default rules the order life model also passes when egress may cut
walker cancels (``CutWalkerCancels``, 2,816,373 states, 223 s) and when the
exchange may reject a cancel of an open order
(``ExchangeRejectsLiveCancel``, 3,190,720 states, 203 s).
