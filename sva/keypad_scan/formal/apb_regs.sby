# APB register file at the defaults (APB_ADDR_WIDTH 12, FIFO_DEPTH 16); the
# requester is any APB4 requester, every other input is free. Full proof by
# k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_apb_regs.sv keypad_scan_apb_regs_formal.sv --top keypad_scan_apb_regs -G APB_ADDR_WIDTH=12 -G FIFO_DEPTH=16
prep -top keypad_scan_apb_regs

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_apb_regs.sv
sva/keypad_scan/formal/keypad_scan_apb_regs_formal.sv
