# Scan sequencer at the largest matrix and the deepest synchronizer (ROWS 8,
# COLS 8, SYNC_STAGES 8) and the slowest clock (CLK_MHZ 10); otherwise as
# scan_seq.sby. The depth covers the synchronizer chain. Full proof by
# k-induction.
[options]
mode prove
depth 11
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_sync_cell.sv keypad_scan_scan_seq.sv keypad_scan_scan_seq_formal.sv --top keypad_scan_scan_seq -G CLK_MHZ=10 -G ROWS=8 -G COLS=8 -G SYNC_STAGES=8
prep -top keypad_scan_scan_seq

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_sync_cell.sv
rtl/keypad_scan/keypad_scan_scan_seq.sv
sva/keypad_scan/formal/keypad_scan_scan_seq_formal.sv
