rtl/abt_pkg.sv
rtl/units/abt_lod_tables_pkg.sv
rtl/units/abt_cube_tables_pkg.sv
rtl/if/abt_stream_if.sv
rtl/lib/abt_skid.sv
rtl/lib/abt_reg_copies.sv
rtl/lib/abt_skid_wide.sv
rtl/lib/abt_stage_reg.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_fp32_add.sv
rtl/lib/abt_fp32_mul.sv
rtl/units/abt_cube_layer.sv
rtl/units/abt_cube_recip.sv
rtl/units/abt_cube_face.sv
rtl/units/abt_cube.sv
rtl/units/abt_lod_log2.sv
rtl/units/abt_lod_lane.sv
rtl/units/abt_lod.sv
rtl/chk/abt_cube_chk.sv
rtl/chk/abt_lod_chk.sv
rtl/chk/abt_reg_copies_chk.sv
rtl/chk/abt_skid_wide_chk.sv
syn/flat/abt_cube_flat.sv
syn/flat/abt_lod_flat.sv
