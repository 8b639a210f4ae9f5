# Ghost guard at ROWS 4, COLS 4; the sample (column, rows) and GHOST_EN are
# free inputs, with samples at least three cycles apart and inside the
# matrix (the sequencer's contract). Full proof by k-induction.
[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_ghost_guard.sv keypad_scan_ghost_guard_formal.sv --top keypad_scan_ghost_guard -G ROWS=4 -G COLS=4
prep -top keypad_scan_ghost_guard

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_ghost_guard.sv
sva/keypad_scan/formal/keypad_scan_ghost_guard_formal.sv
