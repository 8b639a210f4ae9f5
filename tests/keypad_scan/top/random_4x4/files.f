--top-module tb_keypad_scan
--timescale 1ps/1ps
// The random bulk at CLK_MHZ 10 (the specification's time scaling): a
// microsecond is 10 cycles, so a scan of DWELL_US 2 to 8 is 80 to 320 cycles.
-GCLK_MHZ=10
--no-sched-zero-delay
// Smaller C++ optimization: the build dominates the runs; the simulation
// speed was measured the same.
-CFLAGS -O1
+incdir+tests/keypad_scan/top
-f rtl/keypad_scan/keypad_scan.f
sva/keypad_scan/keypad_scan_scan_seq_checker.sv
sva/keypad_scan/keypad_scan_ghost_guard_checker.sv
sva/keypad_scan/keypad_scan_debounce_checker.sv
sva/keypad_scan/keypad_scan_event_fifo_checker.sv
sva/keypad_scan/keypad_scan_apb_regs_checker.sv
sva/keypad_scan/keypad_scan_checker.sv
tests/keypad_scan/top/kp_tb_pkg.sv
tests/keypad_scan/top/kp_matrix_model.sv
tests/keypad_scan/top/tb_keypad_scan.sv
