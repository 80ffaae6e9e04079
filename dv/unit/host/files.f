rtl/csl_pkg.sv
dv/macros/csl_macro_pkg.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeregfile_64x64.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
rtl/host/csl_axil_slave.sv
rtl/host/csl_host_chan.sv
rtl/host/csl_host_global.sv
rtl/host/csl_host_ring_regs.sv
rtl/host/csl_host_stage.sv
rtl/host/csl_host_win.sv
rtl/host/csl_host_regs.sv
rtl/host/csl_host_irq.sv
rtl/host/csl_record_build.sv
rtl/host/csl_ring_ctrl.sv
rtl/host/csl_axi_writer.sv
rtl/host/csl_ring_writer.sv
rtl/host/csl_host.sv
rtl/chk/csl_fifo_chk.sv
rtl/chk/csl_axil_chk.sv
rtl/chk/csl_axi_wr_chk.sv
rtl/chk/csl_host_chk.sv
rtl/chk/csl_host_irq_chk.sv
rtl/chk/csl_ring_order_chk.sv
rtl/chk/csl_host_win_chk.sv
