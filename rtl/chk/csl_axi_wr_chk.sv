// AXI4 write master protocol checks on csl_host
module csl_axi_wr_chk
  import csl_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [39:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
);

  logic        started;
  logic [ 2:0] beat;
  logic [ 4:0] outstanding;
  logic [ 4:0] w_bursts_owed;
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic [12:0] burst_end;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // Beat count, AW ahead of W, bursts without a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      outstanding <= '0;
      w_bursts_owed <= '0;
    end else begin
      if (w_fire) begin
        beat <= beat + 3'd1;
      end
      outstanding   <= outstanding + 5'(aw_fire) - 5'(b_fire);
      w_bursts_owed <= w_bursts_owed + 5'(aw_fire) - 5'(w_fire && m_axi_wlast);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet in the first cycle after reset
  a_quiet_after_reset :
  assert property (!started |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // Valid held until ready, payload stable
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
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
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Burst shape
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 &&
                   m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000);
  a_wstrb_full :
  assert property (m_axi_wvalid |-> m_axi_wstrb == 8'hFF);
  a_wlast_on_eighth :
  assert property (m_axi_wvalid |-> m_axi_wlast == (beat == 3'd7));

  // Last byte of the burst in the 4 KB page of its first byte
  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + ((13'(m_axi_awlen) + 13'd1) << m_axi_awsize);
  a_no_4k_cross :
  assert property (m_axi_awvalid |-> burst_end <= 13'h1000);
  a_record_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0);

  // Ordering and outstanding limit
  a_w_after_aw :
  assert property (m_axi_wvalid |-> w_bursts_owed != '0);
  a_outstanding_limit :
  assert property (outstanding <= 5'(CSL_AXI_MAX_OUTSTANDING));
  a_no_stray_response :
  assert property (b_fire |-> outstanding != '0);


  // Test plan cover points
  cov_eight_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 5'(CSL_AXI_MAX_OUTSTANDING));

endmodule

bind csl_host csl_axi_wr_chk u_axi_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
