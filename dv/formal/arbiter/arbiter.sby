[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -DFORMAL -I rtl lpw_pkg.sv lpw_hdr_arbiter.sv lpw_hdr_arbiter_check.sv lpw_arbiter_formal.sv --top lpw_arbiter_formal
prep -top lpw_arbiter_formal

[files]
../../../rtl/lpw_pkg.sv
../../../rtl/lpw_hdr_arbiter.sv
rtl/lpw_assert.svh ../../../rtl/lpw_assert.svh
lpw_hdr_arbiter_check.sv
lpw_arbiter_formal.sv
