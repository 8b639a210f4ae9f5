# Debouncer at ROWS 4, COLS 4; the guarded sample and DEBOUNCE (any 0 ..
# 255, free in every cycle) are free inputs, with samples at least ROWS + 2
# cycles apart and inside the matrix (its contract). Full proof by
# k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_ram_1w1r.sv keypad_scan_debounce.sv keypad_scan_debounce_formal.sv --top keypad_scan_debounce -G ROWS=4 -G COLS=4
prep -top keypad_scan_debounce

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_ram_1w1r.sv
rtl/keypad_scan/keypad_scan_debounce.sv
sva/keypad_scan/formal/keypad_scan_debounce_formal.sv
