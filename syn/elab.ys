# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
read_slang -D SYNTHESIS -F rtl/ahn.f --top ahn_top
hierarchy -check -top ahn_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
