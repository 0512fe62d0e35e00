rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/if/abt_line_if.sv
rtl/if/abt_xlate_if.sv
rtl/if/abt_ctrl_if.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_fifo.sv
rtl/lib/abt_skid.sv
rtl/units/abt_miss_pkg.sv
rtl/units/abt_miss_pick.sv
rtl/units/abt_miss_slots.sv
rtl/units/abt_miss_close.sv
rtl/units/abt_miss_refetch.sv
rtl/units/abt_miss_route.sv
rtl/units/abt_miss_xlate.sv
rtl/units/abt_miss_ar.sv
rtl/units/abt_miss_update.sv
rtl/units/abt_miss.sv
rtl/units/abt_utlb.sv
rtl/chk/abt_reset_seen.sv
rtl/chk/abt_miss_chk.sv
rtl/chk/abt_miss_refetch_chk.sv
rtl/chk/abt_miss_prop_chk.sv
rtl/chk/abt_utlb_chk.sv
syn/flat/abt_utlb_flat.sv
syn/flat/abt_miss_flat.sv
