# Whole-design read and structural checks
read_slang -f rtl/abt_tmu.f --top abt_tmu --keep-hierarchy
hierarchy -check -top abt_tmu
proc

# Units kept apart first, so that two units driving one net are found
check -assert
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat -top abt_tmu
