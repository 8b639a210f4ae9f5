--top-module tb_sync_cell
--timescale 1ns/1ps
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_sync_cell.sv
tests/keypad_scan/unit/sync_cell/tb_sync_cell.sv
