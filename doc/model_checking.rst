Model checking
==============

The order life between the gate and an exchange session, and the serializer
pipeline that reads the order table and exposure state and writes them
later, are checked in Murphi with Rumur. Both models are small on purpose.
They stop at the smallest size at which requests collide, and every rule
whose removal breaks a property is kept in the model as a switchable
constant, so the counterexample that motivated it can be rerun.

``make model`` runs both models outside CI. Each one is run as follows, and
we measured it the same way on the shared 8-core machine with two threads::

   rumur --threads 2 dv/murphi/order_life.m -o build/murphi/order_life.c
   cc -O2 -mcx16 build/murphi/order_life.c -o build/murphi/order_life -lpthread
   build/murphi/order_life

The checker exits non-zero and prints a trace when a property fails. To
rerun a counterexample, copy the model, change the one constant named in the
findings below, and run it the same way. Run times vary with the load on the
machine, and the table gives the range of our runs.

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
     - 81 to 175 s
     - no error
   * - serializer.m
     - 3,648,877
     - 4,862,359
     - 75 to 80 s
     - no error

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

The model (``dv/murphi/serializer.m``) steps the core one clock at a time.
Orders are granted in even cycles and reports in odd cycles, and every op
carries its stage. The design side reads and writes tables at the stage
offsets below and forwards in-flight updates. A reference side applies
every op at its grant, in slot order. The two are compared at each order
verdict and whenever the pipeline is empty.

.. list-table::
   :header-rows: 1

   * - Stage
     - Order (from G)
     - Report (from R)
   * - 2
     - position tag read
     -
   * - 3
     - index and record read, with pending writes
     - index and record read, with pending writes
   * - 6
     - replace terms read for the delta
     - record effect (fill, settle, close)
   * - 8
     - verdict, set hit, allocation, record pointer
     - exposure applied, position free, record free
   * - 10
     - record, index and tag write (even cycle)
     - record write (odd cycle)

What it contains:

- two tokens, two records, two accounts and two positions; both positions
  fall in one set of one way, so they collide
- new order, replace and cancel; fill, cancel ack, cancel reject, replace
  ack, replace reject and unsolicited cancel
- the position limit (3) and the account credit limit (3), the set-full,
  duplicate-token and records-full rejects
- the report hold with a report waiting at the arbiter, and REPLACE_HELD
- bursts of up to two orders and one report with any gaps between them,
  two bursts after reset, then reset again

A report is presented only when the exchange could send it, as the
reference stands: fills up to the leaves, answers only after their request
has left the pipeline, and reports for an idle token. A new order for a
token with a report waiting is not generated.

Properties:

- Every order verdict equals the reference verdict.
- With the pipeline empty, records, index, set tag and every exposure word
  equal the reference.
- The reference words equal the sum over its live orders.
- With the pipeline empty, every open order has its position allocated to
  its own key, and no record has two owners.
- An accepted replace used terms that did not change after G+6.
- A waiting report is granted within six report cycles.

What it leaves out: net position and the free of a position on a non-zero
net (a position is freed when its last order closes), exposure forwarding
inside the serializer (its words are loop state, and the exposure
forwarding proof covers the RAM path), firm total, rate buckets, modes,
kill, more than one report port, and bursts longer than two orders and one
report. Token 1 always trades one lot and never replaces.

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
- An order's record view takes every update decided by an older op up to
  G+7, so its verdict at G+8 sees all of them. Forwarding into G+4 only is
  not enough.
- Replace terms used in the delta are final at G+6. An older op that
  changes them later makes the replace fail a structural check instead.
- A report decides whether to free the record in its second serializer
  cycle (R+8), after the verdict of the order of its own slot, and the
  free is forwarded to the order of the next slot (verdict at R+9).
- Record writes land in slot order: an order writes at G+10 and a report at
  R+10. Each write carries the updates of every older op decided before it.
  The only field an older order can change under a younger report of the
  same key is the cancel pending bit.
- Hit, allocation and set-full are decided in the serializer from the
  forwarded tag and valid vector, never from the tag read at G+2.
- A report for a key is held while a replace for that key, accepted or not,
  is between its grant and its record write at G+10. Cancels do not hold
  reports. A replace of a key whose report is held is rejected
  REPLACE_HELD and does not hold it. A held report is then granted within
  six report cycles.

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
   * - serializer, ``ViewLimit = 4``
     - Two new orders with one token in consecutive slots are both
       accepted.
     - ``murphi_dup_token_next_slot.txt``
   * - serializer, ``ViewLimit = 6``
     - A fill closes and frees a token at R+8, and a new order for the
       token in the next order cycle misses the free and is rejected
       DUP_TOKEN.
     - ``murphi_reuse_after_free.txt``
   * - serializer, ``ReportFree = 6``
     - A full fill in the same slot as a cancel frees the record before the
       cancel is accepted, and the cancel pending bit lands on a freed
       record.
     - ``murphi_fill_races_cancel.txt``
   * - serializer, ``ReportFree = 10``
     - The record free waits for the report's write, and a new order for
       the token in the next order cycle is rejected DUP_TOKEN.
     - ``murphi_reuse_after_free.txt``
   * - serializer, ``ReportWrite = 8``
     - A fill written at R+8 is overwritten by the cancel of its own slot,
       written at G+10, and the filled quantity is lost.
     - ``murphi_fill_races_cancel.txt``
   * - serializer, ``SetDecideAtRead = true``
     - Two new orders for two positions in a set with one free way both
       see it free at the tag read and both are accepted.
     - ``murphi_two_misses_one_set.txt``
   * - serializer, ``CancelsHold = true``
     - A replace and a cancel of one key two cycles apart keep a fill
       waiting for seven report cycles, and a longer stream holds it
       longer.
     - ``murphi_hold_bound.txt``
   * - serializer, ``ReplaceHeldRule = false``
     - A second replace granted while the fill waits extends the hold past
       six report cycles.
     - ``murphi_hold_bound.txt``

With the default rules the order life model also passes when egress may cut
walker cancels (``CutWalkerCancels``, 2,816,373 states, 223 s) and when the
exchange may reject a cancel of an open order
(``ExchangeRejectsLiveCancel``, 3,190,720 states, 203 s).
