rtl/chk/abt_reset_seen.sv
rtl/chk/abt_addr_chk.sv
rtl/chk/abt_fe_chk.sv
rtl/chk/abt_ret_chk.sv
rtl/chk/abt_fault_chk.sv
rtl/chk/abt_regs_chk.sv
rtl/chk/abt_tag_chk.sv
rtl/chk/abt_fpfifo_chk.sv
rtl/chk/abt_data_chk.sv
rtl/chk/abt_data_bank_chk.sv
rtl/chk/abt_data_store_chk.sv
rtl/chk/abt_cube_chk.sv
rtl/chk/abt_lod_chk.sv
rtl/chk/abt_miss_chk.sv
rtl/chk/abt_miss_refetch_chk.sv
rtl/chk/abt_utlb_chk.sv
rtl/chk/abt_dsc_chk.sv
rtl/chk/abt_dsc_fetch_chk.sv
rtl/chk/abt_dsc_meta_chk.sv
rtl/chk/abt_decode_chk.sv
rtl/chk/abt_filter_chk.sv
rtl/chk/abt_fe_prop_chk.sv
rtl/chk/abt_ret_prop_chk.sv
rtl/chk/abt_fpfifo_prop_chk.sv
rtl/chk/abt_miss_prop_chk.sv
rtl/chk/abt_tag_prop_chk.sv
rtl/chk/abt_data_prop_chk.sv
rtl/chk/abt_reg_copies_chk.sv
rtl/chk/abt_skid_wide_chk.sv
