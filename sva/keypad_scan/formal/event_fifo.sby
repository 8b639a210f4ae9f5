# Event FIFO at the default FIFO_DEPTH (16: a 15-entry RAM, so the pointers
# wrap at a non-power-of-two); push, pop and flush are free inputs. Full
# proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang keypad_scan_pkg.sv keypad_scan_ram_1w1r.sv keypad_scan_event_fifo.sv keypad_scan_event_fifo_formal.sv --top keypad_scan_event_fifo -G FIFO_DEPTH=16
prep -top keypad_scan_event_fifo

[files]
rtl/keypad_scan/keypad_scan_pkg.sv
rtl/keypad_scan/keypad_scan_ram_1w1r.sv
rtl/keypad_scan/keypad_scan_event_fifo.sv
sva/keypad_scan/formal/keypad_scan_event_fifo_formal.sv
