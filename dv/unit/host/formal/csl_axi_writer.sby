# From the repository root: sby -f -d <build folder> dv/unit/host/formal/csl_axi_writer.sby prove
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
prove: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_axi_writer.sv csl_axi_writer_fv.sv --top csl_axi_writer_fv
prep -top csl_axi_writer_fv
async2sync

[files]
rtl/csl_pkg.sv
rtl/host/csl_axi_writer.sv
dv/unit/host/formal/csl_axi_writer_fv.sv
