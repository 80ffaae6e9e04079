// The channel model, signal generator and loop model, built into the testbench
#include "csl_model.cpp"
#include "codes.cpp"
#include "siggen.cpp"
#include "csl_loop_model.cpp"
