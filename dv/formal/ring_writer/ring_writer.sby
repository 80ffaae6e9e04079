# Run from the repository root: sby -f -d WORK dv/formal/ring_writer/ring_writer.sby TASK
# accounting: the record FIFO's storage is cut to free read data. Its order
# is the fifo proof's, and the bursts' order is the axi_writer proof's. The
# task also proves that WR_PTR steps only over a single record or a whole
# pair, with a slave that answers only loaded bursts and a fixed ring size.
# seq: the FIFO keeps the top 32 bits of each entry, which hold the sequence
# number of a dump or shape record, and the rest reads free.
[tasks]
accounting
seq

[options]
accounting: mode prove
accounting: depth 4
seq: mode prove
seq: depth 2

[engines]
smtbmc bitwuzla

[script]
accounting: read_slang csl_pkg.sv csl_rf_1r1w_mask_cut.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_record_build.sv csl_ring_ctrl.sv csl_axi_writer.sv csl_ring_writer.sv csl_ring_writer_fv.sv csl_ring_writer_bind.sv --top csl_ring_writer
seq: read_slang csl_pkg.sv csl_rf_1r1w_mask_top.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_record_build.sv csl_ring_ctrl.sv csl_axi_writer.sv csl_ring_writer.sv csl_ring_seq_fv.sv csl_ring_seq_bind.sv --top csl_ring_writer
prep -top csl_ring_writer
async2sync

[files]
rtl/csl_pkg.sv
accounting: dv/formal/common/csl_rf_1r1w_mask_cut.sv
seq: dv/formal/common/csl_rf_1r1w_mask_top.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
rtl/host/csl_record_build.sv
rtl/host/csl_ring_ctrl.sv
rtl/host/csl_axi_writer.sv
rtl/host/csl_ring_writer.sv
accounting: dv/formal/ring_writer/csl_ring_writer_fv.sv
accounting: dv/formal/ring_writer/csl_ring_writer_bind.sv
seq: dv/formal/ring_writer/csl_ring_seq_fv.sv
seq: dv/formal/ring_writer/csl_ring_seq_bind.sv
