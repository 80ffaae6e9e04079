rtl/csl_pkg.sv
rtl/track/csl_codegen_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_sram_1p.sv
rtl/track/csl_nco_stage.sv
rtl/track/csl_codegen_step.sv
rtl/track/csl_codegen_replica.sv
rtl/track/csl_codegen_stage.sv
rtl/track/csl_code_mem.sv
rtl/chk/csl_nco_chk.sv
rtl/chk/csl_codegen_chk.sv
dv/unit/codegen/tb_codegen.sv
