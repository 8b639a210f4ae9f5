# Transmitter: tick, TX_EN, BREAK, CTS_EN, CTS and the TX FIFO head are free
# in every cycle; FORMAT changes only while the port is not BUSY (the
# register file's refusal). Full proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang uart_pkg.sv uart_tx.sv uart_tx_formal.sv --top uart_tx
prep -top uart_tx

[files]
rtl/uart/uart_pkg.sv
rtl/uart/uart_tx.sv
sva/uart/formal/uart_tx_formal.sv
