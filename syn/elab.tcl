# Structural checks after elaboration

yosys hierarchy -check -top ebc_top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on loops, undriven and multiply driven nets
yosys check -assert
yosys stat
