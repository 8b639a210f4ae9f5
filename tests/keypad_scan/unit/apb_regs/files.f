--top-module tb_apb_regs
--timescale 1ns/1ps
// Smaller C++ optimization: the build dominates this bench's time.
-CFLAGS -O1
+incdir+tests/keypad_scan/top
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_ram_1w1r.sv
rtl/keypad_scan/keypad_scan_event_fifo.sv
rtl/keypad_scan/keypad_scan_apb_regs.sv
sva/keypad_scan/keypad_scan_event_fifo_checker.sv
sva/keypad_scan/keypad_scan_apb_regs_checker.sv
tests/keypad_scan/unit/apb_regs/tb_apb_regs.sv
