# Whole-design read and structural checks
read_slang -f rtl/abt_tmu.f --top abt_tmu
hierarchy -check -top abt_tmu
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat -top abt_tmu
