# Structural checks on the elaborated design
hierarchy -check
proc
opt_clean
# any latch left by proc is unintended
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
flatten
opt_clean
check -assert -noinit
