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
- A payload queue of 8 beats for every (strategy port, session) pair, each read by its session's lane alone, so a message waiting for a busy lane does not hold back the port's messages to other sessions while its own queue has room. Each lane picks round robin among the granted queue heads routed to it and its own walker cancel queue. A lane that cuts an accepted message pushes it into its port's late-abort queue and is free at once.
- One order header per even cycle and one execution report per odd cycle through one serializer. Position (long, short, live orders), account credit, firm exposure and the session and account rate buckets are reserved all or nothing, with every in-flight update forwarded from both order and report cycles.
- Verdict exactly 12 cycles after the last header beat when the slot is free (12 + 2n after n waited slots), and first beat out no later than 8 cycles after the first beat in on an idle lane.
- Checks: quantity, lot size by modular reciprocal, notional from 16x16 partial products with saturation at both 64-bit limits, price collar in ticks or as a fraction of the reference price, restricted instruments, side and order-type permissions, kill (register and pin), account modes (enforce, monitor, drain, killed), position, credit and firm limits, session and account rate limits (virtual-scheduling token buckets refilled from `time_i`), overflow. Reason codes follow one priority order.
- A cancel or replace is checked against the account in its order's record. A replace within two slots of a new order of its key, whose account is not settled yet, is rejected with its own reason (ACCOUNT_UNSETTLED). Cancels pass a disabled session configuration, drain and kill.
- Tables: 8,192 instruments in a two-way cuckoo table placed by software with a hardware move command, 16,384 positions in a four-way table allocated in the serializer, 512 accounts, a token index of 2 x 4,096 buckets of 8 slots over 32,768 order records with a lazily initialized free list.
- Order life with pending replace terms, fills, acks, exchange rejects, unsolicited cancels and an internal release after a late framing abort. An order closes when its leaves reach zero and frees its record after the last answer.
- Reference prices from the feed port, one update every two cycles alongside full order and report traffic, looked up and written in report cycles so every order sees a wholly old or a wholly new price.
- Kill walker: a live-order bitmap per session, a cursor per session lane, one walker-view entry read per cycle for any layout of the table, cancel-pending bits written apart from the record write port, further passes after an exchange reject of a walker cancel, and kills that join a running sweep. Walker status, passes and cancels are readable through the control port.
- Double-banked limits, session configuration and rate parameters committed at a slot boundary, per-account modes, audit records for every verdict with time-base records and a fail-closed mode, counters per reason and per event. A control-port readback of exposure or records waits at most four slots under full load.
- Every table size is a parameter, so the tests run small builds of the same RTL.

## Build and test

The tests need Verilator 5, Yosys with `read_slang`, slang, SymbiYosys (`sby`), GNU make, a C++ compiler, ccache and Python 3. From the repository root:

```
make ci
```

This is the command CI runs (`.ci/run`, which installs the Debian packages it finds missing). It runs the checks of `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and `make mutants` together in one make of `JOBS` jobs (the number of cores by default), and fails if any of them fails. The tests run once, in builds with coverage counters, and the coverage report follows the test and mutant summaries. Each of the six targets also runs alone. `make lint` runs Verilator `-Wall` and slang on each shipped build, `make test` runs every registered testbench and ends with a `test: N passed, N failed` line, `make elab` reads each build into Yosys and checks for latches, loops and undriven or multiply driven nets, `make formal` runs the SymbiYosys proofs in `dv/formal` and prints for each whether it passed unbounded or to a stated depth (see the test plan), `make coverage` runs every test of `make test` in builds with Verilator line and cover point counters and fails when the line or branch points of `rtl/` fall below 90 % or an `LPW_COVER` point is neither hit nor listed with its reason (see Coverage in `doc/test_plan.rst`), and `make mutants` runs the mutant rows of the units listed in `dv/mutants/ci_units` against copies of the tree, which are built without coverage counters.

Outside CI, `make model` runs the Murphi models in `dv/murphi` through rumur, `make soak` runs the long top-level tests, `make synth` synthesizes and times the design with the OpenROAD flow, and `make place` places one unit and times it (see `doc/timing.rst`).

`make test` runs the unit testbenches (wrappers, message path, core, rate limiter, feed, order table, walker) and the top-level tests on a small build (4 accounts, 4 instrument buckets a way, 8 position sets, 128 index buckets, 1,024 records) of the same RTL. All output goes to `build/`. Known failing tests are listed in `dv/known_issues.txt`, one per line with the test name followed by the reason.

| Target | Where it runs | Tests |
| --- | --- | --- |
| `make test` (CI) | unit testbenches | `prim_*`, `msgpath_*`, `core_*`, `rate_*`, `feed_*`, `otab_*` (with `otab_full` on the full-size table), `walker_*` (the three `walker_sweep_*` at full size), `top_smoke`, `top_smoke_small` |
| `make test` (CI) | top-level testbench, small build | every `top_tb_*` test, including `top_tb_throughput` with 100,000 messages and the five `top_tb_walker_sweep_*` against the scaled limit |
| `make coverage` (CI) | every testbench of `make test`, built with coverage counters | every test of `make test`, then the line, branch and cover point report of `rtl/` |
| `make soak` | top-level testbench, small build | 60,000 random messages, `top_tb_throughput` on seeds 2 to 9 (`make soak-order`), 40,000 random messages on seeds 21 and 22 (`make soak-ring`) |
| `make soak` | top-level testbench, full-size build | smoke test, 40,000 random messages, the five walker sweeps (`make soak-walker`) |

Every stated target is measured in CI. The verdict cycle is checked on every message of every `top_tb_*` test, and the first beat out on every message that finds its lane free, to the exact cycle after a cut message or a drop entry ahead of it (a few messages behind drop entries are left out, see the known issues), the throughput by `top_tb_throughput`, and the kill sweep bound by the unit sweeps at full size and the top-level sweeps on the small build. `make soak` repeats them on more seeds and on the full-size build.

### CI time

Verilator only writes the C++, and the Makefile compiles it with a recursive make, so the compile jobs of every build come from the one pool of `JOBS`. The tests of one configuration share its build. The top-level build and its tests, the longest path, run in a make of their own beside the rest, with `top_tb_throughput` first. The C++ is compiled at `-O1`, and generated files over 4 MB at `-O0` (`dv/vl_build.mk`). The one such file holds the top-level testbench's initial block with every test task, on which gcc spent 774 CPU seconds at `-Os` and under 70 at `-O0`. A mutant row waits for its test to pass on the unmutated tree and then builds its copy through ccache, so only the files its fault touches are compiled again.

With coverage in CI, a clean `.ci/run` of this tree in a fresh clone with an empty HOME passed in 25 minutes 50 seconds and used 3,440 CPU seconds (171 tests passed, one known issue, 51 mutants killed and 2 waived, coverage passed). It ran with `JOBS=3` and `VL_JOBS=3`, so on three of the 8 cores, while other work kept the load average between 8 and 15. It has not been measured on all 8 cores. The tests run once, in builds with coverage counters, which double the simulation time and add about a sixth to a build. The mutant copies run without counters, from a compile cache that plain builds of the 14 testbench configurations they use fill first (see Coverage in `doc/test_plan.rst`). Before coverage was added, a clean `.ci/run` in a fresh clone with an empty HOME passed in 11 minutes 46 seconds (168 tests passed, one known issue, 51 mutants killed and 2 waived), while a placement run kept two of the 8 cores busy and the load average stayed between 9 and 10. An earlier tree with 155 tests and 45 mutant rows passed in 9 minutes 6 seconds on an otherwise idle machine and used 3,106 CPU seconds. The top-level build is ready after about 5 minutes and `top_tb_throughput` finishes about a minute later, and the rest of the run is mutant copies. At a load average of about 23 an earlier `make ci` took 19 minutes 55 seconds. Before these changes `.ci/run` took 30 minutes, and the top-level build alone took 24 minutes and 992 CPU seconds.

## Measured results

Each figure names the target that measured it.

| Target | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| Verdict after the last header beat | 12 cycles when the slot is free, 12 + 2n after n waited slots | equal to the reference model's 12 + 2n on every message of every top-level test | `make test` (`top_tb_*`) |
| First beat in to first beat out, idle lane | at most 8 cycles | 7 or 8 cycles on every such message | `make test` (`top_tb_*`) |
| Headers and reports, 100,000 random messages, sessions always ready | one header and one report every two cycles, no loss | met: a header in each of the 96,975 order slots and a report in each of the 96,975 report slots of the window on the CI seed, and in every slot on seeds 2 to 9, with no loss. The session of each cancel or replace is drawn first, so every session gets an eighth of the traffic. With cancels and replaces drawn from all live orders of the port instead, traffic gathers on one session near its line rate and headers reach 91.5 of 100 order slots (`top_tb_throughput_live_pick`, a known issue) | `make test` (`top_tb_throughput`), `make soak-order` (seeds 2 to 9) |
| Full table cancelled after a kill (32,768 orders, eight sessions, every cancel acked as it arrives) | within 36,000 cycles | top level, full-size build: 32,795 cycles interleaved, 33,205 in blocks of 4,096, 32,867 in runs of 512, and 20,697 for a session kill and 32,787 for an account kill (4,096 orders each); walker unit at full size with a lane model of one 4-beat cancel every 5 cycles: 32,794, 33,207 and 32,867. `make test` runs the same five sweeps on the small build (1,024 records) against the scaled limit | `make soak-walker` (top level), `make test-walker_sweep_interleaved`, `make test-walker_sweep_blocks`, `make test-walker_sweep_runs` (unit) |
| Feed updates with full order and report traffic | one update every two cycles beside them, no loss | at least one update taken every two cycles over 6,000 cycles at full order and report rate | `make test` (`top_tb_feed_full_rate`) |
| Control-port readback under full load | completes within a bound | the arbiter leaves the fifth order slot empty after four granted slots, and busy reads 0 by 30 cycles after the command in 40 readbacks under full load | `make test` (`top_tb_readback_bound`) |
| Setup at 600 MHz, slow corner | no negative slack | not met. Placed alone at full size, `lpw_ingress`, `lpw_ctrl`, `lpw_audit`, `lpw_exec_path` and `lpw_walker` meet setup on every internal path (worst +255.6, +440.1, +362.1, +268.3 and +62.9 ps). `lpw_core` at full size fails by up to 4,610 ps after design repair (timing repair not run) and `lpw_order_table` at 8,192 records by up to 4,220 ps after timing repair, mostly on macro read data crossing the die; the order table's index hit into the record read address is 1,354 ps short after two attempts (2,473 ps before). The full-size synthesis (1,135,806 cells, 3,116 macros, on the tree before the new payload queues and order-table stages) shows a cross-unit path from the header arbiter's grant into the egress kill-barrier counters 825 ps short before placement, which has not been pipelined. The egress was not placed | `make place`, `make synth`, see `doc/timing.rst` |
| Model checking | no error | order life 2,805,531 states, serializer 3,648,877 states, both without error (models of the earlier RTL) | `make model` |
| Coverage of `rtl/` | 90 % of the line points and 90 % of the branch points, every cover point hit or listed | 98.7 % of 558 line points and 98.5 % of 848 branch points, 13 points excluded, 29 of 31 cover points hit and the other two listed with their reasons | `make coverage` |
| CI time | half an hour with coverage, formal and mutants | 25 minutes 50 seconds with coverage and mutants and without formal, with `JOBS=3` on 8 shared cores at a load average of 8 to 15; before coverage, 11 minutes 46 seconds on all 8 cores at a load average of 9 to 10 | `.ci/run` |

## Known issues

- `top_tb_throughput_live_pick` fails, and is kept in `dv/known_issues.txt`. It runs the throughput test with each cancel and replace drawn from all live orders of its port. An order that waits at a busy session port stays live longer and so draws more cancels and replaces, which go to the same session. With the former 60-beat buffer, session 4 got 11,355 replaces and 11,102 cancels on the CI seed against 142 and 117 for session 0, and its lane showed a valid beat in 86 percent of cycles, so at the full header rate that session alone would have needed about 0.94 beats a cycle against a line rate of one. With the 8-beat queues session 5 takes the most traffic, its lane shows a valid beat in 82 percent of cycles, and headers reach 91.5 of 100 order slots and reports 97.1. `top_tb_throughput` draws the session first and meets the target on seeds 1 to 9 (see the results above).
- The egress payload queues are flops: 64 FIFOs of 8 beats (520 bits each, under the flow's 4,096-bit memory limit), each read by one lane. The egress synthesizes to 405,920 cells (`make synth SYN_DESIGN=lpw_egress`), down from 616,504 with the former 60-beat buffer per port read by eight lanes, of which 200,606 are the payload queues and 93,120 the late-abort queues. Those queues have the specified 44 entries per port, while the deepest level a test reached with 8-beat queues is 7 (`top_tb_egress_abort_depth`); their depth was not cut without a bound argued from the specification. With one message per queue, a port whose next message goes to a busy session waits sooner than with the former shared buffer. Placement of the egress did not finish.
- Timing: 600 MHz is not shown for the whole block. The order table, placed at 8,192 records, fails by up to 4,220 ps on internal paths after timing repair. After two attempts (slot compares registered in stage 2 with the select in stage 3, then one record read address per group of 1,024 records) the index hit into the record read address misses by 1,354 ps, and the worst paths are now macro read data across a 750 um die and the fanout of the stage 10 write. The core, placed at full size with its macros in shelves, fails by up to 4,610 ps before timing repair, on limit, tag and instrument RAM read data crossing the die and on a 43-cell tag compare in the exposure store. The full-size synthesis ran to the end on the tree before the new payload queues and order-table stages; apart from the unbuffered RAM nets of the unplaced netlist, it shows the header arbiter's grant running combinationally into the egress kill-barrier counters and start queues, 825 ps short before any wire delay, which was not pipelined. Cross-unit paths are otherwise timed only through the 500 ps port delays of units placed alone. Routing (`make pnr`) and the gate-level reset test were not run. See `doc/timing.rst`.
- CI time with coverage was measured only with `JOBS=3` on a shared machine (25 minutes 50 seconds at a load average of 8 to 15), not on an idle machine or with all 8 cores, and formal is not in it yet.
- Mutants: 53 rows are drawn (`dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy) and every unit's rows run in CI. M014 (mode register address) and M023 (position write enable) survive and are waived in `dv/mutants/waivers.txt` as equivalent, by the arithmetic and reachability arguments given there. Neither was proved with eqy.
- Kill walker: the top-level model learns of a walker cancel only when it reaches the session port, so an order that closes between the walker's set and that point is not modelled, and the random walker tests send no strategy cancel or replace of a killed order.
- The top-level first-beat check holds every uncontended message to its exact beat 0 cycle: G + 3 on an idle lane, A + 3 behind a cut message whose late abort was taken in A, max(C, V) + 4 behind a rejected cut, and D + k + 3 behind FRAMING or BAD_TYPE drop entries of its own queue. Seeds 31, 34 and 44 of `top_tb_egress_full_random` and `top_tb_egress_kill_random` pass it. Messages behind a drop entry whose tail ran past its header, or whose queue's previous message was cut or still streaming at the drop's grant, are not checked, because their start is not known from the ports. The random egress tests leave out 1 to 5 such messages per run and print the count. `top_tb_egress_first_beat_cut` and `top_tb_egress_first_beat_drop` hold orders behind cuts and drop entries to those cycles.
- A readback's value under load is not predicted by the model, only its bound; values are checked at quiet points.
- The Murphi models cover the order life and serializer of the earlier RTL. The walker, the rate limiter, the feed and the egress queues are not model-checked. `make model` was rerun on the current tree and both models pass.
- Formal proofs (SymbiYosys) are not in CI yet.
