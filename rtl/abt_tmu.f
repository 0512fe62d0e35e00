rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/if/abt_dsc_side_if.sv
rtl/if/abt_line_if.sv
rtl/if/abt_xlate_if.sv
rtl/if/abt_warp_if.sv
rtl/if/abt_ctrl_if.sv
rtl/if/abt_faultq_if.sv
rtl/if/abt_fpfifo_if.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/lib/abt_ram_1p.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_fifo.sv
rtl/lib/abt_skid.sv
rtl/units/abt_fe.sv
rtl/units/abt_dsc.sv
rtl/units/abt_cube.sv
rtl/units/abt_lod.sv
rtl/units/abt_addr.sv
rtl/units/abt_tag.sv
rtl/units/abt_fpfifo.sv
rtl/units/abt_miss.sv
rtl/units/abt_utlb.sv
rtl/units/abt_data.sv
rtl/units/abt_decode.sv
rtl/units/abt_filter.sv
rtl/units/abt_ret.sv
rtl/units/abt_fault.sv
rtl/units/abt_regs.sv
rtl/abt_tmu.sv
