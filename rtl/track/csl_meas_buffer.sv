// Measurement buffer for one strobe.
// The sweep that carries a strobe writes one entry per channel, in channel
// order, and the host side reads them back in the same order while the sweep
// is still writing. On the way in, the loop status is read and the PCPC
// residual is evaluated at the strobe sample over five stages, with its whole
// cycles added to the carrier cycle count so that the measured phase never
// wraps between two updates. The buffer
// frees itself when the host has taken the last channel, and the front end
// holds back the next strobe until then.
module csl_meas_buffer
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the strobe, the header and the measured fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t slot_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic meas_status_read,
    output logic [CSL_CHANNEL_W-1:0] meas_status_channel,
    input csl_loop_status_t status_meas,
    input logic [CSL_STATUS_BLOCK_W-1:0] status_meas_block,
    output logic buffer_host_valid,
    output csl_meas_t buffer_host_meas,
    output logic [CSL_SAMPLE_COUNT_W-1:0] buffer_host_strobe_sample,
    output logic [CSL_SEQ_W-1:0] buffer_host_strobe_index,
    input logic host_buffer_ready
);

  localparam int unsigned ADDR_W = $clog2(CSL_CHANNELS);
  localparam int unsigned COUNT_W = $clog2(CSL_CHANNELS + 1);
  localparam logic [COUNT_W-1:0] LAST_CHANNEL = COUNT_W'(CSL_CHANNELS - 1);

  // Entry of the incoming slot
  logic      slot_write_s0;
  logic      measured_s0;
  csl_meas_t slot_entry_s0;

  assign measured_s0 = csl_ch_started(slot_in.state);

  always_comb begin
    slot_write_s0 = slot_in.valid && slot_in.strobe.valid;

    slot_entry_s0 = '0;
    slot_entry_s0.channel = slot_in.channel;
    slot_entry_s0.generation = slot_in.generation;
    slot_entry_s0.state = slot_in.state;
    if (measured_s0) begin
      slot_entry_s0.code_frac   = slot_in.nco.meas_code_frac;
      slot_entry_s0.code_chip   = slot_in.nco.meas_code_chip;
      slot_entry_s0.epoch_count = slot_in.nco.meas_epoch_count;
      slot_entry_s0.code_rate   = slot_in.ctx.code_rate;
      slot_entry_s0.carr_phase  = slot_in.nco.meas_carr_phase;
      slot_entry_s0.carr_freq   = slot_in.ctx.carr_freq;
      slot_entry_s0.carr_cycles = slot_in.nco.meas_carr_cycles;
    end
  end

  assign meas_status_read    = slot_write_s0;
  assign meas_status_channel = slot_in.channel;

  // Status and residual stages, the write in s6
  logic                    write_s1;
  csl_meas_t               entry_s1;
  logic                    measured_s1;
  logic      [COUNT_W-1:0] fill_count;
  logic      [COUNT_W-1:0] issue_count;
  logic      [COUNT_W-1:0] pop_count;
  logic                    pop_fire;
  logic                    drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1 <= 1'b0;
    end else begin
      write_s1 <= slot_write_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write_s0) begin
      entry_s1    <= slot_entry_s0;
      measured_s1 <= measured_s0;
    end
  end

  // The strobe fields are the same on every slot of the sweep
  logic [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s1;
  logic [         CSL_SEQ_W-1:0] strobe_index_s1;

  always_ff @(posedge clk) begin
    if (slot_write_s0) begin
      strobe_sample_s1 <= {slot_in.block.index, slot_in.strobe.sample};
      strobe_index_s1  <= slot_in.strobe.index;
    end
  end

  // Samples since the status block, modulo 2^32
  logic      [                   5:1] write_stage;
  csl_meas_t                          entry_s2;
  csl_meas_t                          entry_s3;
  csl_meas_t                          entry_s4;
  csl_meas_t                          entry_s5;
  csl_meas_t                          entry_s6;
  logic      [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s2;
  logic      [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s3;
  logic      [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s4;
  logic      [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s5;
  logic      [CSL_SAMPLE_COUNT_W-1:0] strobe_sample_s6;
  logic      [         CSL_SEQ_W-1:0] strobe_index_s2;
  logic      [         CSL_SEQ_W-1:0] strobe_index_s3;
  logic      [         CSL_SEQ_W-1:0] strobe_index_s4;
  logic      [         CSL_SEQ_W-1:0] strobe_index_s5;
  logic      [         CSL_SEQ_W-1:0] strobe_index_s6;
  logic      [                  31:0] elapsed_s2;
  logic      [                  31:0] phase_s2;
  logic      [                  31:0] rate_s2;
  logic      [                  15:0] product_s3        [4][4];
  logic      [                  31:0] correction_s3;
  logic      [                  31:0] phase_s3;
  logic      [                  32:0] partial_s4;
  logic      [                  32:0] cross_s4;
  logic      [                  31:0] product_high_s4;
  logic      [                  32:0] residual_sum_s4;
  logic      [                  31:0] residual_s5;
  logic                               residual_carry_s5;
  logic                               write_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_stage <= '0;
    end else begin
      write_stage <= {write_stage[4:1], write_s1};
    end
  end

  assign write_s6 = write_stage[5];

  always_ff @(posedge clk) begin
    if (write_s1) begin
      entry_s2         <= entry_s1;
      strobe_sample_s2 <= strobe_sample_s1;
      strobe_index_s2  <= strobe_index_s1;
      if (measured_s1) begin
        entry_s2.cn0    <= status_meas.cn0;
        entry_s2.status <= status_meas.flags;
      end
      elapsed_s2 <= strobe_sample_s1[31:0] - {status_meas_block, 4'd0};
      phase_s2   <= measured_s1 ? status_meas.residual_phase : '0;
      rate_s2    <= measured_s1 ? status_meas.residual_rate : '0;
    end
  end

  // Products of every byte of the elapsed count with every byte of the
  // rate, added up into the low, cross and high sums in the next stage. Whole
  // 16 x 16 products here missed the clock, because every operand bit drives
  // some 32 gates. The rate is signed and the elapsed count is not, so a
  // negative rate also takes the elapsed count off the cycles.
  always_ff @(posedge clk) begin
    if (write_stage[1]) begin
      entry_s3         <= entry_s2;
      strobe_sample_s3 <= strobe_sample_s2;
      strobe_index_s3  <= strobe_index_s2;
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          product_s3[i][j] <= elapsed_s2[8*i+:8] * rate_s2[8*j+:8];
        end
      end
      correction_s3 <= rate_s2[31] ? elapsed_s2 : '0;
      phase_s3      <= phase_s2;
    end
  end

  // Low, cross and high products
  always_ff @(posedge clk) begin
    if (write_stage[2]) begin
      entry_s4 <= entry_s3;
      entry_s4.carr_cycles <= entry_s3.carr_cycles - CSL_CYCLES_W'(correction_s3);
      strobe_sample_s4 <= strobe_sample_s3;
      strobe_index_s4 <= strobe_index_s3;
      partial_s4 <= 33'(phase_s3) + 33'(product_s3[0][0]) + 33'({product_s3[0][1], 8'd0}) +
          33'({product_s3[1][0], 8'd0}) + 33'({product_s3[1][1], 16'd0});
      cross_s4 <= 33'(product_s3[0][2]) + 33'({product_s3[0][3], 8'd0}) +
          33'({product_s3[1][2], 8'd0}) + 33'({product_s3[1][3], 16'd0}) +
          33'(product_s3[2][0]) + 33'({product_s3[2][1], 8'd0}) +
          33'({product_s3[3][0], 8'd0}) + 33'({product_s3[3][1], 16'd0});
      product_high_s4 <= 32'(product_s3[2][2]) + 32'({product_s3[2][3], 8'd0}) +
          32'({product_s3[3][2], 8'd0}) + {product_s3[3][3], 16'd0};
    end
  end

  // Fraction into the residual, whole cycles into the count. The carry out of
  // the residual is added a stage later.
  assign residual_sum_s4 = 33'(partial_s4[31:0]) + 33'({cross_s4[15:0], 16'd0});

  always_ff @(posedge clk) begin
    if (write_stage[3]) begin
      entry_s5 <= entry_s4;
      entry_s5.carr_cycles <= entry_s4.carr_cycles + CSL_CYCLES_W'(product_high_s4) +
          CSL_CYCLES_W'(cross_s4[32:16]) + CSL_CYCLES_W'(partial_s4[32]);
      strobe_sample_s5 <= strobe_sample_s4;
      strobe_index_s5 <= strobe_index_s4;
      residual_s5 <= residual_sum_s4[31:0];
      residual_carry_s5 <= residual_sum_s4[32];
    end
  end

  always_ff @(posedge clk) begin
    if (write_stage[4]) begin
      entry_s6             <= entry_s5;
      entry_s6.residual    <= residual_s5;
      entry_s6.carr_cycles <= entry_s5.carr_cycles + CSL_CYCLES_W'(residual_carry_s5);
      strobe_sample_s6     <= strobe_sample_s5;
      strobe_index_s6      <= strobe_index_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (write_s6 && (fill_count == '0)) begin
      buffer_host_strobe_sample <= strobe_sample_s6;
      buffer_host_strobe_index  <= strobe_index_s6;
    end
  end

  assign drained = pop_fire && (pop_count == LAST_CHANNEL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (drained) begin
      fill_count <= '0;
    end else if (write_s6) begin
      fill_count <= fill_count + 1'b1;
    end
  end

  // Read side
  logic            ram_read;
  logic            read_pending;
  csl_meas_t       read_entry;
  logic      [1:0] head_count;
  logic      [2:0] head_load;
  logic      [1:0] head_slot;
  csl_meas_t       head_entry   [2];

  assign pop_fire  = buffer_host_valid && host_buffer_ready;
  assign head_load = 3'(head_count) + 3'(read_pending);
  assign ram_read  = (issue_count < fill_count) && ((head_load - 3'(pop_fire)) <= 3'd1);

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_meas_t))
  ) u_storage (
      .clk       (clk),
      .write     (write_s6),
      .write_addr(ADDR_W'(entry_s6.channel)),
      .wdata     (entry_s6),
      .read      (ram_read),
      .read_addr (ADDR_W'(issue_count)),
      .rdata     (read_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count <= '0;
    end else if (drained) begin
      issue_count <= '0;
    end else if (ram_read) begin
      issue_count <= issue_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_count <= '0;
    end else if (drained) begin
      pop_count <= '0;
    end else if (pop_fire) begin
      pop_count <= pop_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= ram_read;
    end
  end

  // Two-entry head buffer
  assign head_slot = head_count - 2'(pop_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count <= '0;
    end else if (read_pending != pop_fire) begin
      head_count <= read_pending ? head_count + 1'b1 : head_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending && (head_slot == 2'd0)) begin
      head_entry[0] <= read_entry;
    end else if (pop_fire) begin
      head_entry[0] <= head_entry[1];
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending && (head_slot == 2'd1)) begin
      head_entry[1] <= read_entry;
    end
  end

  // Host side
  assign buffer_host_valid = head_count != 2'd0;

  assign buffer_host_meas  = head_entry[0];

endmodule
