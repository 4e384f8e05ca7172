// DPI-C side of wh_tb_verdict_pkg: the number of failed assertions and $error reports
// that the Verilator runtime has counted in this run. Every such report increments the
// context's error count, also when +verilator+error+limit+N lets the run go on past it.
#include "verilated.h"

extern "C" int wh_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
