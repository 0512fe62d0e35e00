rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/units/abt_lod_tables_pkg.sv
rtl/units/abt_cube_tables_pkg.sv
rtl/units/abt_dsc_pkg.sv
rtl/units/abt_filter_pkg.sv
rtl/units/abt_decode_srgb_pkg.sv
rtl/units/abt_bptc_tables_pkg.sv
rtl/units/abt_addr_tables_pkg.sv
rtl/units/abt_addr_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/if/abt_dsc_side_if.sv
rtl/if/abt_line_if.sv
rtl/if/abt_xlate_if.sv
rtl/if/abt_warp_if.sv
rtl/if/abt_ctrl_if.sv
rtl/if/abt_prefetch_if.sv
rtl/if/abt_faultq_if.sv
rtl/if/abt_fpfifo_if.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/lib/abt_ram_1p.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_fifo.sv
rtl/lib/abt_skid.sv
rtl/lib/abt_reg_copies.sv
rtl/lib/abt_skid_wide.sv
rtl/lib/abt_stage_reg.sv
rtl/lib/abt_fp32_add.sv
rtl/lib/abt_fp32_mul.sv
rtl/units/abt_fe_reqram.sv
rtl/units/abt_fe.sv
rtl/units/abt_dsc_level.sv
rtl/units/abt_dsc_fill.sv
rtl/units/abt_dsc_fetch.sv
rtl/units/abt_dsc_meta.sv
rtl/units/abt_dsc_prefetch.sv
rtl/units/abt_dsc_faults.sv
rtl/units/abt_dsc.sv
rtl/units/abt_cube_layer.sv
rtl/units/abt_cube_recip.sv
rtl/units/abt_cube_face.sv
rtl/units/abt_cube.sv
rtl/units/abt_lod_log2.sv
rtl/units/abt_lod_lane.sv
rtl/units/abt_lod.sv
rtl/units/abt_addr_seq.sv
rtl/units/abt_addr_coord.sv
rtl/units/abt_addr_foot.sv
rtl/units/abt_addr_split.sv
rtl/units/abt_addr.sv
rtl/units/abt_tag_bank.sv
rtl/units/abt_tag.sv
rtl/units/abt_fpfifo.sv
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
rtl/units/abt_data_pkg.sv
rtl/units/abt_data_bank.sv
rtl/units/abt_data_store.sv
rtl/units/abt_data_head.sv
rtl/units/abt_data_check.sv
rtl/units/abt_data_pass.sv
rtl/units/abt_data.sv
rtl/units/abt_decode_bc7.sv
rtl/units/abt_decode_bc6h.sv
rtl/units/abt_decode_texel.sv
rtl/units/abt_decode.sv
rtl/units/abt_filter_tap.sv
rtl/units/abt_filter_sum.sv
rtl/units/abt_filter_round.sv
rtl/units/abt_filter.sv
rtl/units/abt_ret.sv
rtl/units/abt_fault.sv
rtl/units/abt_regs.sv
rtl/abt_tmu.sv
