// Bus protocol checks on the top-level ports of csl_baseband
module csl_top_chk
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic [CSL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [                2:0] s_axil_awprot,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [CSL_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [                3:0] s_axil_wstrb,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic [                1:0] s_axil_bresp,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [CSL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [                2:0] s_axil_arprot,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,
    input logic [CSL_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [                1:0] s_axil_rresp,

    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [CSL_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [CSL_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [               7:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [               1:0] m_axi_bresp
);

  localparam int unsigned OUTSTANDING_W = CSL_AXI_OUTSTANDING_W;
  localparam int unsigned AXIL_OPEN_W = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [7:0] RECORD_LEN = 8'(CSL_RECORD_BEATS - 1);
  localparam logic [2:0] RECORD_SIZE = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] RECORD_CACHE = 4'b0011;
  localparam logic [12:0] PAGE_BYTES = 13'h1000;

  // Out of reset for at least one edge
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Handshakes
  logic axil_aw_fire;
  logic axil_w_fire;
  logic axil_b_fire;
  logic axil_ar_fire;
  logic axil_r_fire;
  logic axi_aw_fire;
  logic axi_w_fire;
  logic axi_b_fire;

  assign axil_aw_fire = s_axil_awvalid && s_axil_awready;
  assign axil_w_fire  = s_axil_wvalid && s_axil_wready;
  assign axil_b_fire  = s_axil_bvalid && s_axil_bready;
  assign axil_ar_fire = s_axil_arvalid && s_axil_arready;
  assign axil_r_fire  = s_axil_rvalid && s_axil_rready;
  assign axi_aw_fire  = m_axi_awvalid && m_axi_awready;
  assign axi_w_fire   = m_axi_wvalid && m_axi_wready;
  assign axi_b_fire   = m_axi_bvalid && m_axi_bready;

  // AXI4-Lite transactions without a response yet
  logic [AXIL_OPEN_W-1:0] axil_aw_open_q;
  logic [AXIL_OPEN_W-1:0] axil_w_open_q;
  logic [AXIL_OPEN_W-1:0] axil_ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_open_q <= '0;
      axil_w_open_q  <= '0;
      axil_ar_open_q <= '0;
    end else begin
      if (axil_aw_fire != axil_b_fire) begin
        axil_aw_open_q <= axil_aw_fire ? axil_aw_open_q + 1'b1 : axil_aw_open_q - 1'b1;
      end
      if (axil_w_fire != axil_b_fire) begin
        axil_w_open_q <= axil_w_fire ? axil_w_open_q + 1'b1 : axil_w_open_q - 1'b1;
      end
      if (axil_ar_fire != axil_r_fire) begin
        axil_ar_open_q <= axil_ar_fire ? axil_ar_open_q + 1'b1 : axil_ar_open_q - 1'b1;
      end
    end
  end

  // AXI4 bursts issued and not answered, bursts whose data is still owed
  logic [OUTSTANDING_W-1:0] axi_outstanding_q;
  logic [OUTSTANDING_W-1:0] axi_data_owed_q;
  logic [OUTSTANDING_W-1:0] axi_resp_owed_q;
  logic [              2:0] axi_beat_q;
  logic                     axi_w_last_fire;

  assign axi_w_last_fire = axi_w_fire && m_axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_outstanding_q <= '0;
      axi_data_owed_q   <= '0;
      axi_resp_owed_q   <= '0;
      axi_beat_q        <= '0;
    end else begin
      if (axi_aw_fire != axi_b_fire) begin
        axi_outstanding_q <= axi_aw_fire ? axi_outstanding_q + 1'b1 : axi_outstanding_q - 1'b1;
      end
      if (axi_aw_fire != axi_w_last_fire) begin
        axi_data_owed_q <= axi_aw_fire ? axi_data_owed_q + 1'b1 : axi_data_owed_q - 1'b1;
      end
      if (axi_w_last_fire != axi_b_fire) begin
        axi_resp_owed_q <= axi_w_last_fire ? axi_resp_owed_q + 1'b1 : axi_resp_owed_q - 1'b1;
      end
      if (axi_w_fire) begin
        axi_beat_q <= m_axi_wlast ? '0 : axi_beat_q + 1'b1;
      end
    end
  end

  // Reset and the first cycle after it. The asynchronous reset is sampled as
  // data here on purpose, to see the outputs while it is low.
  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !(rst_n && out_of_reset_q) |-> !(s_axil_awready || s_axil_wready || s_axil_arready ||
                                     s_axil_bvalid || s_axil_rvalid ||
                                     m_axi_awvalid || m_axi_wvalid));

  a_host_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || m_axi_bvalid));
  // verilator lint_on SYNCASYNCNET

  // AXI4-Lite, driven by the host
  a_axil_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ));

  a_axil_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_axil_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ));

  // AXI4-Lite, driven by the block
  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_axil_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> axil_aw_open_q != '0 && axil_w_open_q != '0);

  a_axil_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> axil_ar_open_q != '0);

  a_axil_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_axil_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  a_axil_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0);

  // AXI4 master, driven by the block
  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ));

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_axi_aw_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == RECORD_LEN && m_axi_awsize == RECORD_SIZE &&
                      m_axi_awburst == BURST_INCR && m_axi_awcache == RECORD_CACHE &&
                      m_axi_awprot == 3'b000);

  a_axi_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == '0);

  a_axi_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |->
      {1'b0, m_axi_awaddr[11:0]} + ((13'(m_axi_awlen) + 13'd1) << m_axi_awsize) <= PAGE_BYTES);

  a_axi_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF);

  a_axi_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wlast == (axi_beat_q == 3'(RECORD_LEN)));

  a_axi_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && axi_beat_q == '0 |-> axi_data_owed_q != '0 || m_axi_awvalid);

  a_axi_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_outstanding_q <= OUTSTANDING_W'(CSL_AXI_MAX_OUTSTANDING));

  a_axi_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_aw_fire |-> axi_outstanding_q < OUTSTANDING_W'(CSL_AXI_MAX_OUTSTANDING) || axi_b_fire);

  // AXI4 slave responses, driven by the memory
  a_axi_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ));

  a_axi_b_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> axi_resp_owed_q != '0);

endmodule

bind csl_baseband csl_top_chk u_csl_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp)
);
