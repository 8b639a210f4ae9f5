--top-module tb_uart_corners
--timescale 1ps/1ps
--no-sched-zero-delay
+incdir+tests/uart/top
-f rtl/uart/uart.f
sva/uart/uart_checker.sv
sva/uart/uart_fifo_checker.sv
sva/uart/uart_regs_checker.sv
sva/uart/uart_rx_checker.sv
sva/uart/uart_tx_checker.sv
sva/uart/uart_baud_detect_checker.sv
tests/uart/top/corners/tb_uart_corners.sv
