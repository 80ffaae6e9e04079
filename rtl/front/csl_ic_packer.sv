// Packs the conditioned sign and magnitude bits into 16-sample blocks.
// A finished block is copied to the output register, and block_valid is
// raised exactly CSL_SWEEP_DELAY - 1 cycles after the accept of its last
// sample, so the sweep starts CSL_SWEEP_DELAY cycles after that accept.
module csl_ic_packer
  import csl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                front_packer_block_end,
    input  logic                                front_packer_valid_s7,
    input  logic       [CSL_SAMPLE_INDEX_W-1:0] front_packer_sample_s1,
    input  logic       [ CSL_BLOCK_INDEX_W-1:0] front_packer_block_s1,
    input  logic                                front_packer_pps_s1,
    input  logic                                requant_packer_sign_i_s7,
    input  logic                                requant_packer_mag_i_s7,
    input  logic                                requant_packer_sign_q_s7,
    input  logic                                requant_packer_mag_q_s7,
    output logic                                packer_track_block_valid,
    output csl_block_t                          packer_track_block,
    output logic                                packer_strobe_pps_valid,
    output logic       [CSL_SAMPLE_INDEX_W-1:0] packer_strobe_pps_sample
);

  localparam int unsigned WAIT_W = $clog2(CSL_SWEEP_DELAY);
  localparam logic [WAIT_W-1:0] WAIT_LOAD = WAIT_W'(CSL_SWEEP_DELAY - 2);
  localparam logic [CSL_SAMPLE_INDEX_W-1:0] LAST_SAMPLE = '1;

  logic [ CSL_BLOCK_SAMPLES-1:0] fill_sign_i;
  logic [ CSL_BLOCK_SAMPLES-1:0] fill_mag_i;
  logic [ CSL_BLOCK_SAMPLES-1:0] fill_sign_q;
  logic [ CSL_BLOCK_SAMPLES-1:0] fill_mag_q;
  logic [ CSL_BLOCK_SAMPLES-1:0] sample_bit;
  logic [ CSL_BLOCK_SAMPLES-1:0] sign_i_next;
  logic [ CSL_BLOCK_SAMPLES-1:0] mag_i_next;
  logic [ CSL_BLOCK_SAMPLES-1:0] sign_q_next;
  logic [ CSL_BLOCK_SAMPLES-1:0] mag_q_next;
  logic                          fill_pps_valid;
  logic [CSL_SAMPLE_INDEX_W-1:0] fill_pps_sample;
  logic                          pps_valid_next;
  logic [CSL_SAMPLE_INDEX_W-1:0] pps_sample_next;
  logic [            WAIT_W-1:0] wait_count;

  assign sample_bit  = CSL_BLOCK_SAMPLES'(1) << front_packer_sample_s1;

  // Fill buffer
  assign sign_i_next = (fill_sign_i & ~sample_bit) | (requant_packer_sign_i_s7 ? sample_bit : '0);
  assign mag_i_next  = (fill_mag_i & ~sample_bit) | (requant_packer_mag_i_s7 ? sample_bit : '0);
  assign sign_q_next = (fill_sign_q & ~sample_bit) | (requant_packer_sign_q_s7 ? sample_bit : '0);
  assign mag_q_next  = (fill_mag_q & ~sample_bit) | (requant_packer_mag_q_s7 ? sample_bit : '0);

  always_ff @(posedge clk) begin
    if (front_packer_valid_s7) begin
      fill_sign_i <= sign_i_next;
      fill_mag_i  <= mag_i_next;
      fill_sign_q <= sign_q_next;
      fill_mag_q  <= mag_q_next;
    end
  end

  // PPS sample of the block
  // The first PPS in a block is kept. Only one can fall in a block unless the
  // PPS period is below 16 samples.
  always_comb begin
    pps_valid_next  = fill_pps_valid;
    pps_sample_next = fill_pps_sample;
    if (front_packer_sample_s1 == '0) begin
      pps_valid_next = 1'b0;
    end
    if (front_packer_pps_s1 && !pps_valid_next) begin
      pps_valid_next  = 1'b1;
      pps_sample_next = front_packer_sample_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pps_valid  <= 1'b0;
      fill_pps_sample <= '0;
    end else if (front_packer_valid_s7) begin
      fill_pps_valid  <= pps_valid_next;
      fill_pps_sample <= pps_sample_next;
    end
  end

  // Output block
  always_ff @(posedge clk) begin
    if (front_packer_valid_s7 && (front_packer_sample_s1 == LAST_SAMPLE)) begin
      packer_track_block.index  <= front_packer_block_s1;
      packer_track_block.sign_i <= sign_i_next;
      packer_track_block.mag_i  <= mag_i_next;
      packer_track_block.sign_q <= sign_q_next;
      packer_track_block.mag_q  <= mag_q_next;
      packer_track_block.blank  <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packer_strobe_pps_valid  <= 1'b0;
      packer_strobe_pps_sample <= '0;
    end else if (front_packer_valid_s7 && (front_packer_sample_s1 == LAST_SAMPLE)) begin
      packer_strobe_pps_valid  <= pps_valid_next;
      packer_strobe_pps_sample <= pps_sample_next;
    end
  end

  // Sweep timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count               <= '0;
      packer_track_block_valid <= 1'b0;
    end else begin
      packer_track_block_valid <= (wait_count == WAIT_W'(1));
      if (front_packer_block_end) begin
        wait_count <= WAIT_LOAD;
      end else if (wait_count != '0) begin
        wait_count <= wait_count - 1'b1;
      end
    end
  end

endmodule
