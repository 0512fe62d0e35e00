[tasks]
prove default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang abt_pkg.sv abt_secded_pkg.sv abt_stream_if.sv abt_fpfifo_if.sv abt_line_if.sv abt_secded_enc.sv abt_secded_dec.sv abt_fv_data_ram.sv abt_reg_copies.sv abt_reg_copies_chk.sv abt_fpfifo.sv abt_data_pkg.sv abt_data_bank.sv abt_data_store.sv abt_data_head.sv abt_data_check.sv abt_data_pass.sv abt_data.sv abt_fv_data.sv --top abt_fv_data
prep -top abt_fv_data

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/if/abt_stream_if.sv
../rtl/if/abt_fpfifo_if.sv
../rtl/if/abt_line_if.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
abt_fv_data_ram.sv
../rtl/lib/abt_reg_copies.sv
../rtl/chk/abt_reg_copies_chk.sv
../rtl/units/abt_fpfifo.sv
../rtl/units/abt_data_pkg.sv
../rtl/units/abt_data_bank.sv
../rtl/units/abt_data_store.sv
../rtl/units/abt_data_head.sv
../rtl/units/abt_data_check.sv
../rtl/units/abt_data_pass.sv
../rtl/units/abt_data.sv
abt_fv_data.sv
