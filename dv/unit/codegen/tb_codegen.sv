// NCO stage, code generator stage and code SRAM with flat ports for the C++ testbench
module tb_codegen
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           in_valid,
    input  logic [                      CSL_CHANNEL_W-1:0] in_channel,
    input  logic [                                    2:0] in_state,
    input  logic [                         CSL_FRAC_W-1:0] in_code_frac,
    input  logic [                         CSL_CHIP_W-1:0] in_code_chip,
    input  logic [                         CSL_RATE_W-1:0] in_code_rate,
    input  logic                                           in_sec_load,
    input  logic [                    CSL_SEC_INDEX_W-1:0] in_sec_load_index,
    input  logic                                           in_epoch_at_first,
    input  logic [                CSL_CODEGEN_STATE_W-1:0] in_codegen,
    input  logic [                         CSL_LFSR_W-1:0] in_taps0,
    input  logic [                         CSL_LFSR_W-1:0] in_init0,
    input  logic [                         CSL_LFSR_W-1:0] in_mask_pilot0,
    input  logic [                         CSL_LFSR_W-1:0] in_mask_data0,
    input  logic [                        CSL_SHORT_W-1:0] in_short0,
    input  logic [                  CSL_LFSR_STAGES_W-1:0] in_stages0,
    input  logic                                           in_galois0,
    input  logic                                           in_epoch_reset0,
    input  logic [                         CSL_LFSR_W-1:0] in_taps1,
    input  logic [                         CSL_LFSR_W-1:0] in_init1,
    input  logic [                         CSL_LFSR_W-1:0] in_mask_pilot1,
    input  logic [                         CSL_LFSR_W-1:0] in_mask_data1,
    input  logic [                        CSL_SHORT_W-1:0] in_short1,
    input  logic [                  CSL_LFSR_STAGES_W-1:0] in_stages1,
    input  logic                                           in_galois1,
    input  logic                                           in_epoch_reset1,
    input  logic                                           in_pilot_mem,
    input  logic                                           in_data_mem,
    input  logic                                           in_mux,
    input  logic [                          CSL_BOC_W-1:0] in_boc_log2,
    input  logic [                    CSL_CODE_ADDR_W-1:0] in_mem_base_pilot,
    input  logic [                    CSL_CODE_ADDR_W-1:0] in_mem_base_data,
    input  logic [                         CSL_CHIP_W-1:0] in_code_len,
    input  logic [                        CSL_SEC_MAX-1:0] in_sec_pilot,
    input  logic [                      CSL_SEC_LEN_W-1:0] in_sec_pilot_len,
    input  logic [                    CSL_SEC_INDEX_W-1:0] in_sec_pilot_init,
    input  logic [                        CSL_SEC_MAX-1:0] in_sec_data,
    input  logic [                      CSL_SEC_LEN_W-1:0] in_sec_data_len,
    input  logic [                    CSL_SEC_INDEX_W-1:0] in_sec_data_init,
    input  logic [                       CSL_OFFSET_W-1:0] in_offset_early,
    input  logic [                       CSL_OFFSET_W-1:0] in_offset_very_early,
    input  logic                                           in_shape_enable,
    input  logic [                 CSL_SHAPE_OFFSET_W-1:0] in_shape_first,
    input  logic [                   CSL_SHAPE_STEP_W-1:0] in_shape_step,
    input  logic                                           acq_mem_req,
    input  logic [                    CSL_CODE_ADDR_W-1:0] acq_mem_addr,
    output logic                                           mem_acq_done,
    output logic [                    CSL_CODE_DATA_W-1:0] mem_acq_rdata,
    input  logic                                           host_mem_req,
    input  logic                                           host_mem_write,
    input  logic [                    CSL_CODE_ADDR_W-1:0] host_mem_addr,
    input  logic [                    CSL_CODE_DATA_W-1:0] host_mem_wdata,
    output logic                                           mem_host_done,
    output logic [                    CSL_CODE_DATA_W-1:0] mem_host_rdata,
    output logic                                           out_valid,
    output logic [                      CSL_CHANNEL_W-1:0] out_channel,
    output logic [                                    2:0] out_state,
    output logic [                         CSL_FRAC_W-1:0] out_code_frac,
    output logic [                         CSL_CHIP_W-1:0] out_code_chip,
    output logic                                           out_epoch_at_first,
    output logic                                           out_epoch_valid,
    output logic [                 CSL_SAMPLE_INDEX_W-1:0] out_epoch_sample,
    output logic [                CSL_CODEGEN_STATE_W-1:0] out_codegen,
    output logic [CSL_CORRELATORS*CSL_BLOCK_SAMPLES*2-1:0] out_replica,
    output logic [ CSL_SHAPE_TAPS*CSL_BLOCK_SAMPLES*2-1:0] out_tap_replica,
    output logic                                           mem_read,
    output logic [                    CSL_CODE_ADDR_W-1:0] mem_addr
);

  csl_slot_t                       slot_in;

  csl_codegen_state_t codegen_in;
  csl_slot_t                       slot_nco;
  // The test reads only the fields it drives or checks
  /* verilator lint_off UNUSEDSIGNAL */
  csl_slot_t                       slot_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CSL_CODE_DATA_W-1:0] mem_data;

  always_comb begin
    slot_in                           = '0;
    slot_in.valid                     = in_valid;
    slot_in.channel                   = in_channel;
    slot_in.state                     = csl_ch_state_e'(in_state);
    slot_in.ctx.code_frac             = in_code_frac;
    slot_in.ctx.code_chip             = in_code_chip;
    slot_in.ctx.code_rate             = in_code_rate;
    slot_in.ctx.epoch_at_first        = in_epoch_at_first;
    codegen_in                        = csl_codegen_state_t'(in_codegen);
    if (in_sec_load) begin
      codegen_in.gen.sec_load       = 1'b1;
      codegen_in.gen.sec_load_index = in_sec_load_index;
    end
    slot_in.ctx.codegen               = CSL_CODEGEN_STATE_W'(codegen_in);
    slot_in.setup.lfsr[0].taps        = in_taps0;
    slot_in.setup.lfsr[0].init        = in_init0;
    slot_in.setup.lfsr[0].mask_pilot  = in_mask_pilot0;
    slot_in.setup.lfsr[0].mask_data   = in_mask_data0;
    slot_in.setup.lfsr[0].short_len   = in_short0;
    slot_in.setup.lfsr[0].stages      = in_stages0;
    slot_in.setup.lfsr[0].galois      = in_galois0;
    slot_in.setup.lfsr[0].epoch_reset = in_epoch_reset0;
    slot_in.setup.lfsr[1].taps        = in_taps1;
    slot_in.setup.lfsr[1].init        = in_init1;
    slot_in.setup.lfsr[1].mask_pilot  = in_mask_pilot1;
    slot_in.setup.lfsr[1].mask_data   = in_mask_data1;
    slot_in.setup.lfsr[1].short_len   = in_short1;
    slot_in.setup.lfsr[1].stages      = in_stages1;
    slot_in.setup.lfsr[1].galois      = in_galois1;
    slot_in.setup.lfsr[1].epoch_reset = in_epoch_reset1;
    slot_in.setup.pilot_mem           = in_pilot_mem;
    slot_in.setup.data_mem            = in_data_mem;
    slot_in.setup.mux                 = in_mux;
    slot_in.setup.boc_log2            = in_boc_log2;
    slot_in.setup.mem_base_pilot      = in_mem_base_pilot;
    slot_in.setup.mem_base_data       = in_mem_base_data;
    slot_in.setup.code_len            = in_code_len;
    slot_in.setup.sec_pilot           = in_sec_pilot;
    slot_in.setup.sec_pilot_len       = in_sec_pilot_len;
    slot_in.setup.sec_pilot_init      = in_sec_pilot_init;
    slot_in.setup.sec_data            = in_sec_data;
    slot_in.setup.sec_data_len        = in_sec_data_len;
    slot_in.setup.sec_data_init       = in_sec_data_init;
    slot_in.setup.offset_early        = in_offset_early;
    slot_in.setup.offset_very_early   = in_offset_very_early;
    slot_in.setup.shape.enable        = in_shape_enable;
    slot_in.setup.shape.first         = in_shape_first;
    slot_in.setup.shape.step          = in_shape_step;
  end

  csl_nco_stage u_nco (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_in (slot_in),
      .slot_out(slot_nco)
  );

  csl_codegen_stage u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_in         (slot_nco),
      .slot_out        (slot_out),
      .codegen_mem_read(mem_read),
      .codegen_mem_addr(mem_addr),
      .mem_codegen_data(mem_data)
  );

  csl_code_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .codegen_mem_read(mem_read),
      .codegen_mem_addr(mem_addr),
      .mem_codegen_data(mem_data),
      .acq_mem_req     (acq_mem_req),
      .acq_mem_addr    (acq_mem_addr),
      .mem_acq_done    (mem_acq_done),
      .mem_acq_rdata   (mem_acq_rdata),
      .host_mem_req    (host_mem_req),
      .host_mem_write  (host_mem_write),
      .host_mem_addr   (host_mem_addr),
      .host_mem_wdata  (host_mem_wdata),
      .mem_host_done   (mem_host_done),
      .mem_host_rdata  (mem_host_rdata)
  );

  assign out_valid          = slot_out.valid;
  assign out_channel        = slot_out.channel;
  assign out_state          = slot_out.state;
  assign out_code_frac      = slot_out.ctx.code_frac;
  assign out_code_chip      = slot_out.ctx.code_chip;
  assign out_epoch_at_first = slot_out.ctx.epoch_at_first;
  assign out_epoch_valid    = slot_out.nco.epoch_valid;
  assign out_epoch_sample   = slot_out.nco.epoch_sample;
  assign out_codegen        = slot_out.ctx.codegen;
  assign out_replica        = slot_out.replica;
  assign out_tap_replica    = slot_out.tap_replica;

endmodule
