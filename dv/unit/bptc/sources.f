rtl/abt_pkg.sv
rtl/units/abt_bptc_tables_pkg.sv
rtl/units/abt_decode_bc7.sv
rtl/units/abt_decode_bc6h.sv
