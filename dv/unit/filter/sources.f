rtl/abt_pkg.sv
rtl/units/abt_filter_pkg.sv
rtl/units/abt_decode_srgb_pkg.sv
rtl/units/abt_bptc_tables_pkg.sv
rtl/if/abt_stream_if.sv
rtl/lib/abt_reg_copies.sv
rtl/lib/abt_skid_wide.sv
rtl/lib/abt_stage_reg.sv
rtl/if/abt_dsc_side_if.sv
rtl/lib/abt_ram_1r1w.sv
rtl/units/abt_filter_tap.sv
rtl/units/abt_filter_sum.sv
rtl/units/abt_filter_round.sv
rtl/units/abt_decode_bc7.sv
rtl/units/abt_decode_bc6h.sv
rtl/units/abt_decode_texel.sv
rtl/units/abt_decode.sv
rtl/units/abt_filter.sv
rtl/chk/abt_decode_chk.sv
rtl/chk/abt_filter_chk.sv
rtl/chk/abt_reg_copies_chk.sv
rtl/chk/abt_skid_wide_chk.sv
syn/flat/abt_decode_flat.sv
syn/flat/abt_filter_flat.sv
