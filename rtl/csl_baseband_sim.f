// Simulation build of csl_baseband: the synthesizable build, then the RAM macro
// models and the checkers
-f rtl/csl_baseband.f

// RAM macro models
dv/macros/csl_macro_pkg.sv
dv/macros/csl_sram_model.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_64x64.sv

// Checkers
rtl/chk/csl_acq_chk.sv
rtl/chk/csl_acq_queue_order_chk.sv
rtl/chk/csl_axi_wr_chk.sv
rtl/chk/csl_axil_chk.sv
rtl/chk/csl_codegen_chk.sv
rtl/chk/csl_commit_order_chk.sv
rtl/chk/csl_corr_chk.sv
rtl/chk/csl_ctx_store_chk.sv
rtl/chk/csl_dump_queue_chk.sv
rtl/chk/csl_fifo_chk.sv
rtl/chk/csl_front_chk.sv
rtl/chk/csl_generation_chk.sv
rtl/chk/csl_host_chk.sv
rtl/chk/csl_host_irq_chk.sv
rtl/chk/csl_host_win_chk.sv
rtl/chk/csl_ic_notch_chk.sv
rtl/chk/csl_lifecycle_chk.sv
rtl/chk/csl_cmd_check_chk.sv
rtl/chk/csl_loop_disc_chk.sv
rtl/chk/csl_loop_chk.sv
rtl/chk/csl_loop_order_chk.sv
rtl/chk/csl_meas_buffer_chk.sv
rtl/chk/csl_nco_chk.sv
rtl/chk/csl_ring_order_chk.sv
rtl/chk/csl_shape_fifo_chk.sv
rtl/chk/csl_sync_chk.sv
rtl/chk/csl_sync_order_chk.sv
rtl/chk/csl_top_chk.sv
rtl/chk/csl_track_chk.sv
rtl/chk/csl_update_order_chk.sv
rtl/chk/csl_writer_order_chk.sv
