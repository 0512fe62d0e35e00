[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang abt_pkg.sv abt_stream_if.sv abt_warp_if.sv abt_skid.sv abt_ret.sv abt_fv_ret.sv --top abt_fv_ret
prep -top abt_fv_ret

[files]
../rtl/abt_pkg.sv
../rtl/if/abt_stream_if.sv
../rtl/if/abt_warp_if.sv
../rtl/lib/abt_skid.sv
../rtl/units/abt_ret.sv
abt_fv_ret.sv
