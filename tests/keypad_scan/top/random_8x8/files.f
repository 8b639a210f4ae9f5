--top-module tb_keypad_scan
--timescale 1ps/1ps
// The largest matrix, 8 x 8, at CLK_MHZ 16 (the specification's time
// scaling): directed ghost and rollover cases and the random bulk.
-GCLK_MHZ=16
-GROWS=8
-GCOLS=8
// A DEBOUNCE_MS other than the default: reset DEBOUNCE = ceil(4 x 7 / 8) = 4.
-GDEBOUNCE_MS=7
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
