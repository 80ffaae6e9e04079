// Ring writer for the dump and measurement rings.
// Dumps come from the loop unit with its results, are numbered on arrival and
// wait in a 192-record FIFO, so the dump chain is never held. A dump with
// SHAPE takes its tap sums from the shape FIFO on arrival and enters with its
// shape record as a pair, in two places or not at all. Start and apply
// markers make no record. Measurements are numbered when they are taken from the
// tracking path, which holds them while the ring is full. Records that a ring
// cannot take are dropped and counted, and the measurement buffer is released
// once all 96 records of a strobe have been answered or dropped.
module csl_ring_writer
  import csl_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Configuration and status
    input  logic      [                   1:0][CSL_AXI_ADDR_W-1:12] regs_ring_base,
    input  logic      [                   1:0][                4:0] regs_ring_size_log2,
    input  logic      [    CSL_RING_PTR_W-1:0]                      regs_ring_watermark,
    input  logic      [                  23:0]                      regs_ring_timeout,
    input  logic      [                   1:0]                      regs_ring_ctrl_write_s2,
    input  logic      [                   1:0]                      regs_ring_rd_ptr_write_s2,
    input  logic      [    CSL_RING_PTR_W-1:0]                      regs_ring_wdata_s2,
    output logic      [                   1:0]                      ring_regs_enable,
    output logic      [                   1:0]                      ring_regs_busy,
    output logic      [                   1:0]                      ring_regs_error,
    output logic      [                   1:0][ CSL_RING_PTR_W-1:0] ring_regs_rd_ptr,
    output logic      [                   1:0][ CSL_RING_PTR_W-1:0] ring_regs_wr_ptr,
    output logic      [                   1:0][               31:0] ring_regs_drop_count,
    output logic      [                   1:0][ CSL_AXI_ADDR_W-1:0] ring_regs_err_addr,
    output logic      [                   1:0][      CSL_SEQ_W-1:0] ring_regs_seq,
    // Interrupt events
    output logic                                                    ring_irq_dump_watermark,
    output logic                                                    ring_irq_dump_timeout,
    output logic                                                    ring_irq_meas_done,
    output logic                                                    ring_irq_dump_axi,
    output logic                                                    ring_irq_meas_axi,
    output logic                                                    ring_irq_dump_drop,
    output logic                                                    ring_irq_meas_drop,
    // Front end
    input  logic                                                    front_host_block_pulse,
    output logic                                                    host_front_meas_done,
    // Dumps from the loop unit. Their NCO words, interval length, input mode
    // and sync fields other than the aligned flag make no record field
    input  logic                                                    loop_host_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  csl_dump_t                                               loop_host_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  csl_loop_res_t                                           loop_host_res,
    output logic                                                    host_loop_ready,
    // Shape FIFO head
    input  logic                                                    track_host_shape_valid,
    input  csl_shape_t                                              track_host_shape,
    output logic                                                    host_track_shape_pop,
    output logic                                                    ring_irq_shape_pair,
    // Tracking path
    input  logic                                                    track_host_meas_valid,
    input  csl_meas_t                                               track_host_meas,
    input  logic      [CSL_SAMPLE_COUNT_W-1:0]                      track_host_meas_strobe_sample,
    input  logic      [                  31:0]                      track_host_meas_strobe_index,
    output logic                                                    host_track_meas_ready,
    // AXI4 master
    output logic                                                    m_axi_awvalid,
    input  logic                                                    m_axi_awready,
    output logic      [    CSL_AXI_ADDR_W-1:0]                      m_axi_awaddr,
    output logic      [                   7:0]                      m_axi_awlen,
    output logic      [                   2:0]                      m_axi_awsize,
    output logic      [                   1:0]                      m_axi_awburst,
    output logic      [                   3:0]                      m_axi_awcache,
    output logic      [                   2:0]                      m_axi_awprot,
    output logic                                                    m_axi_wvalid,
    input  logic                                                    m_axi_wready,
    output logic      [    CSL_AXI_DATA_W-1:0]                      m_axi_wdata,
    output logic      [                   7:0]                      m_axi_wstrb,
    output logic                                                    m_axi_wlast,
    input  logic                                                    m_axi_bvalid,
    output logic                                                    m_axi_bready,
    input  logic      [                   1:0]                      m_axi_bresp
);

  localparam int unsigned DumpRing = 0;
  localparam int unsigned MeasRing = 1;
  localparam int unsigned MeasCountW = 7;

  localparam int unsigned DumpEntryW = $bits(csl_dump_record_t);
  localparam int unsigned DumpBodyW = DumpEntryW - CSL_SEQ_W;
  localparam int unsigned ShapeBodyW = $bits(csl_shape_t);
  localparam int unsigned BodyW = DumpBodyW > ShapeBodyW ? DumpBodyW : ShapeBodyW;
  localparam int unsigned FifoCountW = $clog2(CSL_RECORD_FIFO_DEPTH + 1);
  localparam logic [FifoCountW-1:0] PairCountMax = FifoCountW'(CSL_RECORD_FIFO_DEPTH - 2);

  // Record FIFO entry, the sequence number on top, then a dump record's
  // fields or a shape record's
  typedef struct packed {
    logic [CSL_SEQ_W-1:0] seq;
    logic                 shape_record;
    logic [BodyW-1:0]     body;
  } record_entry_t;

  localparam int unsigned EntryW = $bits(record_entry_t);

  logic                                               started;
  logic        [             1:0]                     ring_open;
  logic        [             1:0]                     ring_issue_allowed;
  logic        [             1:0]                     ring_flush;
  logic        [             1:0][CSL_AXI_ADDR_W-1:0] ring_issue_addr;
  logic        [             1:0][     CSL_SEQ_W-1:0] ring_seq;
  logic        [             1:0][               1:0] ring_seq_step;
  logic        [             1:0]                     ring_head_pair;
  logic        [             1:0]                     ring_shape_flush;
  logic        [             1:0]                     ring_queue_empty;
  logic        [             1:0][               1:0] ring_drop_step;
  logic        [             1:0]                     ring_irq_watermark;
  logic        [             1:0]                     ring_irq_timeout;
  logic        [             1:0]                     ring_irq_axi;
  logic        [             1:0]                     ring_irq_drop;
  logic        [             1:0]                     writer_ring_issue;
  logic        [             1:0]                     writer_ring_response;
  logic                                               writer_ring_response_okay;
  logic        [             1:0]                     ring_writer_valid;
  logic        [             1:0][CSL_AXI_ADDR_W-1:0] ring_writer_addr;
  logic        [             1:0][  CSL_RECORD_W-1:0] ring_writer_record;

  logic                                               dump_arrive;
  logic                                               dump_flagged;
  logic                                               shape_match;
  logic                                               pair_room;
  logic                                               pair_admit;
  logic                                               pair_drop;
  logic                                               single_admit;
  logic                                               single_drop;
  logic                                               shape_pending;
  record_entry_t                                      shape_pending_entry;
  logic                                               dump_push_valid;
  logic                                               dump_push_ready;
  csl_dump_record_t                                   dump_push_record;
  record_entry_t                                      dump_push_entry;
  record_entry_t                                      shape_push_entry;
  record_entry_t                                      fifo_push_entry;
  logic                                               dump_pop_valid;
  logic                                               dump_pop_ready;
  record_entry_t                                      dump_pop_entry;
  csl_dump_record_t                                   head_dump;
  csl_shape_t                                         head_shape;
  logic        [  FifoCountW-1:0]                     dump_fifo_count;
  logic                                               dump_flush_drop;
  logic        [CSL_RECORD_W-1:0]                     dump_record;
  logic        [CSL_RECORD_W-1:0]                     meas_record;
  logic                                               meas_take;
  logic                                               meas_waiting;
  logic                                               meas_drop;
  logic        [  MeasCountW-1:0]                     meas_resolved;
  logic        [  MeasCountW-1:0]                     meas_resolved_next;
  logic                                               meas_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // Dump arrival, markers make no record
  // The second cycle of a pair pushes the shape record, so the loop unit is
  // held for that cycle.
  assign host_loop_ready = started && !shape_pending;
  assign dump_arrive = loop_host_valid && host_loop_ready && !loop_host_dump.start_marker &&
      !loop_host_dump.apply_marker;
  assign dump_flagged = dump_arrive && loop_host_dump.shape;

  // Shape entry of a flagged dump, popped in the dump's arrival cycle
  assign host_track_shape_pop = dump_flagged && track_host_shape_valid;
  assign shape_match = track_host_shape_valid &&
      (track_host_shape.channel == loop_host_dump.channel) &&
      (track_host_shape.generation == loop_host_dump.generation) &&
      (track_host_shape.boundary_tag == loop_host_dump.boundary[CSL_SHAPE_TAG_W-1:0]);
  assign ring_irq_shape_pair = dump_flagged && !shape_match;

  // Admission, a pair needs two free places
  assign pair_room = dump_fifo_count <= PairCountMax;
  assign pair_admit = dump_flagged && shape_match && ring_open[DumpRing] && pair_room;
  assign pair_drop = dump_flagged && !pair_admit;
  assign single_admit = dump_arrive && !loop_host_dump.shape && ring_open[DumpRing] &&
      dump_push_ready;
  assign single_drop = dump_arrive && !loop_host_dump.shape && !single_admit;
  assign dump_push_valid = single_admit || pair_admit || shape_pending;

  assign dump_push_record.seq = ring_seq[DumpRing];
  assign dump_push_record.channel = loop_host_dump.channel;
  assign dump_push_record.generation = loop_host_dump.generation;
  assign dump_push_record.setup_version = loop_host_dump.setup_version;
  assign dump_push_record.gap = loop_host_dump.gap;
  assign dump_push_record.shape = loop_host_dump.shape;
  assign dump_push_record.aligned = loop_host_dump.aligned;
  assign dump_push_record.last = loop_host_dump.last;
  assign dump_push_record.first = loop_host_dump.first;
  assign dump_push_record.saturated = loop_host_dump.saturated;
  assign dump_push_record.freq_committed = loop_host_dump.freq_committed;
  assign dump_push_record.boundary = loop_host_dump.boundary;
  assign dump_push_record.sums = loop_host_dump.sums;
  assign dump_push_record.start_phase = loop_host_dump.start_phase;
  assign dump_push_record.loop_res = loop_host_res;

  assign dump_push_entry.seq = dump_push_record.seq;
  assign dump_push_entry.shape_record = 1'b0;
  assign dump_push_entry.body = BodyW'(dump_push_record[DumpBodyW-1:0]);
  assign shape_push_entry.seq = ring_seq[DumpRing] + CSL_SEQ_W'(1);
  assign shape_push_entry.shape_record = 1'b1;
  assign shape_push_entry.body = BodyW'(track_host_shape);

  // Shape record waiting for the pair's second cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_pending <= 1'b0;
    end else begin
      shape_pending <= pair_admit;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_admit) begin
      shape_pending_entry <= shape_push_entry;
    end
  end

  assign fifo_push_entry = shape_pending ? shape_pending_entry : dump_push_entry;

  csl_fifo #(
      .DEPTH(CSL_RECORD_FIFO_DEPTH),
      .WIDTH(EntryW)
  ) u_dump_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dump_push_valid),
      .push_ready(dump_push_ready),
      .push_data (fifo_push_entry),
      .pop_valid (dump_pop_valid),
      .pop_ready (dump_pop_ready),
      .pop_data  (dump_pop_entry),
      .count     (dump_fifo_count),
      // push_ready already tells a full FIFO
      /* verilator lint_off PINCONNECTEMPTY */
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A closed ring empties its queue one record per cycle
  assign dump_flush_drop = dump_pop_valid && ring_flush[DumpRing];
  assign dump_pop_ready = writer_ring_issue[DumpRing] || dump_flush_drop;

  // Head of the FIFO
  assign head_dump = {dump_pop_entry.seq, dump_pop_entry.body[DumpBodyW-1:0]};
  assign head_shape = dump_pop_entry.body[ShapeBodyW-1:0];

  // Measurements are taken when issued or dropped
  // A measurement is issued from the cycle after its valid is first seen, so
  // the port stays off the bus arbitration and the ring pointers. The tracking
  // path holds a measurement and its valid until it is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_waiting <= 1'b0;
    end else begin
      meas_waiting <= started && track_host_meas_valid && !meas_take;
    end
  end

  assign meas_drop = started && track_host_meas_valid && !ring_open[MeasRing];
  assign meas_take = writer_ring_issue[MeasRing] || meas_drop;
  assign host_track_meas_ready = meas_take;

  csl_record_build u_record_build (
      .ring_entry_shape             (dump_pop_entry.shape_record),
      .ring_dump                    (head_dump),
      .ring_shape                   (head_shape),
      .ring_shape_seq               (dump_pop_entry.seq),
      .track_host_meas              (track_host_meas),
      .ring_meas_seq                (ring_seq[MeasRing]),
      .track_host_meas_strobe_sample(track_host_meas_strobe_sample),
      .track_host_meas_strobe_index (track_host_meas_strobe_index),
      .build_dump_record            (dump_record),
      .build_meas_record            (meas_record)
  );

  // Ring control
  // A pair takes two sequence numbers and counts two when dropped
  assign ring_seq_step[DumpRing] = dump_flagged ? 2'd2 : 2'(dump_arrive);
  assign ring_seq_step[MeasRing] = 2'(meas_take);
  assign ring_queue_empty[DumpRing] = !dump_pop_valid && !shape_pending;
  assign ring_queue_empty[MeasRing] = 1'b1;
  assign ring_drop_step[DumpRing] = (pair_drop ? 2'd2 : 2'(single_drop)) + 2'(dump_flush_drop);
  assign ring_drop_step[MeasRing] = 2'(meas_drop);
  assign ring_head_pair[DumpRing] = dump_pop_valid && !dump_pop_entry.shape_record &&
      head_dump.shape;
  assign ring_head_pair[MeasRing] = 1'b0;
  assign ring_shape_flush[DumpRing] = dump_flush_drop && dump_pop_entry.shape_record;
  assign ring_shape_flush[MeasRing] = 1'b0;

  csl_ring_ctrl #(
      .HasInterrupts(1'b1)
  ) u_dump_ring (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ring_base           (regs_ring_base[DumpRing]),
      .regs_ring_size_log2      (regs_ring_size_log2[DumpRing]),
      .regs_ring_watermark      (regs_ring_watermark),
      .regs_ring_timeout        (regs_ring_timeout),
      .regs_ring_ctrl_write_s2  (regs_ring_ctrl_write_s2[DumpRing]),
      .regs_ring_rd_ptr_write_s2(regs_ring_rd_ptr_write_s2[DumpRing]),
      .regs_ring_wdata_s2       (regs_ring_wdata_s2),
      .front_ring_block_pulse   (front_host_block_pulse),
      .ring_seq_step            (ring_seq_step[DumpRing]),
      .ring_queue_empty         (ring_queue_empty[DumpRing]),
      .ring_head_pair           (ring_head_pair[DumpRing]),
      .ring_shape_flush         (ring_shape_flush[DumpRing]),
      .ring_drop_step           (ring_drop_step[DumpRing]),
      .writer_ring_issue        (writer_ring_issue[DumpRing]),
      .writer_ring_response     (writer_ring_response[DumpRing]),
      .writer_ring_response_okay(writer_ring_response_okay),
      .ring_open                (ring_open[DumpRing]),
      .ring_issue_allowed       (ring_issue_allowed[DumpRing]),
      .ring_flush               (ring_flush[DumpRing]),
      .ring_issue_addr          (ring_issue_addr[DumpRing]),
      .ring_seq                 (ring_seq[DumpRing]),
      .ring_regs_enable         (ring_regs_enable[DumpRing]),
      .ring_regs_busy           (ring_regs_busy[DumpRing]),
      .ring_regs_error          (ring_regs_error[DumpRing]),
      .ring_regs_rd_ptr         (ring_regs_rd_ptr[DumpRing]),
      .ring_regs_wr_ptr         (ring_regs_wr_ptr[DumpRing]),
      .ring_regs_drop_count     (ring_regs_drop_count[DumpRing]),
      .ring_regs_err_addr       (ring_regs_err_addr[DumpRing]),
      .ring_irq_watermark       (ring_irq_watermark[DumpRing]),
      .ring_irq_timeout         (ring_irq_timeout[DumpRing]),
      .ring_irq_axi             (ring_irq_axi[DumpRing]),
      .ring_irq_drop            (ring_irq_drop[DumpRing])
  );

  csl_ring_ctrl #(
      .HasInterrupts(1'b0)
  ) u_meas_ring (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ring_base           (regs_ring_base[MeasRing]),
      .regs_ring_size_log2      (regs_ring_size_log2[MeasRing]),
      .regs_ring_watermark      ('0),
      .regs_ring_timeout        ('0),
      .regs_ring_ctrl_write_s2  (regs_ring_ctrl_write_s2[MeasRing]),
      .regs_ring_rd_ptr_write_s2(regs_ring_rd_ptr_write_s2[MeasRing]),
      .regs_ring_wdata_s2       (regs_ring_wdata_s2),
      .front_ring_block_pulse   (1'b0),
      .ring_seq_step            (ring_seq_step[MeasRing]),
      .ring_queue_empty         (ring_queue_empty[MeasRing]),
      .ring_head_pair           (ring_head_pair[MeasRing]),
      .ring_shape_flush         (ring_shape_flush[MeasRing]),
      .ring_drop_step           (ring_drop_step[MeasRing]),
      .writer_ring_issue        (writer_ring_issue[MeasRing]),
      .writer_ring_response     (writer_ring_response[MeasRing]),
      .writer_ring_response_okay(writer_ring_response_okay),
      .ring_open                (ring_open[MeasRing]),
      .ring_issue_allowed       (ring_issue_allowed[MeasRing]),
      .ring_flush               (ring_flush[MeasRing]),
      .ring_issue_addr          (ring_issue_addr[MeasRing]),
      .ring_seq                 (ring_seq[MeasRing]),
      .ring_regs_enable         (ring_regs_enable[MeasRing]),
      .ring_regs_busy           (ring_regs_busy[MeasRing]),
      .ring_regs_error          (ring_regs_error[MeasRing]),
      .ring_regs_rd_ptr         (ring_regs_rd_ptr[MeasRing]),
      .ring_regs_wr_ptr         (ring_regs_wr_ptr[MeasRing]),
      .ring_regs_drop_count     (ring_regs_drop_count[MeasRing]),
      .ring_regs_err_addr       (ring_regs_err_addr[MeasRing]),
      .ring_irq_watermark       (ring_irq_watermark[MeasRing]),
      .ring_irq_timeout         (ring_irq_timeout[MeasRing]),
      .ring_irq_axi             (ring_irq_axi[MeasRing]),
      .ring_irq_drop            (ring_irq_drop[MeasRing])
  );

  // Bus master
  assign ring_writer_valid[DumpRing] = dump_pop_valid && ring_issue_allowed[DumpRing];
  assign ring_writer_valid[MeasRing] = meas_waiting && ring_issue_allowed[MeasRing];
  assign ring_writer_addr = ring_issue_addr;
  assign ring_writer_record[DumpRing] = dump_record;
  assign ring_writer_record[MeasRing] = meas_record;

  csl_axi_writer u_axi_writer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ring_writer_valid        (ring_writer_valid),
      .ring_writer_addr         (ring_writer_addr),
      .ring_writer_record       (ring_writer_record),
      .writer_ring_issue        (writer_ring_issue),
      .writer_ring_response     (writer_ring_response),
      .writer_ring_response_okay(writer_ring_response_okay),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_bresp              (m_axi_bresp)
  );

  // Measurement buffer release after 96 answered or dropped records
  assign meas_resolved_next = meas_resolved + MeasCountW'(meas_drop) +
      MeasCountW'(writer_ring_response[MeasRing]);
  assign meas_done = (meas_resolved_next >= MeasCountW'(CSL_CHANNELS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_resolved <= '0;
    end else begin
      meas_resolved <= meas_done ? meas_resolved_next - MeasCountW'(CSL_CHANNELS) :
          meas_resolved_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_front_meas_done <= 1'b0;
    end else begin
      host_front_meas_done <= meas_done;
    end
  end

  assign ring_regs_seq = ring_seq;

  // The measurement ring has no queue to flush and no interrupts
  logic unused_meas_ring;
  assign unused_meas_ring = ^{ring_flush[MeasRing], ring_irq_watermark[MeasRing],
                              ring_irq_timeout[MeasRing]};

  // Interrupt events
  assign ring_irq_dump_watermark = ring_irq_watermark[DumpRing];
  assign ring_irq_dump_timeout = ring_irq_timeout[DumpRing];
  assign ring_irq_meas_done = meas_done;
  assign ring_irq_dump_axi = ring_irq_axi[DumpRing];
  assign ring_irq_meas_axi = ring_irq_axi[MeasRing];
  assign ring_irq_dump_drop = ring_irq_drop[DumpRing];
  assign ring_irq_meas_drop = ring_irq_drop[MeasRing];

endmodule
