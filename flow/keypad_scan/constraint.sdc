# keypad_scan timing constraints: one 400 MHz clock (ASAP7 units: ps, fF).
current_design keypad_scan

set clk_period 2500
create_clock -name pclk -period $clk_period [get_ports pclk]
# Setup margin for jitter and skew estimate error; hold is a same-edge check
# that sees no cycle-to-cycle jitter, so it gets the skew margin only.
set_clock_uncertainty -setup 50 [get_clocks pclk]
set_clock_uncertainty -hold 20 [get_clocks pclk]

# Port delays. -max: the SoC's APB fabric and reset synchronizer take 80% of
# the period, the block 20%. -min 0 at the inputs: the fabric's shortest
# path is credited with no clock-to-output or wire delay, so input hold is
# checked at its worst. -min -25 at the outputs: the receiving flop's hold
# (D-pin hold_rising of DFFHQNx1 and DFFASRHQNx1 in the ASAP7 RVT FF
# liberty, at most 22.7 ps for clock and data slews up to 80 ps).
set in_max  [expr $clk_period * 0.2]
set out_max [expr $clk_period * 0.2]
set apb_inputs [list presetn psel penable pwrite paddr* pwdata* pstrb* pprot*]
set_input_delay  -max $in_max  -clock pclk [get_ports $apb_inputs]
set_input_delay  -min 0        -clock pclk [get_ports $apb_inputs]
set_output_delay -max $out_max -clock pclk [all_outputs]
set_output_delay -min -25      -clock pclk [all_outputs]

# Every input is driven by a small buffer (the fabric's or the pad's), every
# output drives 4 fF (a few gate inputs and their wire).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports [list {*}$apb_inputs kp_row_i*]]
set_load 4 [all_outputs]

# The row pins are asynchronous to pclk (a key closes at any time) and enter
# only through the synchronizer cells: there is no timing relation to check
# on them, so they get an input delay for slew and a false path for timing.
set_input_delay $in_max -clock pclk [get_ports {kp_row_i*}]
set_false_path -from [get_ports {kp_row_i*}]
