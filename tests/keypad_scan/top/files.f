--top-module tb_keypad_scan
--timescale 1ps/1ps
// The bench never waits #0.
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
