# Elaboration checks for the whole design
read_slang -f rtl/oxl.f --top oxl_top
hierarchy -check -top oxl_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
flatten
opt_clean
check -assert
stat -top oxl_top
