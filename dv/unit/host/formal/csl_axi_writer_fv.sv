// Formal harness of csl_axi_writer: free rings and slave, AXI rules as assertions
module csl_axi_writer_fv
  import csl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [1:0]                     ring_writer_valid,
    input logic [1:0][CSL_AXI_ADDR_W-1:0] ring_writer_addr,
    input logic [1:0][  CSL_RECORD_W-1:0] ring_writer_record,
    input logic                           m_axi_awready,
    input logic                           m_axi_wready,
    input logic                           m_axi_bvalid,
    input logic [1:0]                     m_axi_bresp
);

  logic [               1:0] writer_ring_issue;
  logic [               1:0] writer_ring_response;
  logic                      writer_ring_response_okay;
  logic                      m_axi_awvalid;
  logic [CSL_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic                      m_axi_wvalid;
  logic [CSL_AXI_DATA_W-1:0] m_axi_wdata;
  logic [               7:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_bready;

  csl_axi_writer u_dut (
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

  // Bookkeeping of the bus
  logic                      past_valid = 1'b0;
  logic                      past_aw_wait;
  logic                      past_w_wait;
  logic [CSL_AXI_ADDR_W-1:0] past_awaddr;
  logic [CSL_AXI_DATA_W-1:0] past_wdata;
  logic                      past_wlast;
  logic [               2:0] beat;
  logic [               4:0] outstanding;
  logic [               4:0] written;
  logic [               4:0] w_owed;
  logic [               1:0] last_held;

  // Reset in the first cycle
  always_comb begin
    if (!past_valid) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    past_valid   <= 1'b1;
    past_aw_wait <= rst_n && m_axi_awvalid && !m_axi_awready;
    past_w_wait  <= rst_n && m_axi_wvalid && !m_axi_wready;
    past_awaddr  <= m_axi_awaddr;
    past_wdata   <= m_axi_wdata;
    past_wlast   <= m_axi_wlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      outstanding <= '0;
      written <= '0;
      w_owed <= '0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) beat <= beat + 3'd1;
      outstanding <= outstanding + 5'(m_axi_awvalid && m_axi_awready) -
          5'(m_axi_bvalid && m_axi_bready);
      written <= written + 5'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          5'(m_axi_bvalid && m_axi_bready);
      w_owed <= w_owed + 5'(m_axi_awvalid && m_axi_awready) -
          5'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // Last beats taken from the writer's buffer that have not left on W
  assign last_held = 2'(u_dut.w_valid && u_dut.w_last) + 2'(u_dut.skid_valid && u_dut.skid_last);

  // The slave answers only bursts whose beats are all in
  always_comb begin
    if (rst_n) assume (!m_axi_bvalid || written != '0);
  end

  // Rules
  always_comb begin
    if (rst_n) begin
      a_outstanding : assert (outstanding <= 5'd8);
      a_w_after_aw : assert (!m_axi_wvalid || w_owed != '0);
      a_wlast : assert (!m_axi_wvalid || m_axi_wlast == (beat == 3'd7));
      a_shape : assert (m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01);
      a_one_issue : assert (writer_ring_issue != 2'b11);
      // Invariants that tie the bus counts to the writer's own state
      a_owed_matches : assert (w_owed == 5'(u_dut.aw_ahead) + 5'(last_held));
      a_skid_behind_w : assert (!u_dut.skid_valid || u_dut.w_valid);
      a_beat_matches : assert (beat + 3'(u_dut.w_valid) + 3'(u_dut.skid_valid) == u_dut.beat);
      a_skid_last : assert (!u_dut.skid_valid || u_dut.skid_last == (beat == 3'd6));
      // A response counts until its registered copy reaches the rings
      a_loaded_matches : assert (outstanding + 5'(u_dut.aw_valid) + 5'(u_dut.response_valid) ==
                                 5'(u_dut.outstanding));
      a_written_matches : assert (written + w_owed == outstanding);
      a_written_range : assert (written <= outstanding && w_owed <= 5'd3 && u_dut.aw_ahead <= 2'd2);
      a_buffer_matches : assert (u_dut.buffer_count == u_dut.aw_ahead + 2'(u_dut.aw_valid));
      a_buffer_limit : assert (u_dut.buffer_count <= 2'd2);
      a_loaded_limit : assert (u_dut.outstanding <= 4'd8);
      a_mid_burst : assert (beat == '0 || w_owed != '0);
      a_head_burst : assert (u_dut.beat == '0 || u_dut.aw_ahead != '0);
      // The queue head moves on the B handshake, a cycle before the count drops
      a_queue_matches : assert (u_dut.response_tail - u_dut.response_head ==
                                3'(u_dut.outstanding) - 3'(u_dut.response_valid));
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && rst_n && past_aw_wait) begin
      a_aw_hold : assert (m_axi_awvalid && m_axi_awaddr == past_awaddr);
    end
    if (past_valid && rst_n && past_w_wait) begin
      a_w_hold : assert (m_axi_wvalid && m_axi_wdata == past_wdata && m_axi_wlast == past_wlast);
    end
  end

endmodule
