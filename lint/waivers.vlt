`verilator_config

// The package holds widths and codes shared by every unit, and each unit uses
// only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/csl_pkg.sv"

// The code generator's package is shared by tracking and the acquisition
// code fill, and the fill uses only the step types
lint_off -rule UNUSEDPARAM -file "*rtl/track/csl_codegen_pkg.sv"

// Checkers read the block reset in "disable iff", which Verilator counts as a
// synchronous use of a net that the design uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*_n*"

// The update file compares an alignment entry's version at the slot read, so
// stage 1 reads every field of the entry but that one
lint_off -rule UNUSEDSIGNAL -file "*rtl/track/csl_slot_prep.sv" -match "*align_slot_entry_s1*"
