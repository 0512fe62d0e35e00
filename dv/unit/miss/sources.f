rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/if/abt_line_if.sv
rtl/if/abt_xlate_if.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_fifo.sv
rtl/units/abt_miss_pick.sv
rtl/units/abt_miss_slots.sv
rtl/units/abt_miss_close.sv
rtl/units/abt_miss_refetch.sv
rtl/units/abt_miss_route.sv
rtl/units/abt_miss.sv
rtl/chk/abt_miss_chk.sv
rtl/chk/abt_miss_refetch_chk.sv
