// =============================================================================
// arn_tb_cover_dpi.cpp : coverage data written on a failing exit
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

// $fatal leaves through the exit callbacks and skips the write in main
static void arn_tb_cover_exit(void*) { Verilated::threadContextp()->coveragep()->write(); }

extern "C" void arn_tb_cover_write_on_exit() { Verilated::addExitCb(arn_tb_cover_exit, nullptr); }
