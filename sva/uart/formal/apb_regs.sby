# APB register file at the defaults (APB_ADDR_WIDTH 12, both FIFO depths
# 16); the requester is any APB4 requester; FIFO, receiver, transmitter
# and detector inputs are free except the units' proved rules: TX_BUSY
# rises only with TX_EN, AB_BUSY only after an AUTOBAUD strobe, a success
# carries a divisor in range, FIFO flags agree with their levels. Full
# proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang uart_pkg.sv uart_apb_regs.sv uart_apb_regs_formal.sv --top uart_apb_regs -G APB_ADDR_WIDTH=12 -G RX_FIFO_DEPTH=16 -G TX_FIFO_DEPTH=16
prep -top uart_apb_regs

[files]
rtl/uart/uart_pkg.sv
rtl/uart/uart_apb_regs.sv
sva/uart/formal/uart_apb_regs_formal.sv
