# run by make elab after read_slang: no latch but the clock-gate latch, no loop, no undriven or multiply driven net
hierarchy -check -top wtn_top
proc
opt_clean
check -assert
select -assert-none t:$adlatch t:$dlatchsr t:$sr %u %u
select -assert-min 1 t:$dlatch
select -assert-none t:$dlatch w:*u_gate*.enable_latched %ci1 %d
flatten
check -assert
stat
