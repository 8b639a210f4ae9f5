--top-module tb_baud_detect
--timescale 1ps/1ps
// Smaller C++ optimization: the build dominates this bench's time.
-CFLAGS -O1
rtl/uart/uart_pkg.sv
rtl/uart/uart_baud_detect.sv
sva/uart/uart_baud_detect_checker.sv
tests/uart/unit/baud_detect/tb_baud_detect.sv
