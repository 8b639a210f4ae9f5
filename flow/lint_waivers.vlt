`verilator_config
// Waivers for verilator -Wall over the RTL file list, each with its reason.

// The frame transmitter is not built yet, so the register file's TX_DATA
// request has no consumer in the top level.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ps2_host.sv" -match "*'regs_tx_request'*"

// The receiver takes the whole line status struct; it samples on falling
// edges only, and the rising-edge strobe is there for the transmitter.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ps2_host_frame_rx.sv" -match "*'frontend_line_status'[0]*"
