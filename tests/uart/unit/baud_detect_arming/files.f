--top-module tb_baud_detect_arming
--timescale 1ps/1ps
rtl/uart/uart_pkg.sv
rtl/uart/uart_baud_detect.sv
sva/uart/uart_baud_detect_checker.sv
tests/uart/unit/baud_detect_arming/tb_baud_detect_arming.sv
