# Receiver: tick, line, RX_EN, RX_TIMEOUT, hold, FIFO empty and pop are free
# in every cycle; FORMAT changes only while RX_EN is 0 (the register file's
# refusal), and a resume strobe comes only in the cycle after a held one
# (the detector's proof). Full proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang uart_pkg.sv uart_rx.sv uart_rx_formal.sv --top uart_rx
prep -top uart_rx

[files]
rtl/uart/uart_pkg.sv
rtl/uart/uart_rx.sv
sva/uart/formal/uart_rx_formal.sv
