# Lapwing-PTR

Lapwing-PTR is an inline pre-trade risk gate for eight strategy order streams and eight exchange sessions on one 600 MHz clock. Every order header is checked at a single serialization point, where its exposure is reserved all or nothing, and the order is forwarded cut-through and aborted in place if it is rejected. Execution reports from the sessions release or move exposure in the cycles between orders. The block is written in SystemVerilog and targets the open ASAP7 flow. The ports and registers are specified in the interface specification under `doc/`.

## Build and test

The tests need Verilator 5, Yosys with `read_slang`, slang, GNU make, a C++ compiler and Python 3. From the repository root:

```
make lint test elab mutants
```

This is the command CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and slang on each shipped build, `make test` runs every registered testbench and ends with a `test: N passed, N failed` line, `make elab` reads each build into Yosys and checks for latches, loops and undriven or multiply driven nets, and `make mutants` runs the mutant rows of the units listed in `dv/mutants/ci_units` against copies of the tree. `make model` runs the Murphi models in `dv/murphi` through rumur and is not part of CI.

All output goes to `build/`. Known failing tests are listed in `dv/known_issues.txt`, one per line with the test name followed by the reason.

## Features

## Measured results

## Known issues
