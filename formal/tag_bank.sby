[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang abt_pkg.sv abt_secded_pkg.sv abt_secded_enc.sv abt_secded_dec.sv abt_tag_bank.sv abt_fv_tag_bank.sv --top abt_fv_tag_bank
prep -top abt_fv_tag_bank
flatten

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
../rtl/units/abt_tag_bank.sv
abt_fv_tag_bank.sv
