rtl/abt_pkg.sv
rtl/lib/abt_secded_pkg.sv
rtl/if/abt_stream_if.sv
rtl/if/abt_line_if.sv
rtl/if/abt_ctrl_if.sv
rtl/if/abt_fpfifo_if.sv
rtl/if/abt_xlate_if.sv
rtl/if/abt_axi_rd_if.sv
rtl/lib/abt_secded_enc.sv
rtl/lib/abt_secded_dec.sv
rtl/lib/abt_ram_1r1w.sv
rtl/lib/abt_skid.sv
rtl/lib/abt_fifo.sv
rtl/lib/abt_reg_copies.sv
rtl/units/abt_tag_bank.sv
rtl/units/abt_tag.sv
rtl/units/abt_fpfifo.sv
rtl/units/abt_data_pkg.sv
rtl/units/abt_data_bank.sv
rtl/units/abt_data_store.sv
rtl/units/abt_data_head.sv
rtl/units/abt_data_check.sv
rtl/units/abt_data_pass.sv
rtl/units/abt_data.sv
rtl/chk/abt_tag_chk.sv
rtl/chk/abt_fpfifo_chk.sv
rtl/chk/abt_reg_copies_chk.sv
rtl/chk/abt_data_chk.sv
rtl/chk/abt_data_bank_chk.sv
rtl/chk/abt_data_store_chk.sv
