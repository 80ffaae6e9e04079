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
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [CSL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [                2:0] s_axil_arprot,
    input logic                       s_axil_rvalid,

    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp
);

  localparam int unsigned OUTSTANDING_W = CSL_AXI_OUTSTANDING_W;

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
  logic axi_aw_fire;
  logic axi_w_fire;
  logic axi_b_fire;

  assign axi_aw_fire = m_axi_awvalid && m_axi_awready;
  assign axi_w_fire  = m_axi_wvalid && m_axi_wready;
  assign axi_b_fire  = m_axi_bvalid && m_axi_bready;

  // AXI4 bursts issued and not answered, bursts whose response is owed
  logic [OUTSTANDING_W-1:0] axi_outstanding_q;
  logic [OUTSTANDING_W-1:0] axi_resp_owed_q;
  logic                     axi_w_last_fire;

  assign axi_w_last_fire = axi_w_fire && m_axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_outstanding_q <= '0;
      axi_resp_owed_q   <= '0;
    end else begin
      if (axi_aw_fire != axi_b_fire) begin
        axi_outstanding_q <= axi_aw_fire ? axi_outstanding_q + 1'b1 : axi_outstanding_q - 1'b1;
      end
      if (axi_w_last_fire != axi_b_fire) begin
        axi_resp_owed_q <= axi_w_last_fire ? axi_resp_owed_q + 1'b1 : axi_resp_owed_q - 1'b1;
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

  // AXI4 master, driven by the block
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
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp)
);
