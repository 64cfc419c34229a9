# Structural checks after elaboration: latches, loops, undriven and multiply driven nets
hierarchy -check
proc -noopt
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
