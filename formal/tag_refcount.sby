[tasks]
prove : default
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 9

[engines]
smtbmc --nopresat boolector

[script]
read_slang --no-implicit-memories abt_pkg.sv abt_secded_pkg.sv abt_stream_if.sv abt_line_if.sv abt_ctrl_if.sv abt_secded_enc.sv abt_secded_dec.sv abt_skid.sv abt_tag_bank.sv abt_tag.sv abt_fv_tag.sv --top abt_fv_tag
# The steps of prep without its check pass, which takes a third of the model building time
hierarchy -top abt_fv_tag
proc
opt_expr -keepdc
opt_clean
opt -nodffe -nosdff -keepdc
wreduce -keepdc
opt_clean
flatten
# Start the banks and the sub-pass registers at zero. The banks are reset to zero in
# the first cycle, and a sub-pass register is read only after the stage has written it.
setundef -zero -init w:dut.g_bank*.u_bank.*_q w:dut.compare_set_q w:dut.lookup_set_q w:dut.compare_sub_q w:dut.lookup_sub_q w:dut.u_skid.main_data w:dut.u_skid.spare_data
opt_dff
opt_clean

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/if/abt_stream_if.sv
../rtl/if/abt_line_if.sv
../rtl/if/abt_ctrl_if.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
../rtl/lib/abt_skid.sv
../rtl/units/abt_tag_bank.sv
../rtl/units/abt_tag.sv
abt_fv_tag.sv
