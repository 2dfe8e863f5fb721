// ============================================================================
// kx_cov_zero.cpp : Clears every coverage count of the run
// ============================================================================

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void kx_cov_zero() { Verilated::threadContextp()->coveragep()->zero(); }
