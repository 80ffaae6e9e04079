// Byte layout of the dump, shape and measurement records
module csl_record_build
  import csl_pkg::*;
(
    input  logic                                      ring_entry_shape,
    input  csl_dump_record_t                          ring_dump,
    // The boundary tag only pairs the entry with its dump
    /* verilator lint_off UNUSEDSIGNAL */
    input  csl_shape_t                                ring_shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [         CSL_SEQ_W-1:0] ring_shape_seq,
    input  csl_meas_t                                 track_host_meas,
    input  logic             [         CSL_SEQ_W-1:0] ring_meas_seq,
    input  logic             [CSL_SAMPLE_COUNT_W-1:0] track_host_meas_strobe_sample,
    input  logic             [                  31:0] track_host_meas_strobe_index,
    output logic             [      CSL_RECORD_W-1:0] build_dump_record,
    output logic             [      CSL_RECORD_W-1:0] build_meas_record
);

  localparam int unsigned SumsOffset = 16;

  logic [                  7:0]                dump_flags;
  logic [2*CSL_CORRELATORS-1:0][CSL_ACC_W-1:0] dump_sums;
  logic [ 2*CSL_SHAPE_TAPS-1:0][CSL_ACC_W-1:0] shape_sums;
  logic [     CSL_RECORD_W-1:0]                dump_ring_record;
  logic [     CSL_RECORD_W-1:0]                shape_ring_record;
  logic [                  7:0]                meas_flags;
  logic                                        meas_full;

  // Dump record
  assign dump_flags = {
    ring_dump.gap,
    ring_dump.first,
    ring_dump.freq_committed,
    ring_dump.saturated,
    ring_dump.last,
    ring_dump.setup_version,
    ring_dump.generation
  };

  // Sums in correlator order, I before Q
  for (genvar c = 0; c < CSL_CORRELATORS; c++) begin : gen_sums
    assign dump_sums[2*c]   = ring_dump.sums[c].i;
    assign dump_sums[2*c+1] = ring_dump.sums[c].q;
  end

  always_comb begin
    dump_ring_record = '0;
    dump_ring_record[0*8+:8] = CSL_RECORD_DUMP;
    dump_ring_record[1*8+:8] = 8'(ring_dump.channel);
    dump_ring_record[2*8+:8] = dump_flags;
    dump_ring_record[3*8+:8] = {6'd0, ring_dump.shape, ring_dump.aligned};
    dump_ring_record[4*8+:32] = ring_dump.seq;
    dump_ring_record[8*8+:64] = ring_dump.boundary;
    dump_ring_record[SumsOffset*8+:2*CSL_CORRELATORS*CSL_ACC_W] = dump_sums;
    dump_ring_record[52*8+:32] = ring_dump.start_phase;
    dump_ring_record[56*8+:16] = ring_dump.loop_res.phase_err;
    dump_ring_record[58*8+:16] = ring_dump.loop_res.code_err;
    dump_ring_record[60*8+:16] = ring_dump.loop_res.cn0;
    dump_ring_record[62*8+:16] = ring_dump.loop_res.flags;
  end

  // Shape record, tap sums in tap order, I before Q
  for (genvar t = 0; t < CSL_SHAPE_TAPS; t++) begin : gen_shape_sums
    assign shape_sums[2*t]   = ring_shape.sums[t].i;
    assign shape_sums[2*t+1] = ring_shape.sums[t].q;
  end

  always_comb begin
    shape_ring_record = '0;
    shape_ring_record[0*8+:8] = CSL_RECORD_SHAPE;
    shape_ring_record[1*8+:8] = 8'(ring_shape.channel);
    shape_ring_record[2*8+:8] = {
      4'd0, ring_shape.partial, ring_shape.setup_version, ring_shape.generation
    };
    shape_ring_record[3*8+:8] = ring_shape.saturated;
    shape_ring_record[4*8+:32] = ring_shape_seq;
    shape_ring_record[8*8+:8] = 8'(ring_shape.first);
    shape_ring_record[9*8+:8] = 8'(ring_shape.step);
    shape_ring_record[SumsOffset*8+:2*CSL_SHAPE_TAPS*CSL_ACC_W] = shape_sums;
  end

  assign build_dump_record = ring_entry_shape ? shape_ring_record : dump_ring_record;

  // Measurement record, channel fields only for a channel that has started
  assign meas_flags = {3'd0, track_host_meas.state, track_host_meas.generation};
  assign meas_full = (track_host_meas.state != CSL_CH_STOPPED) &&
      (track_host_meas.state != CSL_CH_ARMED);

  always_comb begin
    build_meas_record = '0;
    build_meas_record[0*8+:8] = CSL_RECORD_MEAS;
    build_meas_record[1*8+:8] = 8'(track_host_meas.channel);
    build_meas_record[2*8+:8] = meas_flags;
    build_meas_record[4*8+:32] = ring_meas_seq;
    build_meas_record[8*8+:64] = track_host_meas_strobe_sample;
    if (meas_full) begin
      build_meas_record[16*8+:32] = track_host_meas.code_frac;
      build_meas_record[20*8+:32] = 32'(track_host_meas.code_chip);
      build_meas_record[24*8+:32] = track_host_meas.epoch_count;
      build_meas_record[28*8+:32] = track_host_meas.code_rate;
      build_meas_record[32*8+:32] = track_host_meas.carr_phase;
      build_meas_record[36*8+:32] = track_host_meas.carr_freq;
      build_meas_record[40*8+:40] = track_host_meas.carr_cycles;
      build_meas_record[48*8+:16] = track_host_meas.cn0;
      build_meas_record[50*8+:16] = track_host_meas.status;
      build_meas_record[52*8+:32] = track_host_meas.residual;
    end
    build_meas_record[56*8+:32] = track_host_meas_strobe_index;
  end

endmodule
