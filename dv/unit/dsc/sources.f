rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/units/abt_dsc_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/if/abt_dsc_side_if.sv
rtl/if/abt_ctrl_if.sv
rtl/if/abt_prefetch_if.sv
rtl/lib/abt_ram_1p.sv
rtl/lib/abt_fifo.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/units/abt_dsc_level.sv
rtl/units/abt_dsc_fill.sv
rtl/units/abt_dsc_fetch.sv
rtl/units/abt_dsc_meta.sv
rtl/units/abt_dsc_prefetch.sv
rtl/units/abt_dsc_faults.sv
rtl/units/abt_dsc.sv
rtl/chk/abt_dsc_chk.sv
rtl/chk/abt_dsc_fetch_chk.sv
rtl/chk/abt_dsc_meta_chk.sv
syn/flat/abt_dsc_flat.sv
