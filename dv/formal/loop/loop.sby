# Run from the repository root: sby -f -d WORK dv/formal/loop/loop.sby TASK
# The discriminators, step terms, lock detector and loop filters are cut to
# stand-ins with free results that answer within three cycles, and the state
# and setup SRAMs to free read data. Progress closes at depth 20 only, and
# yices solves it about three times faster than bitwuzla.
[tasks]
order
progress

[options]
mode prove
order: depth 6
progress: depth 20

[engines]
order: smtbmc bitwuzla
progress: smtbmc yices

[script]
order: read_slang csl_pkg.sv csl_loop_disc_pkg.sv csl_loop_pkg.sv csl_sram_1p_cut.sv csl_loop_disc_cut.sv csl_loop_step_cut.sv csl_loop_lock_cut.sv csl_loop_calc_cut.sv csl_loop.sv csl_loop_fv.sv csl_loop_bind.sv --top csl_loop
progress: read_slang -D CONSUMER_READY csl_pkg.sv csl_loop_disc_pkg.sv csl_loop_pkg.sv csl_sram_1p_cut.sv csl_loop_disc_cut.sv csl_loop_step_cut.sv csl_loop_lock_cut.sv csl_loop_calc_cut.sv csl_loop.sv csl_loop_fv.sv csl_loop_bind.sv --top csl_loop
prep -top csl_loop
async2sync

[files]
rtl/csl_pkg.sv
rtl/loop/csl_loop_disc_pkg.sv
rtl/loop/csl_loop_pkg.sv
dv/formal/common/csl_sram_1p_cut.sv
dv/formal/loop/csl_loop_disc_cut.sv
dv/formal/loop/csl_loop_step_cut.sv
dv/formal/loop/csl_loop_lock_cut.sv
dv/formal/loop/csl_loop_calc_cut.sv
rtl/loop/csl_loop.sv
dv/formal/loop/csl_loop_fv.sv
dv/formal/loop/csl_loop_bind.sv
