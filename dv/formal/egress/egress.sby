[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL -I rtl lpw_pkg.sv lpw_fifo.sv lpw_fifo_gated.sv lpw_egress_voq.sv lpw_egress_lane.sv lpw_egress_lane_check.sv lpw_egress_formal.sv --top lpw_egress_formal
prep -top lpw_egress_formal
flatten
memory_map
opt -full

[files]
../../../rtl/lpw_pkg.sv
../../../rtl/lpw_fifo.sv
../../../rtl/lpw_fifo_gated.sv
../../../rtl/lpw_egress_voq.sv
../../../rtl/lpw_egress_lane.sv
rtl/lpw_assert.svh ../../../rtl/lpw_assert.svh
lpw_egress_lane_check.sv
lpw_egress_formal.sv
