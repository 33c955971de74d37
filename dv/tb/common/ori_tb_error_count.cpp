// ori_tb_error_count: DPI-C access to the simulator's count of $error and failed assertions,
// so that a bench prints TEST PASSED only when no assertion in the design has failed either
// (the run-time option +verilator+error+limit lets the bench reach its summary).
#include "verilated.h"

extern "C" int ori_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
