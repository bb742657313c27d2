[tasks]
proof
covers

[options]
proof: mode bmc
covers: mode cover
depth 18
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -I rtl lpw_pkg.sv lpw_exposure_pkg.sv lpw_ram_1r1w.sv lpw_exposure_rams.sv lpw_exposure_read.sv lpw_exposure_serializer.sv lpw_exposure_readback.sv lpw_exposure_store.sv lpw_exposure_check.sv lpw_exposure_fv.sv --top lpw_exposure_fv
prep -top lpw_exposure_fv
covers: chformal -cover -remove c:u_store.* c:u_store.HeldStateWrite_C %d

[files]
rtl/lpw_assert.svh ../../../rtl/lpw_assert.svh
rtl/lpw_ram_shape.svh ../../../rtl/lpw_ram_shape.svh
../../../rtl/lpw_pkg.sv
../../../rtl/lpw_exposure_pkg.sv
../../../rtl/lpw_ram_1r1w.sv
../../../rtl/lpw_exposure_rams.sv
../../../rtl/lpw_exposure_read.sv
../../../rtl/lpw_exposure_serializer.sv
../../../rtl/lpw_exposure_readback.sv
../../../rtl/lpw_exposure_store.sv
lpw_exposure_check.sv
lpw_exposure_fv.sv
