`verilator_config

// The assertion macros sample rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET

// One file holds every macro model, named after the platform macros.
lint_off -rule DECLFILENAME -file "syn/asap7_macros.v"

// The package carries the register map and table sizes that the testbench and
// software share, so not every constant is read by the RTL.
lint_off -rule UNUSEDPARAM -file "rtl/lpw_pkg.sv"
