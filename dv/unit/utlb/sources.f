rtl/abt_pkg.sv
rtl/if/abt_xlate_if.sv
rtl/if/abt_ctrl_if.sv
rtl/lib/abt_skid.sv
rtl/units/abt_utlb.sv
rtl/chk/abt_reset_seen.sv
rtl/chk/abt_utlb_chk.sv
syn/flat/abt_utlb_flat.sv
