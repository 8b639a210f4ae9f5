# Scan sequencer at CLK_MHZ 400, ROWS 4, COLS 4, SYNC_STAGES 2; row pins,
# key-down and the software settings are free inputs, TIMING held legal
# (1 <= SETTLE_US < DWELL_US, the register file's proof). Full proof by
# k-induction.
[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_sync_cell.sv keypad_scan_scan_seq.sv keypad_scan_scan_seq_formal.sv --top keypad_scan_scan_seq -G CLK_MHZ=400 -G ROWS=4 -G COLS=4 -G SYNC_STAGES=2
prep -top keypad_scan_scan_seq

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_sync_cell.sv
rtl/keypad_scan/keypad_scan_scan_seq.sv
sva/keypad_scan/formal/keypad_scan_scan_seq_formal.sv
