set list $::env(ELAB_LIST)
set top $::env(ELAB_TOP)
set include $::env(ELAB_INCLUDE)

yosys read_slang -f $list -I $include --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# no latch of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr t:\$_DLATCH_* t:\$_SR_* t:\$_DLATCHSR_*

# loops, undriven and multiply driven nets
yosys check -assert
