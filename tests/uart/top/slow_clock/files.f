--top-module tb_uart
--timescale 1ps/1ps
// The slow standard rates at CLK_MHZ 2 (the specification's time scaling): a bit at 1,200 baud
// is 1,667 cycles instead of 333,333, and 115,200 baud is DIV 17 (DIV_INT 1), still in range.
+define+UART_TB_CLK_MHZ=2
--no-sched-zero-delay
// Smaller C++ optimization: the build is a third of this folder's time and shrinks by a
// quarter, while the runs slow by a few percent.
-CFLAGS -O1
+incdir+tests/uart/top
-f rtl/uart/uart.f
sva/uart/uart_checker.sv
sva/uart/uart_fifo_checker.sv
sva/uart/uart_regs_checker.sv
sva/uart/uart_rx_checker.sv
sva/uart/uart_tx_checker.sv
sva/uart/uart_baud_detect_checker.sv
tests/uart/top/uart_tb_pkg.sv
tests/uart/top/tb_uart.sv
