// DPI-C function of the coverage target: writes the coverage database of
// the running model, from a final block of the bench's bound cover module.
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void keypad_scan_cover_write() { Verilated::threadContextp()->coveragep()->write(); }
