// DPI-C function of the coverage target: writes the coverage database of
// the running model once, from the first final block of a bound cover module
// (several units of one bench may call it; the database is the same).
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void uart_cover_write() {
  static bool written = false;
  if (!written) {
    written = true;
    Verilated::threadContextp()->coveragep()->write();
  }
}
