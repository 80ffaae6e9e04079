rtl/csl_pkg.sv
rtl/track/csl_nco_stage.sv
rtl/chk/csl_nco_chk.sv
dv/unit/nco/tb_nco.sv
