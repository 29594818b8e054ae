#include "verilated.h"
#include "verilated_cov.h"

// called from the final block of alp_cov_dump, while the model's counters still exist
extern "C" void alp_cov_write() { Verilated::threadContextp()->coveragep()->write(); }
