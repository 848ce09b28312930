# Elaborate one build and fail on latches, loops, undriven or multiply driven nets
yosys -import
set flist [lindex $argv 0]
set top [lindex $argv 1]

read_slang -f $flist --top $top
hierarchy -check -top $top
yosys proc
flatten
opt_clean

# Latches, loops, undriven and multiply driven nets are all errors
check -assert -nolatches

