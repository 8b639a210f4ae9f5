# Elaboration check: Yosys reads the whole design as the flow does and fails
# on any latch, combinational loop, undriven or multiply driven net.
yosys -import
set files [split [string trim [read [open rtl/ps2_host.f]]] "\n"]
read_slang {*}$files --top ps2_host
hierarchy -check -top ps2_host
proc
opt_clean
# proc turns an incomplete combinational assignment into a latch cell.
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert -noinit
flatten
synth -run coarse
check -assert -noinit
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
stat
