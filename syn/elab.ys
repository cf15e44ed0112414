# whole-design elaboration checks
hierarchy -check -top btm_dfe
proc
flatten
opt_clean
check -assert
# no latch anywhere in the design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
