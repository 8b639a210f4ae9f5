# Baud detector at CLK_MHZ 400 with the package's AB_IDLE_US (8,000) and
# edge limit (2^21 - 1 cycles); the line, AUTOBAUD and AB_STOP are free in
# every cycle, never both commands at once (the register file's rule), and
# AB_MODE and AB_RESTART change only while the detector is idle (FORMAT is
# refused while BUSY). Full proof by k-induction.
[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang uart_pkg.sv uart_baud_detect.sv uart_baud_detect_formal.sv --top uart_baud_detect -G CLK_MHZ=400
prep -top uart_baud_detect

[files]
rtl/uart/uart_pkg.sv
rtl/uart/uart_baud_detect.sv
sva/uart/formal/uart_baud_detect_formal.sv
