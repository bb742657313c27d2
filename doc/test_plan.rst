Test plan
=========

The top-level testbench drives lpw_top at its ports and checks every output against one transaction-level
reference model written in C++ from the interface specification. The model is linked over DPI and is the only
source of expected values. The testbench never looks inside the design.

Reference model
---------------

The testbench hands the model every beat transferred on the strategy and report ports, every register write with
its accept cycle *W*, the ``tready`` of the reject and audit streams, the kill pins and ``time_i``, once a cycle.
From these the model applies the header and report arbiters, the slot rule and the serialization order, and
predicts:

* the grant cycle *G*, the verdict cycle *V* = *H* + 12 + 2\ *n*, the reason and the accept flag of every message,
* the state words after every op (long, short and live per position, credit used per account, firm used), the
  order records, the token index occupancy and the free list,
* every reject with its content and the cycle in which its first beat becomes valid,
* every audit record, time-base records included, with the cycle in which it becomes valid,
* the content and abort flag of every message forwarded on a session lane,
* the reject counters.

A message cut by its lane leaves at once, without waiting for its verdict. The testbench tells the model the
cycle in which the cut beat first becomes valid on the session port, which is one cycle after the lane loaded
it. The strategies write their port and message number into the client data of beat 3, which names the
message. From that cycle and the verdict the model places the late abort by the rule of the specification, so the
LATE_ABORT reject is checked like every other reject, time field and first valid cycle included, and the
release takes its place in the serialization order.

The model computes CRC-32C bit by bit from the polynomial, so the testbench places instruments with cuckoo moves
(``TBL_MOVE_INST``) the way software would, and the directed tests pick tokens and instruments that collide in
one index bucket pair or position set. It also checks its own bookkeeping at every quiescent point: credit used
must equal the sum of the reservations of the live orders, and long and short must equal the fills plus the
leaves of the live orders. An accepted order in enforce mode that leaves a state word above its limit stops the
test.

Walker cancels
~~~~~~~~~~~~~~

The exact cycle in which the walker reads an entry depends on lane backpressure, so the model predicts the set of
walker cancels rather than their cycles. It marks every open order whose target is killed while it is open,
whether by register, pin or account mode, and an order accepted while its target is killed. A message on a
session lane that no strategy message explains and that carries type 3 is handed to the model as a walker cancel,
and the model checks it against that set.

* It is a 4-beat cancel with type 3, the lane's session and a token, zero in every other byte, and no abort.
* Its key is an order of a killed target that has had no walker cancel since its accept or since an exchange
  reject of its last cancel, so every order gets exactly one.
* Its order has no cancel pending from its strategy.
* Its order has already left on the same lane. When it starts after a kill event, no message granted up to
  that event and routed to the lane is still waiting.

The model sets the order's cancel pending when the cancel is seen. The walker set it a few cycles earlier, so an
order that a report closed in between is freed by the model and kept by the design until the cancel is answered.
The model keeps the key of every such order of a killed target, and a walker cancel for one of them is accepted
once. A strategy cancel of a killed order without a walker cancel can meet the walker's set. The model predicts
the accept, and the testbench takes either the accept or CANCEL_PENDING from the audit record, checks the reject
and the abort flag against it, and tells the model the outcome. A walker cancel beside an accepted strategy
cancel is an error, and a strategy cancel rejected with CANCEL_PENDING must be followed by a walker cancel.

Once the sweep has settled, every open order of a target that is still killed must have a cancel pending. The
testbench also reads ``WALKER_STATUS``, ``WALKER_PASSES`` and ``WALKER_CANCELS`` and compares the cancel count
with the walker cancels seen since reset.

Testbench
---------

The testbench samples every port in the middle of the cycle and drives the next inputs at the rising edge. It
contains these bus-functional models:

* eight strategies that send new orders, replaces and cancels of their own live orders, errors (bad type, bad
  session, unknown token, zero quantity, unknown instrument, bad side, duplicate token, lot violations) and
  truncated or overlong messages, with random ``tvalid`` gaps,
* eight exchange sessions with random ``tready`` on their lanes, which keep a book of the orders they received
  unaborted and answer with fills, partial fills, cancel acks, replace acks, exchange rejects and unsolicited
  cancels after random delays, and send reports for unknown tokens,
* a register master over AXI4-Lite with random ``bready`` and ``rready``,
* sinks for the reject and audit streams with random ``tready``.

The scoreboard checks every message:

* each strategy message gets exactly one audit record, and one reject when it is rejected,
* each forwarded message appears once on its session lane, after the messages of its port that precede it,
  with ``tuser`` on its final beat equal to the model's abort flag,
* each reject and audit record matches the model beat for beat and starts in the predicted cycle,
* the final beat of every forwarded message that is not cut is not valid before *V* + 1.

At each quiescent point the testbench reads ``LIVE_ORDERS``, ``FREE_POINTERS``, ``ACCOUNT_ST`` for every account
in use, ``FIRM_ST``, ``POSITION`` (every entry in the small build) and every ``REJECT_COUNT`` register, and
compares them with the model.

When ``LIVE_ORDERS`` differs from the model, the testbench also reads every record with ``RECORD`` once and
prints the records in use, to show which order the design kept. For debugging, ``+chunk=N`` checks the state
every *N* random messages, ``+recheck`` checks a failing state again after 500 idle cycles and after one more
message, and ``+model_trace=1`` prints every op the model applies.

Every test has a cycle watchdog of 20,000 cycles without a transfer (5,000 in the throughput test), and a test
in which no verdict is seen fails.

Measured targets
----------------

``time_i`` is driven from the cycle count, so the testbench recovers *V* from ``time16`` of every audit record.
For every message it records *V* - *H* and fails when it differs from 12 + 2\ *n*, where *n* is the model's wait
in slots, so a message whose slot is free must show exactly 12. It also records the first beat in to first beat
out latency of every forwarded message. A message counts as uncontended when *n* = 0, its four header beats
arrived back to back, its lane was idle at *G*, and the previous message of its port had left the port FIFO. Such
a message must show its beat 0 on the session port in *G* + 3, at most 8 cycles after its first beat. Both
distributions are printed at the end of every test.

The throughput test offers a header on every port in every cycle and a report stream from every session. Between
2,000 cycles after the start and the last 2,000 messages it requires a header and a report in every slot, which
is the requirement of one order header and one report every two cycles.
It also prints the share of port cycles in which a strategy port held ``tready`` low against an offered beat and
the share of lane cycles with a valid beat, which tells a full egress from a gap in the stimulus.

Builds
------

All CI tests run on one small build of the same RTL (``NumAccounts`` = 4, ``InstBuckets`` = 4, ``PosSets`` = 8,
``IdxBuckets`` = 128, ``NumRecords`` = 1,024), which builds in about 2.5 minutes and runs about 30,000 cycles a
second. The full-size build runs in ``make soak``. Every run uses random initial state
(``+verilator+rand+reset+2``) and a fixed seed.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Covers
   * - top_tb_smoke
     - 300 random well-formed messages with session answers, then a quiescent state check.
     - every message leaves once, latency targets
   * - top_tb_random_s1, top_tb_random_s2
     - 4,000 random messages each on two seeds with backpressure on every output, ``tvalid`` gaps on every
       input, errors in the mix and reports for unknown tokens. State is checked every 1,000 messages.
     - the three invariants, R7, R10, R15
   * - top_tb_random_clean
     - 3,000 random messages with backpressure and no errors.
     - invariants under a high accept rate
   * - top_tb_throughput
     - 100,000 random messages, one header and one report every two cycles, no loss.
     - throughput target, R10
   * - top_tb_reset
     - Reset in the middle of traffic. Every strategy port, every report port and both AXI4-Lite channels
       offer an access from reset on, and each must be accepted in cycle 0 and not before. Traffic resumes
       and state is checked.
     - reset in mid traffic, first access after reset, R14
   * - top_tb_reasons
     - One directed message for every reason code from 1 to 34 that the built units produce, each expected
       reason written in the test from the specification, plus a monitor-mode accept with a waived reason.
     - reason priority, modes, kill registers
   * - top_tb_notional
     - Notional saturated at +2\ :sup:`63` - 1 and at -2\ :sup:`63`, OVERFLOW in enforce and monitor mode,
       NOTIONAL at both limits.
     - corner case notional saturation, R12
   * - top_tb_late_framing
     - Accepted orders whose tail ends at beat 4, runs past beat 7, or stalls past ``STALL_LIMIT``, and a
       replace cut at beat 5. Each is aborted on its lane, the strategy gets LATE_ABORT, and exposure returns
       to what the model holds.
     - R1
   * - top_tb_audit_stall
     - The audit sink stops under full load and then drains slowly. Grants stop, FAIL_CLOSED verdicts with
       one-beat records appear, a monitor account is rejected too, and no record is lost.
     - R5, R11
   * - top_tb_reject_stall
     - One strategy stops its reject stream while the others send to the same sessions. The other ports never
       wait more than seven slots once their header is staged. A port's second header waits behind its staged
       one, so *n* counted from *H* can reach 14 at full load.
     - R8, R16
   * - top_tb_fill_between
     - Two orders on one position with a fill of an opposite order landing between them. The fill and the
       second order start from an even cycle at offsets of -8 to +8 cycles. The test derives both grant cycles
       from the observed last beats by the slot rule and expects an accept when the fill's report cycle comes
       first and POSITION_LIMIT otherwise, the same-slot case included. Both outcomes must occur.
     - corner case fill between orders
   * - top_tb_replace_race
     - A replace below the quantity already filled against a fill, swept over offsets of -8 to +8 cycles in
       the same way. A fill ahead gives REPLACE_BELOW_FILLED, a fill behind is held by the replace and the
       replace is accepted, then settled by a replace ack or an exchange reject. Fills racing a cancel.
     - corner case replace below filled, R2, R6
   * - top_tb_new_cancel
     - A new order followed at once by its own cancel, for an accepted and a rejected order.
     - corner case new order and its own cancel
   * - top_tb_commit
     - A limit commit swept between two orders of one port, and two commits back to back.
     - corner case commit between orders, R13
   * - top_tb_account_move
     - A commit moves the port to another account, and a replace of an order of the old account is checked
       against the old account's limit and mode.
     - second review case 2
   * - top_tb_report_hold
     - A stream of cancels of one order does not hold a fill. A rejected replace with a fill in the same or a
       nearby slot holds the fill for one window, and a second replace gets REPLACE_HELD. The order is then
       cancelled while its replace is unanswered, so its record stays until the replace is answered.
     - second review case 3, R6
   * - top_tb_tables
     - Position set full with a free swept around the order that needs the way, seventeen tokens in one index
       bucket pair, more orders than records.
     - R3, INDEX_FULL, RECORDS_FULL
   * - top_tb_kill
     - The global kill pin swept around an order of a monitor account, and a session kill pin.
     - R11, kill pin timing
   * - top_tb_feed_port
     - An update without ``tlast`` is held on the feed port through random traffic, then ended, followed by
       wrong types, one-beat and three-beat messages, and two updates of an instrument that is not placed.
       ``MALFORMED_FEED`` must count each malformed message and ``FEED_UNKNOWN`` the two updates, and no
       price changes. ``ref_tready_o`` must be high in cycle 0.
     - feed port framing
   * - top_tb_dup_next_slot
     - Two ports send a new order for one key in the same cycle, so they are granted in consecutive slots.
       One is accepted and the other gets DUP_TOKEN.
     - model checking, duplicate token in the next slot
   * - top_tb_reuse_after_free
     - A full fill frees a key and a new order for the key follows 1 to 4 cycles behind it, reaching the order
       cycle right after the fill's report cycle. The new order is accepted.
     - model checking, reuse after free
   * - top_tb_fill_races_cancel
     - A full fill in the report cycle of a cancel's slot and of the next slot. The cancel is accepted, the
       fill closes the order, a new order for the key gets DUP_TOKEN until the exchange rejects the cancel,
       and is accepted after.
     - model checking, fill racing a cancel
   * - top_tb_two_misses_one_set
     - Two accounts send new orders for two positions of one set with one free way, in consecutive slots.
       One is accepted and the other gets POSITION_SET_FULL.
     - model checking, two misses into one set, R3
   * - top_tb_hold_bound
     - Four ports send replaces and cancels of one order for 300 cycles, one grant in every order cycle, while
       a fill for it arrives. The owner's replaces are at the filled quantity, so they show REPLACE_HELD while
       the fill waits. The next report on the session finishes within 22 cycles of the fill.
     - model checking, hold bound
   * - top_tb_reject_new_replace_pending
     - An exchange reject of a new order with a replace pending closes it. Its key gives DUP_TOKEN and
       REPLACE_PENDING until the replace is answered, which frees the record, and a late replace ack changes
       nothing.
     - model checking, reject of a new order with a replace pending
   * - top_tb_settle_close
     - A replace reject, and a replace ack, that leave no leaves close the order while a cancel is pending.
       Its exposure is released at once and the record is freed by the cancel's answer.
     - order life, close with a cancel pending
   * - top_tb_frees_back_to_back
     - Eight orders, one per session, closed and freed in consecutive report cycles by fills, cancel acks
       and unsolicited cancels, three rounds, with ``LIVE_ORDERS`` read after each.
     - record free rate
   * - top_tb_cancel_account
     - A new order from another port for a live key, followed 0 to 3 slots later by a cancel from the owner.
       The new order gets DUP_TOKEN, and the cancel's audit record carries the owner account's credit used.
     - account of a cancel
   * - top_tb_record_read
     - The first order after reset takes record pointer 0, and ``RECORD`` 0 reads back its fields and its
       walker entry.
     - record layout
   * - top_tb_session_fills
     - On every session, a partial fill and then a completing fill of one order back to back with the
       completing fill of a second order. Both orders are freed.
     - fills on every report port
   * - top_tb_walker_sweep_interleaved, top_tb_walker_sweep_blocks, top_tb_walker_sweep_runs
     - Every record holds a live order, and a global kill by register cancels them all with every session
       ready and acking each walker cancel as it arrives. The layouts put the sessions order by order, in eight
       blocks, and in runs of 1/64 of the table repeated eight times (512 orders at full size). Each prints the
       cycles from the kill to the last beat of the last walker cancel and fails past 36,000 scaled to the table
       size (1,125 cycles for 1,024 records).
     - mass cancel target, R4, S4, V1
   * - top_tb_walker_sweep_session, top_tb_walker_sweep_account
     - The runs layout under a session kill of session 6 and under an account kill of account 3. Only the
       target's orders get cancels.
     - session and account kill
   * - top_tb_walker_join
     - Random traffic with fills. Account 1 is killed, then account 2 while the walker runs, then account 1
       again, then session 5.
     - kill while the walker runs, V3
   * - top_tb_walker_join_slots
     - Account 1's orders hold the walker on four stalled lanes. An order of account 2 is sent 0 to 23 cycles
       before account 2 is killed, so it is accepted in each of the slots before the kill or rejected after it.
       Every accepted one gets its cancel.
     - V3, S1
   * - top_tb_walker_second_pass, top_tb_walker_cancel_reject
     - The sessions reject 40 % of the walker cancels in random traffic. In the directed test, strategy cancels
       pending at the kill are rejected by the exchange after the first pass, and the walker cancels their
       orders in another pass.
     - second pass, M2
   * - top_tb_walker_reports
     - Random traffic with many fills, unsolicited cancels and strategy cancels, through two account kills.
     - reports and strategy cancels landing on swept orders
   * - top_tb_walker_pins
     - In random traffic, a kill by the global register, a session register, an account mode, the global pin
       and a session pin in turn, each cleared before the next.
     - kill by pin and register
   * - top_tb_walker_race
     - Each port cancels its own orders in pointer order and the global kill lands while the cancels flow, so
       the walker overtakes them. Both outcomes of the race must occur.
     - strategy cancel against a walker cancel
   * - top_tb_walker_stalled_lane
     - Lane 2 is stalled, session 2 is killed with orders still waiting for the lane, fills close the swept
       orders, and new orders of sessions 4 and 5 reuse their pointers. Every new order is then accepted by
       its own strategy's cancel, and every walker cancel leaves after its order.
     - V4, S1
   * - top_tb_walker_reset
     - Reset in the middle of a sweep of a full table, then a sweep by the global kill pin after it.
     - reset during a sweep
   * - top_tb_walker_join_s33, top_tb_walker_pins_s33
     - top_tb_walker_join and top_tb_walker_pins on seed 33, the seed on which each first showed its fault.
       ``otab_walker_sets`` covers the order table fault at unit level.
     - lane order after a kill event, order table assertions under a sweep

``make soak`` runs 60,000 random messages on the small build and a smoke test and 40,000 random messages on the
full-size build. It also runs the five walker sweeps on the full-size build (512 accounts, 8,192 instruments,
16,384 positions, 32,768 records), as ``make soak-walker``, because filling 32,768 orders through the strategy
ports takes too long for CI. The CI runs of the same sweeps use the small build with 1,024 records.

Walker unit testbench
---------------------

``dv/unit/walker`` drives ``lpw_walker`` alone. The testbench keeps its own record table with the order bit
and walker bit of every pointer, forms record writes as the order table does (announcing each key in the two
cycles before its write), models each lane as a 16-entry cancel queue that starts one cancel every five
cycles, and lets the sessions answer the cancels one per report slot. Its checker tests every entry the walker
reads against the read-check rule of the specification (a set in the cycle after the check exactly when the
order is live, of the lane's session, without a cancel pending, targeted and without an op of its key in its
last two pipeline cycles), checks every set against its own table, matches the cancels leaving each walker
queue against the sets in order, and checks when the walker is idle that every live order of a killed target
has a cancel pending.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Stimulus
     - Covers
   * - walker_random
     - A global kill held through reset, then twenty rounds of global, session and account kills on a
       half-full table with random fills, closes, strategy cancels and exchange rejects, stalled lanes, a
       second target joining and kills cleared while the walker runs.
     - spec overlaps, M2
   * - walker_join
     - Account 1 killed with lane 0 stalled, then an order of account 2 accepted in each of the twelve cycles
       before account 2 is killed. Each gets its walker cancel.
     - V3
   * - walker_reuse
     - Session 0 killed with its lane stalled while its orders are closed and freed and new orders of other
       sessions take their pointers. No new order has a cancel pending at the end.
     - V4
   * - walker_repass
     - A global kill where the sessions reject half of the walker cancels. The walker makes further passes
       until every order has a cancel pending.
     - M2
   * - walker_reset
     - Reset while a global kill sweep runs with a lane stalled. No cancel leaves after reset, and a session
       kill on a new table afterwards is complete.
     - reset in mid-sweep
   * - walker_sweep_interleaved, walker_sweep_blocks, walker_sweep_runs
     - 32,768 orders at full size, sessions interleaved, in blocks of 4,096 and in runs of 512, a global kill,
       every cancel acked as it leaves its lane. The cycles from the kill to the last beat of the last cancel
       are printed and must stay within 36,000.
     - R4, S4, V1

Cover points
------------

The tests print, and the directed tests require, the following:

* every reason code from 1 to 34 seen in a verdict, and LATE_ABORT seen in a reject,
* *n* > 0 and *n* = 0, and the hold bit set and clear (both phases of *H*),
* a free-lane message and a message queued behind another on its lane,
* the fill-between, replace-race, commit and kill-pin sweeps reaching both outcomes,
* a report held by a replace, and REPLACE_HELD,
* fail closed entered and left,
* a time-base record at the first verdict after reset.

Not covered
-----------

* No top-level test sends a valid feed update or reads a table under full load yet. Feed updates are checked
  by the feed unit tests (``feed_random``, ``feed_random_s2``), the slot left empty for a readback by
  ``msgpath_arb_readback``, and the readback bound by an assertion in ``lpw_top`` that holds in every top-level
  test.
* The random walker tests send no strategy cancel or replace of an order whose target is killed. Until its
  walker cancel shows, the model cannot tell whether a report that closed such an order came before the
  walker's set, which keeps the record in the design, so a cancel of the key could get UNKNOWN_TOKEN or
  CANCEL_PENDING. top_tb_walker_race covers strategy cancels against the walker without reports.
* The model does not predict the cycle of a walker cancel. It accepts a walker cancel for an order whose kill
  was cleared before the read, and one for an order that a report closed before the read, when the design may
  have set its cancel pending first.
* The layouts of ``ACCOUNT_ST`` and ``POSITION`` are open in the specification. The testbench reads credit used
  from bits [62:0] of ``ACCOUNT_ST`` and long, short and live from bits [63:0], [127:64] and [143:128] of
  ``POSITION``.
* The model-checking case of a replace held on a stalled lane when its account is killed is covered for new
  orders only (top_tb_walker_stalled_lane).
