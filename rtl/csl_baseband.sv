// GNSS acquisition and tracking baseband: 96 channels, six complex correlators
// each. Front-end samples are conditioned and packed into 16-sample blocks, and
// each block is swept through the slot pipeline once per channel in channel
// order. Dumps pass the dump side and the loop unit in queue order before the
// host writes them to the ring, and acquisition searches a snapshot of the same
// conditioned samples and hands its finds to the tracking path as starts.
module csl_baseband
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Front end
    input logic                fe_valid,
    input logic [CSL_FE_W-1:0] fe_i,
    input logic [CSL_FE_W-1:0] fe_q,

    // AXI4-Lite slave
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [CSL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [CSL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [CSL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [CSL_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // AXI4 master, write only
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [CSL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [CSL_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [               7:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [               1:0] m_axi_bresp,

    output logic irq,
    output logic pps_out
);


  logic rst_sync_n;

  // Front end outputs
  logic             front_host_pps_armed;
  logic             front_host_stb_armed;
  logic             front_host_pps_refused;
  logic             front_host_stb_refused;
  logic             front_host_pps_pulse;
  logic             front_host_strobe_taken;
  logic             front_host_strobe_busy_refused;
  logic             front_host_proto_error;
  logic [63:0]      front_host_sample_count;
  logic [31:0]      front_host_strobe_count;
  logic [63:0]      front_host_strobe_last;
  csl_ic_stat_t     front_host_ic_stat;
  logic             front_host_win_done;
  csl_win_rsp_t     front_host_win_rsp;
  logic             front_acq_valid;
  csl_cond_sample_t front_acq_sample;
  logic             front_track_block_valid;
  csl_block_t       front_track_block;
  csl_strobe_t      front_track_strobe;

  // Tracking path outputs
  logic           track_host_cmd_done;
  csl_result_e    track_host_cmd_result;
  logic           track_acq_cmd_done;
  csl_result_e    track_acq_cmd_result;
  csl_ch_status_t track_host_status;
  logic [31:0]    track_host_loop_status;
  logic           track_host_ctx_done;
  csl_ctx_view_t  track_host_ctx;
  logic           track_host_code_done;
  logic [31:0]    track_host_code_rdata;
  logic           track_acq_code_done;
  logic [31:0]    track_acq_code_rdata;
  logic           track_host_update_missed;
  logic            track_host_queue_drop_valid;
  csl_queue_drop_t track_host_queue_drop;

  logic           track_sync_valid;
  csl_dump_t      track_sync_dump;
  logic           track_host_meas_valid;
  csl_meas_t      track_host_meas;
  logic [63:0]    track_host_meas_strobe_sample;
  logic [31:0]    track_host_meas_strobe_index;
  logic           track_host_shape_valid;
  csl_shape_t     track_host_shape;

  // Dump side outputs
  logic                     sync_track_ready;
  logic                     sync_loop_valid;
  csl_dump_t                sync_loop_dump;
  csl_sync_info_t           sync_loop_info;
  logic                     sync_track_align_valid;
  logic [CSL_CHANNEL_W-1:0] sync_track_align_channel;
  csl_align_post_t          sync_track_align;
  logic                     sync_host_win_done;
  csl_win_rsp_t             sync_host_win_rsp;
  logic                     sync_host_event;

  // Loop unit outputs
  logic                     loop_sync_ready;
  logic                     loop_host_valid;
  csl_dump_t                loop_host_dump;
  csl_loop_res_t            loop_host_res;
  logic                     loop_track_update_valid;
  logic [CSL_CHANNEL_W-1:0] loop_track_update_channel;
  csl_update_t              loop_track_update;
  logic                     loop_host_win_done;
  csl_win_rsp_t             loop_host_win_rsp;
  logic                     loop_host_event;
  logic                     loop_host_late;

  // Acquisition outputs
  logic                       acq_track_code_req;
  logic [CSL_CODE_ADDR_W-1:0] acq_track_code_addr;
  logic                       acq_track_cmd_valid;
  csl_cmd_t                   acq_track_cmd;
  logic                       acq_host_win_done;
  csl_win_rsp_t               acq_host_win_rsp;
  logic                       acq_host_done;

  // Host outputs
  logic                       host_front_input_enable;
  csl_ic_cfg_t                host_front_ic_cfg;
  logic                       host_front_thresh_write;
  logic [CSL_THRESH_W-1:0]    host_front_thresh_value;
  csl_compare_t               host_front_pps_cmp;
  logic [23:0]                host_front_pps_width;
  logic                       host_front_pps_arm;
  logic                       host_front_pps_disarm;
  csl_compare_t               host_front_stb_cmp;
  logic                       host_front_stb_arm;
  logic                       host_front_stb_disarm;
  logic                       host_front_meas_done;
  logic                       host_track_cmd_valid;
  csl_cmd_t                   host_track_cmd;
  logic [CSL_CHANNEL_W-1:0]   host_track_status_channel;
  logic                       host_track_ctx_req;
  logic [CSL_CHANNEL_W-1:0]   host_track_ctx_channel;
  logic                       host_track_code_req;
  logic                       host_track_code_write;
  logic [CSL_CODE_ADDR_W-1:0] host_track_code_addr;
  logic [31:0]                host_track_code_wdata;
  logic [CSL_CHANNEL_W-1:0]   host_track_loop_channel;
  logic                       host_track_meas_ready;
  logic                       host_loop_ready;
  logic                       host_track_shape_pop;
  logic                       host_front_win_valid;
  csl_win_req_t               host_front_win_req;
  logic                       host_sync_win_valid;
  csl_win_req_t               host_sync_win_req;
  logic                       host_loop_win_valid;
  csl_win_req_t               host_loop_win_req;
  logic                       host_acq_win_valid;
  csl_win_req_t               host_acq_win_req;

  csl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  csl_front u_front (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .fe_valid                      (fe_valid),
      .fe_i                          (fe_i),
      .fe_q                          (fe_q),
      .host_front_input_enable       (host_front_input_enable),
      .host_front_ic_cfg             (host_front_ic_cfg),
      .host_front_thresh_write       (host_front_thresh_write),
      .host_front_thresh_value       (host_front_thresh_value),
      .host_front_pps_cmp            (host_front_pps_cmp),
      .host_front_pps_width          (host_front_pps_width),
      .host_front_pps_arm            (host_front_pps_arm),
      .host_front_pps_disarm         (host_front_pps_disarm),
      .host_front_stb_cmp            (host_front_stb_cmp),
      .host_front_stb_arm            (host_front_stb_arm),
      .host_front_stb_disarm         (host_front_stb_disarm),
      .host_front_meas_done          (host_front_meas_done),
      .front_host_pps_armed          (front_host_pps_armed),
      .front_host_stb_armed          (front_host_stb_armed),
      .front_host_pps_refused        (front_host_pps_refused),
      .front_host_stb_refused        (front_host_stb_refused),
      .front_host_pps_pulse          (front_host_pps_pulse),
      .front_host_strobe_taken       (front_host_strobe_taken),
      .front_host_strobe_busy_refused(front_host_strobe_busy_refused),
      .front_host_proto_error        (front_host_proto_error),
      .front_host_sample_count       (front_host_sample_count),
      .front_host_strobe_count       (front_host_strobe_count),
      .front_host_strobe_last        (front_host_strobe_last),
      .front_host_ic_stat            (front_host_ic_stat),
      .host_front_win_valid          (host_front_win_valid),
      .host_front_win_req            (host_front_win_req),
      .front_host_win_done           (front_host_win_done),
      .front_host_win_rsp            (front_host_win_rsp),
      .front_acq_valid               (front_acq_valid),
      .front_acq_sample              (front_acq_sample),
      .front_track_block_valid       (front_track_block_valid),
      .front_track_block             (front_track_block),
      .front_track_strobe            (front_track_strobe),
      .pps_out                       (pps_out)
  );

  csl_track u_track (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .front_track_block_valid      (front_track_block_valid),
      .front_track_block            (front_track_block),
      .front_track_strobe           (front_track_strobe),
      .host_track_cmd_valid         (host_track_cmd_valid),
      .host_track_cmd               (host_track_cmd),
      .track_host_cmd_done          (track_host_cmd_done),
      .track_host_cmd_result        (track_host_cmd_result),
      .acq_track_cmd_valid          (acq_track_cmd_valid),
      .acq_track_cmd                (acq_track_cmd),
      .track_acq_cmd_done           (track_acq_cmd_done),
      .track_acq_cmd_result         (track_acq_cmd_result),
      .host_track_status_channel    (host_track_status_channel),
      .track_host_status            (track_host_status),
      .host_track_loop_channel      (host_track_loop_channel),
      .track_host_loop_status       (track_host_loop_status),
      .host_track_ctx_req           (host_track_ctx_req),
      .host_track_ctx_channel       (host_track_ctx_channel),
      .track_host_ctx_done          (track_host_ctx_done),
      .track_host_ctx               (track_host_ctx),
      .host_track_code_req          (host_track_code_req),
      .host_track_code_write        (host_track_code_write),
      .host_track_code_addr         (host_track_code_addr),
      .host_track_code_wdata        (host_track_code_wdata),
      .track_host_code_done         (track_host_code_done),
      .track_host_code_rdata        (track_host_code_rdata),
      .acq_track_code_req           (acq_track_code_req),
      .acq_track_code_addr          (acq_track_code_addr),
      .track_acq_code_done          (track_acq_code_done),
      .track_acq_code_rdata         (track_acq_code_rdata),
      .loop_track_update_valid      (loop_track_update_valid),
      .loop_track_update_channel    (loop_track_update_channel),
      .loop_track_update            (loop_track_update),
      .track_host_update_missed     (track_host_update_missed),
      .sync_track_align_valid       (sync_track_align_valid),
      .sync_track_align_channel     (sync_track_align_channel),
      .sync_track_align             (sync_track_align),
      .track_host_dump_valid        (track_sync_valid),
      .track_host_dump              (track_sync_dump),
      .host_track_dump_ready        (sync_track_ready),
      .track_host_queue_drop_valid  (track_host_queue_drop_valid),
      .track_host_queue_drop        (track_host_queue_drop),
      .track_host_meas_valid        (track_host_meas_valid),
      .track_host_meas              (track_host_meas),
      .track_host_meas_strobe_sample(track_host_meas_strobe_sample),
      .track_host_meas_strobe_index (track_host_meas_strobe_index),
      .host_track_meas_ready        (host_track_meas_ready),
      .track_host_shape_valid       (track_host_shape_valid),
      .track_host_shape             (track_host_shape),
      .host_track_shape_pop         (host_track_shape_pop)
  );

  csl_sync u_sync (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .track_sync_valid        (track_sync_valid),
      .track_sync_dump         (track_sync_dump),
      .sync_track_ready        (sync_track_ready),
      .sync_loop_valid         (sync_loop_valid),
      .sync_loop_dump          (sync_loop_dump),
      .sync_loop_info          (sync_loop_info),
      .loop_sync_ready         (loop_sync_ready),
      .sync_track_align_valid  (sync_track_align_valid),
      .sync_track_align_channel(sync_track_align_channel),
      .sync_track_align        (sync_track_align),
      .host_sync_win_valid     (host_sync_win_valid),
      .host_sync_win_req       (host_sync_win_req),
      .sync_host_win_done      (sync_host_win_done),
      .sync_host_win_rsp       (sync_host_win_rsp),
      .sync_host_event         (sync_host_event)
  );

  csl_loop u_loop (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .sync_loop_valid          (sync_loop_valid),
      .sync_loop_dump           (sync_loop_dump),
      .sync_loop_info           (sync_loop_info),
      .loop_sync_ready          (loop_sync_ready),
      .loop_host_valid          (loop_host_valid),
      .loop_host_dump           (loop_host_dump),
      .loop_host_res            (loop_host_res),
      .host_loop_ready          (host_loop_ready),
      .loop_track_update_valid  (loop_track_update_valid),
      .loop_track_update_channel(loop_track_update_channel),
      .loop_track_update        (loop_track_update),
      .front_loop_block_valid   (front_track_block_valid),
      .front_loop_block_index   (front_track_block.index),
      .host_loop_win_valid      (host_loop_win_valid),
      .host_loop_win_req        (host_loop_win_req),
      .loop_host_win_done       (loop_host_win_done),
      .loop_host_win_rsp        (loop_host_win_rsp),
      .loop_host_event          (loop_host_event),
      .loop_host_late           (loop_host_late)
  );

  csl_acq u_acq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .front_acq_valid      (front_acq_valid),
      .front_acq_sample     (front_acq_sample),
      .front_acq_block_valid(front_track_block_valid),
      .front_acq_block_index(front_track_block.index),
      .acq_track_code_req   (acq_track_code_req),
      .acq_track_code_addr  (acq_track_code_addr),
      .track_acq_code_done  (track_acq_code_done),
      .track_acq_code_rdata (track_acq_code_rdata),
      .acq_track_cmd_valid  (acq_track_cmd_valid),
      .acq_track_cmd        (acq_track_cmd),
      .track_acq_cmd_done   (track_acq_cmd_done),
      .track_acq_cmd_result (track_acq_cmd_result),
      .host_acq_win_valid   (host_acq_win_valid),
      .host_acq_win_req     (host_acq_win_req),
      .acq_host_win_done    (acq_host_win_done),
      .acq_host_win_rsp     (acq_host_win_rsp),
      .acq_host_done        (acq_host_done)
  );

  csl_host u_host (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .s_axil_awvalid                (s_axil_awvalid),
      .s_axil_awready                (s_axil_awready),
      .s_axil_awaddr                 (s_axil_awaddr),
      .s_axil_awprot                 (s_axil_awprot),
      .s_axil_wvalid                 (s_axil_wvalid),
      .s_axil_wready                 (s_axil_wready),
      .s_axil_wdata                  (s_axil_wdata),
      .s_axil_wstrb                  (s_axil_wstrb),
      .s_axil_bvalid                 (s_axil_bvalid),
      .s_axil_bready                 (s_axil_bready),
      .s_axil_bresp                  (s_axil_bresp),
      .s_axil_arvalid                (s_axil_arvalid),
      .s_axil_arready                (s_axil_arready),
      .s_axil_araddr                 (s_axil_araddr),
      .s_axil_arprot                 (s_axil_arprot),
      .s_axil_rvalid                 (s_axil_rvalid),
      .s_axil_rready                 (s_axil_rready),
      .s_axil_rdata                  (s_axil_rdata),
      .s_axil_rresp                  (s_axil_rresp),
      .m_axi_awvalid                 (m_axi_awvalid),
      .m_axi_awready                 (m_axi_awready),
      .m_axi_awaddr                  (m_axi_awaddr),
      .m_axi_awlen                   (m_axi_awlen),
      .m_axi_awsize                  (m_axi_awsize),
      .m_axi_awburst                 (m_axi_awburst),
      .m_axi_awcache                 (m_axi_awcache),
      .m_axi_awprot                  (m_axi_awprot),
      .m_axi_wvalid                  (m_axi_wvalid),
      .m_axi_wready                  (m_axi_wready),
      .m_axi_wdata                   (m_axi_wdata),
      .m_axi_wstrb                   (m_axi_wstrb),
      .m_axi_wlast                   (m_axi_wlast),
      .m_axi_bvalid                  (m_axi_bvalid),
      .m_axi_bready                  (m_axi_bready),
      .m_axi_bresp                   (m_axi_bresp),
      .irq                           (irq),
      .host_front_input_enable       (host_front_input_enable),
      .host_front_ic_cfg             (host_front_ic_cfg),
      .host_front_thresh_write       (host_front_thresh_write),
      .host_front_thresh_value       (host_front_thresh_value),
      .host_front_pps_cmp            (host_front_pps_cmp),
      .host_front_pps_width          (host_front_pps_width),
      .host_front_pps_arm            (host_front_pps_arm),
      .host_front_pps_disarm         (host_front_pps_disarm),
      .host_front_stb_cmp            (host_front_stb_cmp),
      .host_front_stb_arm            (host_front_stb_arm),
      .host_front_stb_disarm         (host_front_stb_disarm),
      .host_front_meas_done          (host_front_meas_done),
      .front_host_pps_armed          (front_host_pps_armed),
      .front_host_stb_armed          (front_host_stb_armed),
      .front_host_pps_refused        (front_host_pps_refused),
      .front_host_stb_refused        (front_host_stb_refused),
      .front_host_pps_pulse          (front_host_pps_pulse),
      .front_host_strobe_taken       (front_host_strobe_taken),
      .front_host_strobe_busy_refused(front_host_strobe_busy_refused),
      .front_host_proto_error        (front_host_proto_error),
      .front_host_sample_count       (front_host_sample_count),
      .front_host_strobe_count       (front_host_strobe_count),
      .front_host_strobe_last        (front_host_strobe_last),
      .front_host_ic_stat            (front_host_ic_stat),
      .front_host_block_pulse        (front_track_block_valid),
      .host_track_cmd_valid          (host_track_cmd_valid),
      .host_track_cmd                (host_track_cmd),
      .track_host_cmd_done           (track_host_cmd_done),
      .track_host_cmd_result         (track_host_cmd_result),
      .host_track_status_channel     (host_track_status_channel),
      .track_host_status             (track_host_status),
      .host_track_ctx_req            (host_track_ctx_req),
      .host_track_ctx_channel        (host_track_ctx_channel),
      .track_host_ctx_done           (track_host_ctx_done),
      .track_host_ctx                (track_host_ctx),
      .host_track_code_req           (host_track_code_req),
      .host_track_code_write         (host_track_code_write),
      .host_track_code_addr          (host_track_code_addr),
      .host_track_code_wdata         (host_track_code_wdata),
      .track_host_code_done          (track_host_code_done),
      .track_host_code_rdata         (track_host_code_rdata),
      .track_host_update_missed      (track_host_update_missed),
      .host_track_loop_channel       (host_track_loop_channel),
      .track_host_loop_status        (track_host_loop_status),
      .track_host_acq_cmd_done       (track_acq_cmd_done),
      .track_host_acq_cmd_result     (track_acq_cmd_result),
      .track_host_meas_valid         (track_host_meas_valid),
      .track_host_meas               (track_host_meas),
      .track_host_meas_strobe_sample (track_host_meas_strobe_sample),
      .track_host_meas_strobe_index  (track_host_meas_strobe_index),
      .host_track_meas_ready         (host_track_meas_ready),
      .loop_host_valid               (loop_host_valid),
      .loop_host_dump                (loop_host_dump),
      .loop_host_res                 (loop_host_res),
      .host_loop_ready               (host_loop_ready),
      .track_host_shape_valid        (track_host_shape_valid),
      .track_host_shape              (track_host_shape),
      .host_track_shape_pop          (host_track_shape_pop),
      .acq_host_done                 (acq_host_done),
      .loop_host_event               (loop_host_event),
      .sync_host_event               (sync_host_event),
      .loop_host_late                (loop_host_late),
      .track_host_queue_drop_valid   (track_host_queue_drop_valid),
      .track_host_queue_drop         (track_host_queue_drop),
      .host_front_win_valid          (host_front_win_valid),
      .host_front_win_req            (host_front_win_req),
      .front_host_win_done           (front_host_win_done),
      .front_host_win_rsp            (front_host_win_rsp),
      .host_sync_win_valid           (host_sync_win_valid),
      .host_sync_win_req             (host_sync_win_req),
      .sync_host_win_done            (sync_host_win_done),
      .sync_host_win_rsp             (sync_host_win_rsp),
      .host_loop_win_valid           (host_loop_win_valid),
      .host_loop_win_req             (host_loop_win_req),
      .loop_host_win_done            (loop_host_win_done),
      .loop_host_win_rsp             (loop_host_win_rsp),
      .host_acq_win_valid            (host_acq_win_valid),
      .host_acq_win_req              (host_acq_win_req),
      .acq_host_win_done             (acq_host_win_done),
      .acq_host_win_rsp              (acq_host_win_rsp)
  );

endmodule
