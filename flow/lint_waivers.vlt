`verilator_config
// Waivers for verilator -Wall over the RTL file list, each with its reason.
