// Channel staging registers and their read-back
module csl_host_stage
  import csl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             regs_stage_write,
    input  logic       [CSL_AXIL_ADDR_W-1:0] regs_stage_addr,
    input  logic       [CSL_AXIL_DATA_W-1:0] regs_stage_wdata,
    output logic                             stage_regs_hit,
    output logic       [CSL_AXIL_DATA_W-1:0] stage_regs_rdata,
    output csl_start_t                       stage_image,
    output logic       [     CSL_FIELDS-1:0] stage_mask
);

  // Register offsets
  localparam logic [15:0] AddrStCarrPhase = 16'h0200;
  localparam logic [15:0] AddrStCarrFreq = 16'h0204;
  localparam logic [15:0] AddrStCodeRate = 16'h0208;
  localparam logic [15:0] AddrStCodeFrac = 16'h020C;
  localparam logic [15:0] AddrStCodeChip = 16'h0210;
  localparam logic [15:0] AddrStCodeLen = 16'h0214;
  localparam logic [15:0] AddrStStartLo = 16'h0218;
  localparam logic [15:0] AddrStStartHi = 16'h021C;
  localparam logic [15:0] AddrStGenCtrl = 16'h0220;
  localparam logic [15:0] AddrStMemBase = 16'h0224;
  localparam logic [15:0] AddrStLfsr = 16'h0230;
  localparam logic [15:0] AddrStSecCtrl = 16'h0270;
  localparam logic [15:0] AddrStSecPilot = 16'h0280;
  localparam logic [15:0] AddrStSecData = 16'h0290;
  localparam logic [15:0] AddrStCorr = 16'h02A0;
  localparam logic [15:0] AddrStInterval = 16'h02A4;
  localparam logic [15:0] AddrStMask = 16'h02A8;
  localparam logic [15:0] AddrStLoop = 16'h02C0;
  localparam logic [15:0] AddrStSync = 16'h02E0;
  localparam logic [15:0] AddrStShape = 16'h02E4;

  localparam int unsigned LfsrStride = 32;

  // Reset values
  localparam logic [CSL_OFFSET_W-1:0] OffsetReset = CSL_OFFSET_W'(8);
  localparam logic [CSL_INTERVAL_W-1:0] IntervalReset = CSL_INTERVAL_W'(1);

  logic [15:0] addr;
  logic [31:0] wdata;
  logic [ 1:0] sec_word;
  logic [ 3:0] lfsr_word;
  logic [ 2:0] loop_word;
  logic [31:0] read_value;

  assign addr = regs_stage_addr;
  assign wdata = regs_stage_wdata;
  assign sec_word = addr[3:2];
  assign lfsr_word = addr[5:2] - AddrStLfsr[5:2];
  assign loop_word = addr[4:2];

  // Decode and read mux
  always_comb begin
    stage_regs_hit = 1'b1;
    read_value = '0;
    if (addr[1:0] != 2'b00) begin
      stage_regs_hit = 1'b0;
    end else if (addr[15:4] == AddrStSecPilot[15:4]) begin
      read_value = stage_image.setup.slot.sec_pilot[32*sec_word+:32];
    end else if (addr[15:4] == AddrStSecData[15:4]) begin
      read_value = stage_image.setup.slot.sec_data[32*sec_word+:32];
    end else if (addr[15:5] == AddrStLoop[15:5]) begin
      read_value = stage_image.setup.loop_cfg[loop_word];
    end else begin
      unique case (addr)
        AddrStCarrPhase: begin
          read_value = stage_image.carr_phase;
        end
        AddrStCarrFreq: begin
          read_value = stage_image.carr_freq;
        end
        AddrStCodeRate: begin
          read_value = stage_image.code_rate;
        end
        AddrStCodeFrac: begin
          read_value = stage_image.code_frac;
        end
        AddrStCodeChip: begin
          read_value = 32'(stage_image.code_chip);
        end
        AddrStCodeLen: begin
          read_value = 32'(stage_image.setup.slot.code_len);
        end
        AddrStStartLo: begin
          read_value = stage_image.start_block[31:0];
        end
        AddrStStartHi: begin
          read_value = 32'(stage_image.start_block[CSL_BLOCK_INDEX_W-1:32]);
        end
        AddrStGenCtrl: begin
          read_value = {
            25'd0,
            stage_image.setup.slot.boc_log2,
            1'b0,
            stage_image.setup.slot.mux,
            stage_image.setup.slot.data_mem,
            stage_image.setup.slot.pilot_mem
          };
        end
        AddrStMemBase: begin
          read_value = {
            4'd0, stage_image.setup.slot.mem_base_data, 4'd0, stage_image.setup.slot.mem_base_pilot
          };
        end
        AddrStLfsr, AddrStLfsr + 16'h0004, AddrStLfsr + 16'h0008, AddrStLfsr + 16'h000C,
        AddrStLfsr + 16'h0010, AddrStLfsr + 16'h0014, AddrStLfsr + 16'h0020,
        AddrStLfsr + 16'h0024, AddrStLfsr + 16'h0028, AddrStLfsr + 16'h002C,
        AddrStLfsr + 16'h0030, AddrStLfsr + 16'h0034: begin
          unique case (lfsr_word[2:0])
            3'd0: read_value = 32'(stage_image.setup.slot.lfsr[lfsr_word[3]].taps);
            3'd1: read_value = 32'(stage_image.setup.slot.lfsr[lfsr_word[3]].init);
            3'd2: read_value = 32'(stage_image.setup.slot.lfsr[lfsr_word[3]].mask_pilot);
            3'd3: read_value = 32'(stage_image.setup.slot.lfsr[lfsr_word[3]].mask_data);
            3'd4: read_value = 32'(stage_image.setup.slot.lfsr[lfsr_word[3]].short_len);
            default: begin
              read_value = {
                22'd0,
                stage_image.setup.slot.lfsr[lfsr_word[3]].epoch_reset,
                stage_image.setup.slot.lfsr[lfsr_word[3]].galois,
                3'd0,
                stage_image.setup.slot.lfsr[lfsr_word[3]].stages
              };
            end
          endcase
        end
        AddrStSecCtrl: begin
          read_value = {
            1'b0,
            stage_image.setup.slot.sec_data_init,
            stage_image.setup.slot.sec_data_len,
            1'b0,
            stage_image.setup.slot.sec_pilot_init,
            stage_image.setup.slot.sec_pilot_len
          };
        end
        AddrStCorr: begin
          read_value = {
            19'd0,
            stage_image.setup.slot.offset_very_early,
            3'd0,
            stage_image.setup.slot.offset_early
          };
        end
        AddrStInterval: begin
          read_value = {
            15'd0,
            stage_image.setup.slot.one_bit,
            2'd0,
            stage_image.setup.slot.sum_shift,
            2'd0,
            stage_image.setup.slot.align,
            3'd0,
            stage_image.setup.slot.interval_epochs
          };
        end
        AddrStMask: begin
          read_value = 32'(stage_mask);
        end
        AddrStSync: begin
          read_value = 32'(stage_image.setup.sync_cfg);
        end
        AddrStShape: begin
          read_value = {
            10'd0,
            stage_image.setup.slot.shape.step,
            stage_image.setup.slot.shape.first,
            7'd0,
            stage_image.setup.slot.shape.enable
          };
        end
        default: begin
          stage_regs_hit = 1'b0;
        end
      endcase
    end
  end

  assign stage_regs_rdata = read_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_image <= '0;
      stage_image.setup.slot.offset_early <= OffsetReset;
      stage_image.setup.slot.offset_very_early <= OffsetReset;
      stage_image.setup.slot.interval_epochs <= IntervalReset;
      stage_mask <= '0;
    end else if (regs_stage_write) begin
      if (addr[15:4] == AddrStSecPilot[15:4]) begin
        stage_image.setup.slot.sec_pilot[32*sec_word+:32] <= wdata;
      end
      if (addr[15:4] == AddrStSecData[15:4]) begin
        stage_image.setup.slot.sec_data[32*sec_word+:32] <= wdata;
      end
      if (addr[15:5] == AddrStLoop[15:5]) begin
        stage_image.setup.loop_cfg[loop_word] <= wdata;
      end
      for (int g = 0; g < 2; g++) begin
        if (addr == AddrStLfsr + 16'(LfsrStride * g)) begin
          stage_image.setup.slot.lfsr[g].taps <= wdata[CSL_LFSR_W-1:0];
        end
        if (addr == AddrStLfsr + 16'(LfsrStride * g + 4)) begin
          stage_image.setup.slot.lfsr[g].init <= wdata[CSL_LFSR_W-1:0];
        end
        if (addr == AddrStLfsr + 16'(LfsrStride * g + 8)) begin
          stage_image.setup.slot.lfsr[g].mask_pilot <= wdata[CSL_LFSR_W-1:0];
        end
        if (addr == AddrStLfsr + 16'(LfsrStride * g + 12)) begin
          stage_image.setup.slot.lfsr[g].mask_data <= wdata[CSL_LFSR_W-1:0];
        end
        if (addr == AddrStLfsr + 16'(LfsrStride * g + 16)) begin
          stage_image.setup.slot.lfsr[g].short_len <= wdata[CSL_SHORT_W-1:0];
        end
        if (addr == AddrStLfsr + 16'(LfsrStride * g + 20)) begin
          stage_image.setup.slot.lfsr[g].stages <= wdata[CSL_LFSR_STAGES_W-1:0];
          stage_image.setup.slot.lfsr[g].galois <= wdata[8];
          stage_image.setup.slot.lfsr[g].epoch_reset <= wdata[9];
        end
      end
      unique case (addr)
        AddrStCarrPhase: stage_image.carr_phase <= wdata;
        AddrStCarrFreq: stage_image.carr_freq <= wdata;
        AddrStCodeRate: stage_image.code_rate <= wdata;
        AddrStCodeFrac: stage_image.code_frac <= wdata;
        AddrStCodeChip: stage_image.code_chip <= wdata[CSL_CHIP_W-1:0];
        AddrStCodeLen: stage_image.setup.slot.code_len <= wdata[CSL_CHIP_W-1:0];
        AddrStStartLo: stage_image.start_block[31:0] <= wdata;
        AddrStStartHi: stage_image.start_block[CSL_BLOCK_INDEX_W-1:32] <= wdata[27:0];
        AddrStGenCtrl: begin
          stage_image.setup.slot.pilot_mem <= wdata[0];
          stage_image.setup.slot.data_mem <= wdata[1];
          stage_image.setup.slot.mux <= wdata[2];
          stage_image.setup.slot.boc_log2 <= wdata[6:4];
        end
        AddrStMemBase: begin
          stage_image.setup.slot.mem_base_pilot <= wdata[11:0];
          stage_image.setup.slot.mem_base_data  <= wdata[27:16];
        end
        AddrStSecCtrl: begin
          stage_image.setup.slot.sec_pilot_len  <= wdata[7:0];
          stage_image.setup.slot.sec_pilot_init <= wdata[14:8];
          stage_image.setup.slot.sec_data_len   <= wdata[23:16];
          stage_image.setup.slot.sec_data_init  <= wdata[30:24];
        end
        AddrStCorr: begin
          stage_image.setup.slot.offset_early <= wdata[4:0];
          stage_image.setup.slot.offset_very_early <= wdata[12:8];
        end
        AddrStInterval: begin
          stage_image.setup.slot.interval_epochs <= wdata[4:0];
          stage_image.setup.slot.align <= csl_align_e'(wdata[9:8]);
          stage_image.setup.slot.sum_shift <= wdata[13:12];
          stage_image.setup.slot.one_bit <= wdata[16];
        end
        AddrStMask: stage_mask <= wdata[CSL_FIELDS-1:0];
        AddrStSync: stage_image.setup.sync_cfg <= wdata[CSL_SYNC_CFG_W-1:0];
        AddrStShape: begin
          stage_image.setup.slot.shape.enable <= wdata[0];
          stage_image.setup.slot.shape.first  <= wdata[15:8];
          stage_image.setup.slot.shape.step   <= wdata[21:16];
        end
        default: begin
        end
      endcase
    end
  end

endmodule
