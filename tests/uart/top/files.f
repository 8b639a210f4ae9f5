--top-module tb_uart
--timescale 1ps/1ps
--no-sched-zero-delay
+incdir+tests/uart/top
rtl/uart/uart_pkg.sv
rtl/uart/uart_sync_cell.sv
rtl/uart/uart_ram_1w1r.sv
rtl/uart/uart_fifo.sv
rtl/uart/uart_baud_gen.sv
rtl/uart/uart_rx.sv
rtl/uart/uart_tx.sv
rtl/uart/uart_baud_detect.sv
rtl/uart/uart_apb_regs.sv
rtl/uart/uart.sv
sva/uart/uart_checker.sv
sva/uart/uart_fifo_checker.sv
sva/uart/uart_regs_checker.sv
sva/uart/uart_rx_checker.sv
sva/uart/uart_tx_checker.sv
sva/uart/uart_baud_detect_checker.sv
tests/uart/top/uart_tb_pkg.sv
tests/uart/top/tb_uart.sv
