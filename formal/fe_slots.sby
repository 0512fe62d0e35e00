# Slot allocation and the issue pick, bounded at depth 30
[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang abt_pkg.sv abt_secded_pkg.sv abt_stream_if.sv abt_warp_if.sv abt_ctrl_if.sv abt_prefetch_if.sv abt_secded_enc.sv abt_secded_dec.sv abt_ram_1p.sv abt_fifo.sv abt_skid.sv abt_reg_copies.sv abt_reg_copies_chk.sv abt_fe_reqram.sv abt_fe.sv abt_ret.sv abt_fv_fe_ret.sv --top abt_fv_fe_ret -G CHECK_CREDIT=0 -G CHECK_ORDER=0
prep -top abt_fv_fe_ret
flatten
# No property reads what the request RAM returns (the pipeline carries only the
# quad's id), so its read data is cut to a free value and the RAM drops out
cutpoint w:u_fe.ram_read_data w:u_fe.ram_single_error w:u_fe.ram_double_error
# The same-id rows only hold back issue, and no property here depends on which
# eligible slot issues, so they are left free in every cycle
cutpoint w:u_fe.same_id
memory_map abt_fv_fe_ret/u_fe.u_out_fifo.storage abt_fv_fe_ret/u_pipe.storage
opt_clean
# Split the flops by the bits that are read, so the unread payload bits drop out
splitcells
opt -full
opt_clean

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/if/abt_stream_if.sv
../rtl/if/abt_warp_if.sv
../rtl/if/abt_ctrl_if.sv
../rtl/if/abt_prefetch_if.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
../rtl/lib/abt_ram_1p.sv
../rtl/lib/abt_fifo.sv
../rtl/lib/abt_skid.sv
../rtl/lib/abt_reg_copies.sv
../rtl/chk/abt_reg_copies_chk.sv
../rtl/units/abt_fe_reqram.sv
../rtl/units/abt_fe.sv
../rtl/units/abt_ret.sv
abt_fv_fe_ret.sv
