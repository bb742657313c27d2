+incdir+rtl
rtl/lpw_pkg.sv
rtl/lpw_ram_1p.sv
rtl/lpw_ram_1r1w.sv
rtl/lpw_fifo.sv
rtl/lpw_fifo_gated.sv
rtl/lpw_clock_gate.sv
rtl/lpw_sync.sv
rtl/lpw_reset_sync.sv
