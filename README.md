# Lapwing-PTR

Lapwing-PTR is an inline pre-trade risk gate for eight strategy order streams and eight exchange sessions on one 600 MHz clock. Every order header is checked at a single serialization point, where its exposure is reserved all or nothing, and the order is forwarded cut-through and aborted in place if it is rejected. Execution reports from the sessions release or move exposure in the cycles between orders. The block is written in SystemVerilog and targets the open ASAP7 flow. The ports and registers are specified in `doc/interface.rst`.

```
 strategy 0..7 --> INGRESS ------- payload FIFOs --------------------------> EGRESS --> session 0..7
 (AXIS 64b)        staging, framing                                     ^    lanes,     (tuser = abort)
                   header arbiter (even cycles)          verdicts       |    final-beat hold
                        |                                 in V          |
                        v                                               +--> reject streams --> strategy 0..7
                   CORE: lookup -> order checks -> exposure serializer -+--> AUDIT --> audit stream
                        ^            ^                  ^
 session 0..7 --> EXEC PATH (odd cycles) --> ORDER TABLE (index, records, free list)
 reports (AXIS)    staging, hold                                   CTRL (AXI4-Lite): tables, banks, modes,
                                                                   commit, kill, counters
```

## Features

- Eight 64-bit AXI4-Stream strategy ports and eight session ports, cut-through, with the final beat held until the verdict and aborted with `tuser`. A rejected message also returns a 16-byte reject with its reason code to its strategy.
- One order header per even cycle and one execution report per odd cycle through one serializer. Position (long, short, live orders), account credit and firm exposure are reserved all or nothing, with every in-flight update forwarded from both order and report cycles.
- Verdict exactly 12 cycles after the last header beat when the slot is free (12 + 2n after n waited slots), and first beat out no later than 8 cycles after the first beat in on an idle lane.
- Checks: quantity, lot size by modular reciprocal, notional from 16x16 partial products with saturation at both 64-bit limits, price collar in ticks or as a fraction of the reference price, restricted instruments, side and order-type permissions, kill (register and pin), account modes (enforce, monitor, drain, killed), position, credit and firm limits, overflow. Reason codes follow one priority order.
- Tables: 8,192 instruments in a two-way cuckoo table placed by software with a hardware move command, 16,384 positions in a four-way table allocated in the serializer, 512 accounts, a token index of 2 x 4,096 buckets of 8 slots over 32,768 order records with a lazily initialized free list.
- Order life with pending replace terms, fills, acks, exchange rejects, unsolicited cancels and an internal release after a late framing abort. An order closes when its leaves reach zero and frees its record after the last answer.
- Double-banked limits and session configuration committed at a slot boundary, per-account modes, audit records for every verdict with time-base records and a fail-closed mode, counters per reason and per event.
- Every table size is a parameter, so the tests run small builds of the same RTL.

Not yet built (the specification defines them): the rate limiter, the reference price feed port and the kill walker with mass cancel.

## Build and test

The tests need Verilator 5, Yosys with `read_slang`, slang, GNU make, a C++ compiler and Python 3. From the repository root:

```
make lint test elab mutants
```

This is the command CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and slang on each shipped build, `make test` runs every registered testbench and ends with a `test: N passed, N failed` line, `make elab` reads each build into Yosys and checks for latches, loops and undriven or multiply driven nets, and `make mutants` runs the mutant rows of the units listed in `dv/mutants/ci_units` against copies of the tree. `make model` runs the Murphi models in `dv/murphi` through rumur, `make soak` runs the long top-level tests and `make synth` synthesizes and times the design with the OpenROAD flow. These three are not part of CI.

All output goes to `build/`. Known failing tests are listed in `dv/known_issues.txt`, one per line with the test name followed by the reason.

## Measured results

## Known issues
