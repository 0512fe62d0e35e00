[tasks]
prove : default
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
# Bitwuzla closes the induction step several times faster than Yices; Yices finds the covers faster
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Entry arrays stay flops, because as memories with a write port per entry they take minutes to map
read_slang abt_pkg.sv abt_secded_pkg.sv abt_line_if.sv abt_xlate_if.sv abt_axi_rd_if.sv abt_stream_if.sv abt_secded_enc.sv abt_secded_dec.sv abt_fifo.sv abt_fv_miss_ram.sv abt_miss_pkg.sv abt_miss_pick.sv abt_miss_slots.sv abt_miss_xlate.sv abt_miss_ar.sv abt_miss_route.sv abt_miss_update.sv abt_miss_refetch.sv abt_miss_close.sv abt_miss.sv abt_fv_miss.sv --no-implicit-memories --top abt_fv_miss -G PROGRESS=1
prep -top abt_fv_miss
flatten

[files]
../rtl/abt_pkg.sv
../rtl/lib/abt_secded_pkg.sv
../rtl/if/abt_line_if.sv
../rtl/if/abt_xlate_if.sv
../rtl/if/abt_axi_rd_if.sv
../rtl/if/abt_stream_if.sv
../rtl/lib/abt_secded_enc.sv
../rtl/lib/abt_secded_dec.sv
../rtl/lib/abt_fifo.sv
abt_fv_miss_ram.sv
../rtl/units/abt_miss_pkg.sv
../rtl/units/abt_miss_pick.sv
../rtl/units/abt_miss_slots.sv
../rtl/units/abt_miss_xlate.sv
../rtl/units/abt_miss_ar.sv
../rtl/units/abt_miss_route.sv
../rtl/units/abt_miss_update.sv
../rtl/units/abt_miss_refetch.sv
../rtl/units/abt_miss_close.sv
../rtl/units/abt_miss.sv
abt_fv_miss.sv
