# Lapwing-PTR

Lapwing-PTR is an inline pre-trade risk gate for eight strategy order streams and eight exchange sessions on one 600 MHz clock. Every order header is checked at a single serialization point, where its exposure is reserved all or nothing, and the order is forwarded cut-through and aborted in place if it is rejected. Execution reports from the sessions release or move exposure in the cycles between orders. A kill by register, pin or account mode starts a walker that cancels every live order of the target. The block is written in SystemVerilog and targets the open ASAP7 flow. The ports and registers are specified in `doc/interface.rst`.

```
 strategy 0..7 --> INGRESS --------- payload buffer per port, one queue per session ----> EGRESS lanes --> session 0..7
 (AXIS 64b)        staging, framing                                                 ^    final-beat hold  (tuser = abort)
                   header arbiter (even cycles, readback slot)        verdicts      |    walker cancel queues
                        |                                                           |         ^
                        v                                                           +--> reject streams --> strategy 0..7
                   CORE: lookup -> order checks -> serializer (exposure, rate) -----+--> AUDIT --> audit stream
                        ^  ^                             ^                                    |
 feed ----------> REFPRICE (odd cycles)                  |                                 WALKER: bitmaps per session,
 session 0..7 --> EXEC PATH (odd cycles) --> ORDER TABLE (index, records, free list, walker view) <- cursors per lane
 reports (AXIS)    staging, hold                         CTRL (AXI4-Lite): tables, banks, modes, commit, kill, counters
```

## Features

- Eight 64-bit AXI4-Stream strategy ports and eight session ports, cut-through, with the final beat held until the verdict and aborted with `tuser`. A rejected message also returns a 16-byte reject with its reason code to its strategy.
- A payload queue of 8 beats for every (strategy port, session) pair, each read by its session's lane alone, so a message waiting for a busy lane does not hold back the port's messages to other sessions while its own queue has room. The queues are flop words behind clock gates, read through a registered one-hot pointer. Each lane picks round robin among the granted queue heads routed to it and its own walker cancel queue. The grant, the walker's kill event, the reject credit and the audit space cross between the units through registers. A lane that cuts an accepted message pushes it into its port's late-abort queue, sized to the 17 entries a port can have waiting, and is free at once.
- One order header per even cycle and one execution report per odd cycle through one serializer. Every table is read at a fixed offset from the grant and its read data is registered before any compare, add or select (token index, instrument ways, reference prices and position tags in G+1, records, position state, account state and limits in G+5), and every write from the cycle of an op's RAM access until its data is usable is forwarded into it, so the verdict stays at exactly H+12. A report starts its lookup two cycles ahead of its report cycle, and one whose key is replaced by the order of its own slot is replayed from its staging. The report arbiter passes over a report whose key the oldest staged replace of a strategy port carries, while another report can take the cycle, so at full load no report cycle is lost to a replay. Position (long, short, live orders), account credit, firm exposure and the session and account rate buckets are reserved all or nothing, with every in-flight update forwarded from both order and report cycles.
- Verdict exactly 12 cycles after the last header beat when the slot is free (12 + 2n after n waited slots), and first beat out no later than 8 cycles after the first beat in on an idle lane.
- Checks: quantity, lot size by modular reciprocal, notional from 16x16 partial products with saturation at both 64-bit limits, price collar in ticks or as a fraction of the reference price, restricted instruments, side and order-type permissions, kill (register and pin), account modes (enforce, monitor, drain, killed), position, credit and firm limits, session and account rate limits (virtual-scheduling token buckets refilled from `time_i`), overflow. Reason codes follow one priority order.
- A cancel or replace is checked against the account in its order's record. A replace within two slots of a new order of its key, whose account is not settled yet, is rejected with its own reason (ACCOUNT_UNSETTLED). Cancels pass a disabled session configuration, drain and kill.
- Header staging computes the header decode, the instrument, token index and position set hashes and the port's session configuration of both banks (64 entries a bank, in flops) while the beats arrive, so the grant only selects precomputed addresses.
- Tables: 8,192 instruments in a two-way cuckoo table placed by software with a hardware move command, 16,384 positions in a four-way table allocated in the serializer, 512 accounts, a token index of 2 x 4,096 buckets of 8 slots over 32,768 order records with a lazily initialized free list.
- Order life with pending replace terms, fills, acks, exchange rejects, unsolicited cancels and an internal release after a late framing abort. An order closes when its leaves reach zero and frees its record after the last answer.
- Reference prices from the feed port, one update every two cycles alongside full order and report traffic, looked up and written in report cycles so every order sees a wholly old or a wholly new price.
- Kill walker: a live-order bitmap per session, a cursor per session lane, one walker-view entry read per cycle for any layout of the table, cancel-pending bits written apart from the record write port, further passes after an exchange reject of a walker cancel, and kills that join a running sweep. Walker status, passes and cancels are readable through the control port.
- Double-banked limits, session configuration and rate parameters committed at a slot boundary, per-account modes, audit records for every verdict with time-base records and a fail-closed mode, counters per reason and per event. A control-port readback of exposure or records waits at most four slots under full load.
- Every table size is a parameter, so the tests run small builds of the same RTL.

## Build and test

The tests need Verilator 5, Yosys with `read_slang`, slang, SymbiYosys (`sby`), eqy, GNU make, a C++ compiler, ccache and Python 3. From the repository root:

```
make ci
```

This is the command CI runs (`.ci/run`, which installs the Debian packages it finds missing). It runs the checks of `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and `make mutants` together in one make of `JOBS` jobs (the number of cores by default), and fails if any of them fails. The tests run once, in builds with coverage counters, and the coverage report follows the test and mutant summaries. Each of the six targets also runs alone. `make lint` runs Verilator `-Wall` and slang on each shipped build, `make test` runs every registered testbench and ends with a `test: N passed, N failed` line, `make elab` reads each build into Yosys and checks for latches, loops and undriven or multiply driven nets, `make formal` runs the SymbiYosys proofs in `dv/formal` and prints for each whether it passed unbounded or to a stated depth (see the test plan), `make coverage` runs every test of `make test` in builds with Verilator line and cover point counters and fails when the line or branch points of `rtl/` fall below 90 % or an `LPW_COVER` point is neither hit nor listed with its reason (see Coverage in `doc/test_plan.rst`), and `make mutants` runs the mutant rows of the units listed in `dv/mutants/ci_units` against copies of the tree, which are built without coverage counters, and decides a row that has an eqy config in `dv/mutants/proofs` by proving its copy equivalent to the original instead.

Outside CI, `make model` runs the Murphi models in `dv/murphi` through rumur, `make soak` runs the long top-level tests, `make synth` synthesizes and times the design with the OpenROAD flow, and `make place` places one unit and times it (see `doc/timing.rst`).

`make test` runs the unit testbenches (wrappers, message path, core, rate limiter, feed, order table, walker) and the top-level tests on a small build (4 accounts, 4 instrument buckets a way, 8 position sets, 128 index buckets, 1,024 records) of the same RTL. All output goes to `build/`. Known failing tests are listed in `dv/known_issues.txt`, one per line with the test name followed by the reason.

| Target | Where it runs | Tests |
| --- | --- | --- |
| `make test` (CI) | unit testbenches | `prim_*`, `msgpath_*`, `core_*`, `rate_*`, `feed_*`, `otab_*` (with `otab_full` on the full-size table), `walker_*` (the three `walker_sweep_*` at full size), `top_smoke`, `top_smoke_small` |
| `make test` (CI) | top-level testbench, small build | every `top_tb_*` test, including `top_tb_throughput` with 100,000 messages and the five `top_tb_walker_sweep_*` against the scaled limit |
| `make coverage` (CI) | every testbench of `make test`, built with coverage counters | every test of `make test`, then the line, branch and cover point report of `rtl/` |
| `make formal` (CI) | SymbiYosys on small configurations | the header arbiter's eight-slot bound (unbounded), egress framing under abort at one lane and from strategy port to session port (bounded, depth 14), exposure forwarding of the serializer with four accounts and four instruments (bounded, depth 18) |
| `make soak` | top-level testbench, small build | 60,000 random messages, `top_tb_throughput` on seeds 2 to 9 (`make soak-order`), 40,000 random messages on seeds 21 and 22 (`make soak-ring`) |
| `make soak` | top-level testbench, full-size build | smoke test, 40,000 random messages, the five walker sweeps (`make soak-walker`) |

Every stated target is measured in CI. The verdict cycle is checked on every message of every `top_tb_*` test, and the first beat out on every message that finds its lane free, to the exact cycle after a cut message or a drop entry ahead of it, the throughput by `top_tb_throughput`, and the kill sweep bound by the unit sweeps at full size and the top-level sweeps on the small build. `make soak` repeats them on more seeds and on the full-size build.

### CI time

Verilator only writes the C++, and the Makefile compiles it with a recursive make, so the compile jobs of every build come from the one pool of `JOBS`. The tests of one configuration share its build. The top-level build and its tests, the longest path, run in a make of their own beside the rest, with `top_tb_throughput` first. The C++ is compiled at `-O1`, and generated files over 4 MB at `-O0` (`dv/vl_build.mk`). The one such file holds the top-level testbench's initial block with every test task, on which gcc spent 774 CPU seconds at `-Os` and under 70 at `-O0`. A mutant row waits for its test to pass on the unmutated tree and then builds its copy through ccache, so only the files its fault touches are compiled again.

With coverage and formal in CI, a clean `.ci/run` of this tree in a fresh clone with an empty HOME passed in 25 minutes 19 seconds on all 8 cores: lint and elab passed, 254 tests passed with one known issue, 64 mutants were killed and 2 waived, the four proofs passed and coverage passed. The longest part is the bounded proof of the egress path (1,512 s), which starts at once and runs beside the tests. The tests run once, in builds with coverage counters, which double the simulation time and add about a sixth to a build. The mutant copies run without counters, from a compile cache that plain builds of the testbench configurations they use fill first (see Coverage in `doc/test_plan.rst`). Earlier trees passed in 24 minutes 34 seconds (250 tests) and 24 minutes 4 seconds (193 tests, with coverage and formal), 11 minutes 46 seconds (168 tests, before them) and 9 minutes 6 seconds (155 tests, on an otherwise idle machine).

## Measured results

Each figure names the target that measured it.

| Target | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| Verdict after the last header beat | 12 cycles when the slot is free, 12 + 2n after n waited slots | equal to the reference model's 12 + 2n on every message of every top-level test | `make test` (`top_tb_*`) |
| First beat in to first beat out, idle lane | at most 8 cycles | 7 or 8 cycles on every such message | `make test` (`top_tb_*`) |
| Headers and reports, 100,000 random messages, sessions always ready | one header and one report every two cycles, no loss | met: a header and a report in each of the 96,976 order slots of the window on the CI seed, and in every slot on seeds 2 to 9 (96,975 to 96,979 slots a run). Nothing is lost. The session of each cancel or replace is drawn first, so every session gets an eighth of the traffic. With cancels and replaces drawn from all live orders of the port instead, traffic gathers on one session near its line rate and headers reach 95.3 of 100 order slots (`top_tb_throughput_live_pick`, a known issue) | `make test` (`top_tb_throughput`), `make soak-order` (seeds 2 to 9) |
| Full table cancelled after a kill (32,768 orders, eight sessions, every cancel acked as it arrives) | within 36,000 cycles | top level, full-size build: 32,795 cycles interleaved, 33,205 in blocks of 4,096, 32,867 in runs of 512, and 20,697 for a session kill and 32,787 for an account kill (4,096 orders each); walker unit at full size with a lane model of one 4-beat cancel every 5 cycles: 32,794, 33,207 and 32,867. `make test` runs the same five sweeps on the small build (1,024 records) against the scaled limit | `make soak-walker` (top level), `make test-walker_sweep_interleaved`, `make test-walker_sweep_blocks`, `make test-walker_sweep_runs` (unit) |
| Feed updates with full order and report traffic | one update every two cycles beside them, no loss | at least one update taken every two cycles over 6,000 cycles at full order and report rate | `make test` (`top_tb_feed_full_rate`) |
| Control-port readback under full load | completes within a bound | the arbiter leaves the fifth order slot empty after four granted slots, and busy reads 0 by 30 cycles after the command in 40 readbacks under full load | `make test` (`top_tb_readback_bound`) |
| Setup at 600 MHz, slow corner | no negative slack | not met. Placed alone through the limited timing repair (worst 1% of failing endpoints, see `doc/timing.rst`), the core of the tree before the changes below at 256 accounts, 512 buckets and 1,024 position sets fails by up to 1,397.6 ps on internal paths (the replace flag into the serializer and its write-back register into its forwarding), and the egress at full size by up to 752.2 ps (the late-abort pick); with the egress changes below it places at -568.4 ps internal and 7,761 failing endpoints against 19,379, the late-abort pick and the reject stream meet, and the worst paths run from a lane request's beat queue level through the lane pick. The order table at 128 buckets and 8,192 records failed by up to 2,323.9 ps after detailed placement on an earlier tree. The RTL was then changed for these paths, and the unplaced netlists of the changed units give: order table every internal path met (was -185.1 ps), core -173.6 ps in the serializer and -210.0 ps on the write-back loop (was -450.0 ps), egress every internal path met (+240.3 ps) with -117.3 ps from `verdict_i` under the 500 ps input delay. The changed core and order table were not placed, and the full-size synthesis was last run on the tree before these changes (core -1,321.5 ps, order table -183.2 ps). `lpw_ingress`, `lpw_ctrl`, `lpw_audit`, `lpw_exec_path` and `lpw_walker` met setup on every internal path when placed alone on earlier trees | `make synth`, `make place`, see `doc/timing.rst` |
| Model checking | no error | order life 2,805,531 states; serializer 4,283,187 states (455 s) and its variants with two tokens in one bucket (136,340), a release with replaces of its key (209,429) and reports ahead of an insert (108,349); all without error | `make model` |
| Coverage of `rtl/` | 90 % of the line points and 90 % of the branch points, every cover point hit or listed | 99.3 % of 705 line points and 98.9 % of 1,092 branch points, 13 points excluded, 42 of 44 cover points hit and the other two listed with their reasons | `make coverage` |
| Formal proofs | decided, a bounded proof with its depth | header arbiter bound unbounded (4 s); egress framing at one lane bounded to depth 14 (663 s) and from strategy port to session port bounded to depth 14 (1,512 s); exposure forwarding bounded to depth 18 (353 s) | `make formal` |
| CI time | half an hour with coverage, formal and mutants | met: 25 minutes 19 seconds for a clean run in a fresh clone with an empty HOME on all 8 cores (see CI time above) | `.ci/run` |

## Known issues

- One top-level test fails on the RTL and is kept in `dv/known_issues.txt`. `top_tb_throughput_live_pick` draws each cancel and replace from all live orders of its port, so traffic gathers on a busy session near its line rate, and headers reach 95.3 of 100 order slots on the CI seed. `top_tb_throughput` draws the session first, and it fills every order slot and every report slot on the CI seed and on seeds 2 to 9 (`make soak-order`).
- The RTL follows the retimed schedule, with two items of the plan left open: the record RAM has 66 tiles in its largest macro group at full size, over the planned 64 (`syn/macro_groups` counts them and fails on it; it is not called from the Makefile), and at the order table's lookup entry an op's key is still compared with the stage 10 write in the same cycle, which would need the key a cycle earlier from the header staging.
- Timing: 600 MHz is not shown for the whole block. The changes of the last round (per-cluster copies of the index compares for the record groups, a registered report write and local phase copies in the order table; forwarding selects registered in serializer cycle 1 and pre-summed high halves in the core; registered operands ahead of the notional and collar multipliers and a bank copy with its own write strobes; registered late-abort room and descriptor, start queue heads and reject stream heads in the egress) were measured on the unplaced netlists of their units. There the core still misses by up to 317.4 ps: the write flag of the serializer's write-back register gates the data of every reader and reaches them through one net, and the order table's view enters serializer cycle 1 through logic on both sides. Of the changed units only the egress was placed again (-568.4 ps internal, from a lane request's beat queue level through the lane pick); the placed core figures are of the tree before these changes, both after a timing repair limited to the worst 1% of failing endpoints, and the changed order table was not placed. Routing (`make pnr`), clock tree synthesis of the 512 clock gates of the payload queues and the gate-level reset test were not run.
- The late-abort queue holds 17 entries, a bound derived from the reject credit rule and the order in which a port moves its beats (see egress faults in `doc/interface.rst`). `top_tb_late_abort_bound` drives it to 8 + k entries with k rejects ahead of the cuts, up to 15, and the test plan gives a hand argument, not checked by a tool, that no legal stimulus reaches more than 15.
- Formal: the egress framing proof was unbounded on the earlier lane and is bounded to depth 14 on the lane that takes beat 0 in its start cycle, because abc pdr no longer decides it. The exposure proof is bounded to depth 18 and builds each 32-bit data half from a few free bits; the core tests run the same checker on full-width values.
- The exposure store returned a stale position word to the order behind a position readback that followed an allocating order. The formal proof found it and the store is fixed. `top_tb_readback_alloc` places the case at the top level, a `POSITION` readback in the order slot right behind the allocating order and the next order of the position in the slot after it, and passes on the fixed store (8 such placements in each of its two limit cases). It was not run on the store before the fix. Its load variants (`top_tb_readback_alloc_load_s71`, `_s72`) reach the same placement 4 and 7 times in 64 rounds under full load and pass on this tree.
- The report arbiter passes over a report or release that a replace granted in the next order cycle could replay, at most 7 times, so that a replay does not leave a report cycle empty (report arbiter and report hold in `doc/interface.rst`). Every top-level test except `top_tb_throughput_live_pick` passes with the rule in the RTL and in the model, 143 of the 144 run one by one with `make test-NAME`.
- Mutants: 67 rows (`dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy) and every unit's rows run in CI. M042 (the walker's pass length cast) had left the table with its waiver when its line was only reworded, and it is back as an extra row with its own fault on the line that loads the pass length. M014 (mode register address) and M042 survive their tests and are proved equivalent to the design by eqy (`dv/mutants/proofs`). M023 (position write enable) survives and is waived in `dv/mutants/waivers.txt` as equivalent, by the argument given there, because the sequential proofs we tried did not finish in the time a mutant row may take (see Mutants in `doc/test_plan.rst`). Rows whose lines the retiming rewrote were drawn again from the changed lines, and the draw no longer takes the argument lines of assertion macros, after a row drawn on an assertion survived. M030, M043 and M069 left the table when the timing changes removed their lines, and eight rows (M078 to M085) were drawn from the changed lines of the egress, the order table and the core. The CI run above was made before M042 came back and the two proofs were added.
- Kill walker: the walker's set cycle cannot be seen at the ports, so the model settles an order closed while the set was possible from later evidence (the audit record of a cancel or replace of its key, a walker cancel, or an idle walker). `LIVE_ORDERS` is compared only at quiet points.
- The specification leaves open the state code of a closed record that waits for an answer, the new terms of a record with no replace pending and the fields of a free position way in a readback; the tests leave these out.
- Coverage: two cover points are not hit and are listed in `dv/coverage/cover_points.txt`: `BackToBack_C` in the feed cannot occur, and `PassLimitReached_C` in the execution path (a report passed over seven times) is not reached, because no test holds a replace of a report's key staged for seven slots while other reports are clear, so no test exercises the report arbiter's pass limit. `VoidLate_C` in the order checks is now hit with the retimed order table, and which tests reach it was not traced.
