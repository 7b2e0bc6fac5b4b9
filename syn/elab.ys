read_slang -D SYNTHESIS -I rtl/include --top lgs_top @PARAMS@ @FILES@
hierarchy -check -top lgs_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
