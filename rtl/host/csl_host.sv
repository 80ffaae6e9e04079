// Host interface of the baseband.
// The AXI4-Lite slave feeds the register block, which stages channel images,
// drives commands, compares and snapshots, and forwards the units' register
// windows. The ring writer turns the loop unit's dumps and the measurements
// into 64-byte records on the AXI4 master, and the interrupt block collects
// status and error events into irq.
module csl_host
  import csl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // AXI4-Lite slave
    input  logic                                    s_axil_awvalid,
    output logic                                    s_axil_awready,
    input  logic           [   CSL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic           [                   2:0] s_axil_awprot,
    input  logic                                    s_axil_wvalid,
    output logic                                    s_axil_wready,
    input  logic           [   CSL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic           [                   3:0] s_axil_wstrb,
    output logic                                    s_axil_bvalid,
    input  logic                                    s_axil_bready,
    output logic           [                   1:0] s_axil_bresp,
    input  logic                                    s_axil_arvalid,
    output logic                                    s_axil_arready,
    input  logic           [   CSL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic           [                   2:0] s_axil_arprot,
    output logic                                    s_axil_rvalid,
    input  logic                                    s_axil_rready,
    output logic           [   CSL_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic           [                   1:0] s_axil_rresp,
    // AXI4 master, write only
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic           [    CSL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic           [                   7:0] m_axi_awlen,
    output logic           [                   2:0] m_axi_awsize,
    output logic           [                   1:0] m_axi_awburst,
    output logic           [                   3:0] m_axi_awcache,
    output logic           [                   2:0] m_axi_awprot,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    output logic           [    CSL_AXI_DATA_W-1:0] m_axi_wdata,
    output logic           [                   7:0] m_axi_wstrb,
    output logic                                    m_axi_wlast,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    input  logic           [                   1:0] m_axi_bresp,
    output logic                                    irq,
    // Front end
    output logic                                    host_front_input_enable,
    output csl_ic_cfg_t                             host_front_ic_cfg,
    output logic                                    host_front_thresh_write,
    output logic           [      CSL_THRESH_W-1:0] host_front_thresh_value,
    output csl_compare_t                            host_front_pps_cmp,
    output logic           [                  23:0] host_front_pps_width,
    output logic                                    host_front_pps_arm,
    output logic                                    host_front_pps_disarm,
    output csl_compare_t                            host_front_stb_cmp,
    output logic                                    host_front_stb_arm,
    output logic                                    host_front_stb_disarm,
    output logic                                    host_front_meas_done,
    input  logic                                    front_host_pps_armed,
    input  logic                                    front_host_stb_armed,
    input  logic                                    front_host_pps_refused,
    input  logic                                    front_host_stb_refused,
    input  logic                                    front_host_pps_pulse,
    input  logic                                    front_host_strobe_taken,
    input  logic                                    front_host_strobe_busy_refused,
    input  logic                                    front_host_proto_error,
    input  logic           [CSL_SAMPLE_COUNT_W-1:0] front_host_sample_count,
    input  logic           [                  31:0] front_host_strobe_count,
    input  logic           [CSL_SAMPLE_COUNT_W-1:0] front_host_strobe_last,
    input  csl_ic_stat_t                            front_host_ic_stat,
    input  logic                                    front_host_block_pulse,
    // Tracking path
    output logic                                    host_track_cmd_valid,
    output csl_cmd_t                                host_track_cmd,
    input  logic                                    track_host_cmd_done,
    input  csl_result_e                             track_host_cmd_result,
    output logic           [     CSL_CHANNEL_W-1:0] host_track_status_channel,
    input  csl_ch_status_t                          track_host_status,
    output logic                                    host_track_ctx_req,
    output logic           [     CSL_CHANNEL_W-1:0] host_track_ctx_channel,
    input  logic                                    track_host_ctx_done,
    input  csl_ctx_view_t                           track_host_ctx,
    output logic                                    host_track_code_req,
    output logic                                    host_track_code_write,
    output logic           [   CSL_CODE_ADDR_W-1:0] host_track_code_addr,
    output logic           [                  31:0] host_track_code_wdata,
    input  logic                                    track_host_code_done,
    input  logic           [                  31:0] track_host_code_rdata,
    input  logic                                    track_host_update_missed,
    output logic           [     CSL_CHANNEL_W-1:0] host_track_loop_channel,
    input  logic           [                  31:0] track_host_loop_status,
    input  logic                                    track_host_acq_cmd_done,
    input  csl_result_e                             track_host_acq_cmd_result,
    input  logic                                    track_host_meas_valid,
    input  csl_meas_t                               track_host_meas,
    input  logic           [CSL_SAMPLE_COUNT_W-1:0] track_host_meas_strobe_sample,
    input  logic           [                  31:0] track_host_meas_strobe_index,
    output logic                                    host_track_meas_ready,
    // Dumps from the loop unit
    input  logic                                    loop_host_valid,
    input  csl_dump_t                               loop_host_dump,
    input  csl_loop_res_t                           loop_host_res,
    output logic                                    host_loop_ready,
    // Shape FIFO head
    input  logic                                    track_host_shape_valid,
    input  csl_shape_t                              track_host_shape,
    output logic                                    host_track_shape_pop,
    // Events of the units
    input  logic                                    acq_host_done,
    input  logic                                    loop_host_event,
    input  logic                                    sync_host_event,
    input  logic                                    loop_host_late,
    input  logic                                    track_host_queue_drop_valid,
    input  csl_queue_drop_t                         track_host_queue_drop,
    // Register windows of the units
    output logic                                    host_front_win_valid,
    output csl_win_req_t                            host_front_win_req,
    input  logic                                    front_host_win_done,
    input  csl_win_rsp_t                            front_host_win_rsp,
    output logic                                    host_sync_win_valid,
    output csl_win_req_t                            host_sync_win_req,
    input  logic                                    sync_host_win_done,
    input  csl_win_rsp_t                            sync_host_win_rsp,
    output logic                                    host_loop_win_valid,
    output csl_win_req_t                            host_loop_win_req,
    input  logic                                    loop_host_win_done,
    input  csl_win_rsp_t                            loop_host_win_rsp,
    output logic                                    host_acq_win_valid,
    output csl_win_req_t                            host_acq_win_req,
    input  logic                                    acq_host_win_done,
    input  csl_win_rsp_t                            acq_host_win_rsp
);

  // Slave to register block
  logic                                            slave_regs_req_s1;
  logic                                            slave_regs_write_s1;
  logic [CSL_AXIL_ADDR_W-1:0]                      slave_regs_addr_s1;
  logic [CSL_AXIL_DATA_W-1:0]                      slave_regs_wdata_s1;
  logic                                            slave_regs_strb_full_s1;
  logic                                            regs_slave_done;
  logic                                            regs_slave_error;
  logic [CSL_AXIL_DATA_W-1:0]                      regs_slave_rdata;

  // Register block to interrupt block
  logic [                7:0]                      regs_irq_status_clear;
  logic                                            regs_irq_enable_write;
  logic [                8:0]                      regs_irq_enable_wdata;
  logic [               13:0]                      regs_irq_error_clear;
  logic                                            regs_irq_cmd_late;
  logic                                            regs_irq_cmd_busy;
  logic                                            regs_irq_cmd_refused;
  logic [               31:0]                      irq_regs_status;
  logic [               31:0]                      irq_regs_enable;
  logic [               31:0]                      irq_regs_error;
  logic [               31:0]                      irq_regs_refuse_count;
  logic [               31:0]                      irq_regs_queue_drop_count;
  logic [      CSL_CHANNEL_W-1:0]                  irq_regs_queue_drop_channel;

  // Register block and ring writer
  logic [                1:0][CSL_AXI_ADDR_W-1:12] regs_ring_base;
  logic [                1:0][                4:0] regs_ring_size_log2;
  logic [ CSL_RING_PTR_W-1:0]                      regs_ring_watermark;
  logic [               23:0]                      regs_ring_timeout;
  logic [                1:0]                      regs_ring_ctrl_write_s2;
  logic [                1:0]                      regs_ring_rd_ptr_write_s2;
  logic [ CSL_RING_PTR_W-1:0]                      regs_ring_wdata_s2;
  logic [                1:0]                      ring_regs_enable;
  logic [                1:0]                      ring_regs_busy;
  logic [                1:0]                      ring_regs_error;
  logic [                1:0][ CSL_RING_PTR_W-1:0] ring_regs_rd_ptr;
  logic [                1:0][ CSL_RING_PTR_W-1:0] ring_regs_wr_ptr;
  logic [                1:0][               31:0] ring_regs_drop_count;
  logic [                1:0][ CSL_AXI_ADDR_W-1:0] ring_regs_err_addr;
  logic [                1:0][      CSL_SEQ_W-1:0] ring_regs_seq;

  // Ring writer to interrupt block
  logic                                            ring_irq_dump_watermark;
  logic                                            ring_irq_dump_timeout;
  logic                                            ring_irq_meas_done;
  logic                                            ring_irq_dump_axi;
  logic                                            ring_irq_meas_axi;
  logic                                            ring_irq_dump_drop;
  logic                                            ring_irq_shape_pair;
  logic                                            ring_irq_meas_drop;

  // Protection bits are ignored
  logic                                            unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  csl_axil_slave u_axil_slave (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .slave_regs_req_s1      (slave_regs_req_s1),
      .slave_regs_write_s1    (slave_regs_write_s1),
      .slave_regs_addr_s1     (slave_regs_addr_s1),
      .slave_regs_wdata_s1    (slave_regs_wdata_s1),
      .slave_regs_strb_full_s1(slave_regs_strb_full_s1),
      .regs_slave_done        (regs_slave_done),
      .regs_slave_error       (regs_slave_error),
      .regs_slave_rdata       (regs_slave_rdata)
  );

  csl_host_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slave_regs_req_s1        (slave_regs_req_s1),
      .slave_regs_write_s1      (slave_regs_write_s1),
      .slave_regs_addr_s1       (slave_regs_addr_s1),
      .slave_regs_wdata_s1      (slave_regs_wdata_s1),
      .slave_regs_strb_full_s1  (slave_regs_strb_full_s1),
      .regs_slave_done          (regs_slave_done),
      .regs_slave_error         (regs_slave_error),
      .regs_slave_rdata         (regs_slave_rdata),
      .host_front_input_enable  (host_front_input_enable),
      .host_front_ic_cfg        (host_front_ic_cfg),
      .host_front_thresh_write  (host_front_thresh_write),
      .host_front_thresh_value  (host_front_thresh_value),
      .host_front_pps_cmp       (host_front_pps_cmp),
      .host_front_pps_width     (host_front_pps_width),
      .host_front_pps_arm       (host_front_pps_arm),
      .host_front_pps_disarm    (host_front_pps_disarm),
      .host_front_stb_cmp       (host_front_stb_cmp),
      .host_front_stb_arm       (host_front_stb_arm),
      .host_front_stb_disarm    (host_front_stb_disarm),
      .front_host_pps_armed     (front_host_pps_armed),
      .front_host_stb_armed     (front_host_stb_armed),
      .front_host_sample_count  (front_host_sample_count),
      .front_host_strobe_count  (front_host_strobe_count),
      .front_host_strobe_last   (front_host_strobe_last),
      .front_host_ic_stat       (front_host_ic_stat),
      .host_track_cmd_valid     (host_track_cmd_valid),
      .host_track_cmd           (host_track_cmd),
      .track_host_cmd_done      (track_host_cmd_done),
      .track_host_cmd_result    (track_host_cmd_result),
      .host_track_status_channel(host_track_status_channel),
      .track_host_status        (track_host_status),
      .host_track_ctx_req       (host_track_ctx_req),
      .host_track_ctx_channel   (host_track_ctx_channel),
      .track_host_ctx_done      (track_host_ctx_done),
      .track_host_ctx           (track_host_ctx),
      .host_track_code_req      (host_track_code_req),
      .host_track_code_write    (host_track_code_write),
      .host_track_code_addr     (host_track_code_addr),
      .host_track_code_wdata    (host_track_code_wdata),
      .track_host_code_done     (track_host_code_done),
      .track_host_code_rdata    (track_host_code_rdata),
      .host_track_loop_channel  (host_track_loop_channel),
      .track_host_loop_status   (track_host_loop_status),
      .host_front_win_valid     (host_front_win_valid),
      .host_front_win_req       (host_front_win_req),
      .front_host_win_done      (front_host_win_done),
      .front_host_win_rsp       (front_host_win_rsp),
      .host_sync_win_valid      (host_sync_win_valid),
      .host_sync_win_req        (host_sync_win_req),
      .sync_host_win_done       (sync_host_win_done),
      .sync_host_win_rsp        (sync_host_win_rsp),
      .host_loop_win_valid      (host_loop_win_valid),
      .host_loop_win_req        (host_loop_win_req),
      .loop_host_win_done       (loop_host_win_done),
      .loop_host_win_rsp        (loop_host_win_rsp),
      .host_acq_win_valid       (host_acq_win_valid),
      .host_acq_win_req         (host_acq_win_req),
      .acq_host_win_done        (acq_host_win_done),
      .acq_host_win_rsp         (acq_host_win_rsp),
      .regs_irq_status_clear    (regs_irq_status_clear),
      .regs_irq_enable_write    (regs_irq_enable_write),
      .regs_irq_enable_wdata    (regs_irq_enable_wdata),
      .regs_irq_error_clear     (regs_irq_error_clear),
      .regs_irq_cmd_late        (regs_irq_cmd_late),
      .regs_irq_cmd_busy        (regs_irq_cmd_busy),
      .regs_irq_cmd_refused     (regs_irq_cmd_refused),
      .irq_regs_status          (irq_regs_status),
      .irq_regs_enable          (irq_regs_enable),
      .irq_regs_error           (irq_regs_error),
      .irq_regs_refuse_count    (irq_regs_refuse_count),
      .irq_regs_queue_drop_count  (irq_regs_queue_drop_count),
      .irq_regs_queue_drop_channel(irq_regs_queue_drop_channel),
      .regs_ring_base           (regs_ring_base),
      .regs_ring_size_log2      (regs_ring_size_log2),
      .regs_ring_watermark      (regs_ring_watermark),
      .regs_ring_timeout        (regs_ring_timeout),
      .regs_ring_ctrl_write_s2  (regs_ring_ctrl_write_s2),
      .regs_ring_rd_ptr_write_s2(regs_ring_rd_ptr_write_s2),
      .regs_ring_wdata_s2       (regs_ring_wdata_s2),
      .ring_regs_enable         (ring_regs_enable),
      .ring_regs_busy           (ring_regs_busy),
      .ring_regs_error          (ring_regs_error),
      .ring_regs_rd_ptr         (ring_regs_rd_ptr),
      .ring_regs_wr_ptr         (ring_regs_wr_ptr),
      .ring_regs_drop_count     (ring_regs_drop_count),
      .ring_regs_err_addr       (ring_regs_err_addr),
      .ring_regs_seq            (ring_regs_seq)
  );

  csl_host_irq u_irq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring_irq_dump_watermark (ring_irq_dump_watermark),
      .ring_irq_dump_timeout   (ring_irq_dump_timeout),
      .ring_irq_meas_done      (ring_irq_meas_done),
      .front_irq_pps_pulse     (front_host_pps_pulse),
      .front_irq_strobe_taken  (front_host_strobe_taken),
      .acq_irq_done            (acq_host_done),
      .loop_irq_event          (loop_host_event),
      .sync_irq_event          (sync_host_event),
      .ring_irq_dump_axi       (ring_irq_dump_axi),
      .ring_irq_meas_axi       (ring_irq_meas_axi),
      .ring_irq_dump_drop      (ring_irq_dump_drop),
      .ring_irq_meas_drop      (ring_irq_meas_drop),
      .front_irq_proto_error   (front_host_proto_error),
      .track_irq_update_missed (track_host_update_missed),
      .regs_irq_cmd_late       (regs_irq_cmd_late),
      .regs_irq_cmd_busy       (regs_irq_cmd_busy),
      .regs_irq_cmd_refused    (regs_irq_cmd_refused),
      .front_irq_pps_refused   (front_host_pps_refused),
      .front_irq_stb_refused   (front_host_stb_refused),
      .front_irq_strobe_refused(front_host_strobe_busy_refused),
      .loop_irq_late           (loop_host_late),
      .ring_irq_shape_pair     (ring_irq_shape_pair),
      .track_irq_queue_drop_valid(track_host_queue_drop_valid),
      .track_irq_queue_drop    (track_host_queue_drop),
      .track_irq_acq_cmd_done  (track_host_acq_cmd_done),
      .track_irq_acq_cmd_result(track_host_acq_cmd_result),
      .regs_irq_status_clear   (regs_irq_status_clear),
      .regs_irq_enable_write   (regs_irq_enable_write),
      .regs_irq_enable_wdata   (regs_irq_enable_wdata),
      .regs_irq_error_clear    (regs_irq_error_clear),
      .irq_regs_status         (irq_regs_status),
      .irq_regs_enable         (irq_regs_enable),
      .irq_regs_error          (irq_regs_error),
      .irq_regs_refuse_count   (irq_regs_refuse_count),
      .irq_regs_queue_drop_count  (irq_regs_queue_drop_count),
      .irq_regs_queue_drop_channel(irq_regs_queue_drop_channel),
      .irq                     (irq)
  );

  csl_ring_writer u_ring_writer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_ring_base               (regs_ring_base),
      .regs_ring_size_log2          (regs_ring_size_log2),
      .regs_ring_watermark          (regs_ring_watermark),
      .regs_ring_timeout            (regs_ring_timeout),
      .regs_ring_ctrl_write_s2      (regs_ring_ctrl_write_s2),
      .regs_ring_rd_ptr_write_s2    (regs_ring_rd_ptr_write_s2),
      .regs_ring_wdata_s2           (regs_ring_wdata_s2),
      .ring_regs_enable             (ring_regs_enable),
      .ring_regs_busy               (ring_regs_busy),
      .ring_regs_error              (ring_regs_error),
      .ring_regs_rd_ptr             (ring_regs_rd_ptr),
      .ring_regs_wr_ptr             (ring_regs_wr_ptr),
      .ring_regs_drop_count         (ring_regs_drop_count),
      .ring_regs_err_addr           (ring_regs_err_addr),
      .ring_regs_seq                (ring_regs_seq),
      .ring_irq_dump_watermark      (ring_irq_dump_watermark),
      .ring_irq_dump_timeout        (ring_irq_dump_timeout),
      .ring_irq_meas_done           (ring_irq_meas_done),
      .ring_irq_dump_axi            (ring_irq_dump_axi),
      .ring_irq_meas_axi            (ring_irq_meas_axi),
      .ring_irq_dump_drop           (ring_irq_dump_drop),
      .ring_irq_meas_drop           (ring_irq_meas_drop),
      .front_host_block_pulse       (front_host_block_pulse),
      .host_front_meas_done         (host_front_meas_done),
      .loop_host_valid              (loop_host_valid),
      .loop_host_dump               (loop_host_dump),
      .loop_host_res                (loop_host_res),
      .host_loop_ready              (host_loop_ready),
      .track_host_shape_valid       (track_host_shape_valid),
      .track_host_shape             (track_host_shape),
      .host_track_shape_pop         (host_track_shape_pop),
      .ring_irq_shape_pair          (ring_irq_shape_pair),
      .track_host_meas_valid        (track_host_meas_valid),
      .track_host_meas              (track_host_meas),
      .track_host_meas_strobe_sample(track_host_meas_strobe_sample),
      .track_host_meas_strobe_index (track_host_meas_strobe_index),
      .host_track_meas_ready        (host_track_meas_ready),
      .m_axi_awvalid                (m_axi_awvalid),
      .m_axi_awready                (m_axi_awready),
      .m_axi_awaddr                 (m_axi_awaddr),
      .m_axi_awlen                  (m_axi_awlen),
      .m_axi_awsize                 (m_axi_awsize),
      .m_axi_awburst                (m_axi_awburst),
      .m_axi_awcache                (m_axi_awcache),
      .m_axi_awprot                 (m_axi_awprot),
      .m_axi_wvalid                 (m_axi_wvalid),
      .m_axi_wready                 (m_axi_wready),
      .m_axi_wdata                  (m_axi_wdata),
      .m_axi_wstrb                  (m_axi_wstrb),
      .m_axi_wlast                  (m_axi_wlast),
      .m_axi_bvalid                 (m_axi_bvalid),
      .m_axi_bready                 (m_axi_bready),
      .m_axi_bresp                  (m_axi_bresp)
  );

endmodule
