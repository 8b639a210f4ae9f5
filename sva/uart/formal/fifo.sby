# RX FIFO at the defaults (WIDTH 12, the RX character with its flags; DEPTH
# 16: a 15-entry RAM, so the pointers wrap at a non-power of two); push,
# pop and flush are free inputs. Full proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang uart_pkg.sv uart_ram_1w1r.sv uart_fifo.sv uart_fifo_formal.sv --top uart_fifo -G WIDTH=12 -G DEPTH=16
prep -top uart_fifo

[files]
rtl/uart/uart_pkg.sv
rtl/uart/uart_ram_1w1r.sv
rtl/uart/uart_fifo.sv
sva/uart/formal/uart_fifo_formal.sv
