# Debouncer at the largest matrix (ROWS 8, COLS 8); otherwise as
# debounce.sby. Full proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_ram_1w1r.sv keypad_scan_debounce.sv keypad_scan_debounce_formal.sv --top keypad_scan_debounce -G ROWS=8 -G COLS=8
prep -top keypad_scan_debounce

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_ram_1w1r.sv
rtl/keypad_scan/keypad_scan_debounce.sv
sva/keypad_scan/formal/keypad_scan_debounce_formal.sv
