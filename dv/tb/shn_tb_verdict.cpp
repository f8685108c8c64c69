// ============================================================================
// shn_tb_verdict.cpp : simulator error count for the testbench
// ============================================================================

#include "verilated.h"

extern "C" int shn_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
