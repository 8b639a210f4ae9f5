--top-module tb_tx
--timescale 1ps/1ps
// Smaller C++ optimization: the build dominates this bench's time.
-CFLAGS -O1
rtl/uart/uart_pkg.sv
rtl/uart/uart_baud_gen.sv
rtl/uart/uart_tx.sv
sva/uart/uart_tx_checker.sv
tests/uart/unit/tx/tb_tx.sv
