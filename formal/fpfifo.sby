[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang abt_pkg.sv abt_secded_pkg.sv abt_stream_if.sv abt_fpfifo_if.sv abt_secded_enc.sv abt_secded_dec.sv abt_fv_ram_1r1w.sv abt_reg_copies.sv abt_reg_copies_chk.sv abt_fpfifo.sv abt_fv_fpfifo.sv --top abt_fv_fpfifo
prep -top abt_fv_fpfifo

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/if/abt_stream_if.sv
../rtl/if/abt_fpfifo_if.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
abt_fv_ram_1r1w.sv
../rtl/lib/abt_reg_copies.sv
../rtl/chk/abt_reg_copies_chk.sv
../rtl/units/abt_fpfifo.sv
abt_fv_fpfifo.sv
