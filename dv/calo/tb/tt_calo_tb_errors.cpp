#include "verilated.h"

// Assertion failures are counted instead of stopping the run, so the testbench can end with its
// own verdict line.
extern "C" void tt_calo_tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int tt_calo_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
