# Whole-design elaboration check
read_slang -f rtl/arl_top.f --top arl_top
hierarchy -check -top arl_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat -top arl_top
