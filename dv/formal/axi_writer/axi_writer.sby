# Run from the repository root: sby -f -d WORK dv/formal/axi_writer/axi_writer.sby TASK
# The bus rules (outstanding bursts, held handshakes, burst shape) are the
# proof in dv/unit/host/formal, which runs in the same target. The progress
# task also reads the order harness, whose helpers it leans on.
[tasks]
order
progress

[options]
order: mode prove
order: depth 20
progress: mode prove
progress: depth 10

[engines]
smtbmc bitwuzla

[script]
order: read_slang csl_pkg.sv csl_axi_writer.sv csl_axi_writer_fv.sv csl_axi_writer_bind.sv --top csl_axi_writer
progress: read_slang csl_pkg.sv csl_axi_writer.sv csl_axi_writer_fv.sv csl_axi_writer_bind.sv csl_axi_writer_progress_fv.sv csl_axi_writer_progress_bind.sv --top csl_axi_writer
prep -top csl_axi_writer
async2sync

[files]
rtl/csl_pkg.sv
rtl/host/csl_axi_writer.sv
dv/formal/axi_writer/csl_axi_writer_fv.sv
dv/formal/axi_writer/csl_axi_writer_bind.sv
progress: dv/formal/axi_writer/csl_axi_writer_progress_fv.sv
progress: dv/formal/axi_writer/csl_axi_writer_progress_bind.sv
