// Record order through the AXI writer: numbered records leave as whole
// bursts in issue order, and each response returns to the ring that issued
module csl_axi_writer_order_fv
  import csl_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [1:0]                          ring_writer_valid,
    input logic [1:0][CSL_RECORD_W-1:0]        ring_writer_record,
    input logic [1:0]                          writer_ring_issue,
    input logic [1:0]                          writer_ring_response,
    input logic                                m_axi_awvalid,
    input logic                                m_axi_awready,
    input logic                                m_axi_wvalid,
    input logic                                m_axi_wready,
    input logic [CSL_AXI_DATA_W-1:0]           m_axi_wdata,
    input logic                                m_axi_wlast,
    input logic                                m_axi_bvalid,
    input logic                                m_axi_bready,
    input logic [2:0]                          beat,
    input logic [1:0]                          buffer_count,
    input logic [1:0][CSL_RECORD_W-1:0]        buffer,
    input logic [1:0]                          aw_ahead,
    input logic                                aw_valid,
    input logic                                w_valid,
    input logic                                w_last,
    input logic                                skid_valid,
    input logic                                skid_last,
    input logic [CSL_AXI_DATA_W-1:0]           skid_data,
    input logic [3:0]                          outstanding,
    input logic                                response_valid,
    input logic                                head_ring,
    input logic [CSL_AXI_MAX_OUTSTANDING-1:0]  response_ring,
    input logic [2:0]                          response_head,
    input logic [2:0]                          response_tail
);

  localparam int unsigned BEATS = CSL_RECORD_BEATS;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Records, bursts and responses counted
  logic [7:0] issued;
  logic [7:0] sent;
  logic [2:0] answered;
  logic [4:0] written;
  logic [CSL_AXI_MAX_OUTSTANDING-1:0] issue_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
      sent <= '0;
      answered <= '0;
      written <= '0;
    end else begin
      if (writer_ring_issue != '0) issued <= issued + 8'd1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) sent <= sent + 8'd1;
      if (writer_ring_response != '0) answered <= answered + 3'd1;
      written <= written + 5'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          5'(m_axi_bvalid && m_axi_bready);
    end
  end

  always_ff @(posedge clk) begin
    if (writer_ring_issue != '0) issue_ring[issued[2:0]] <= writer_ring_issue[1];
  end

  // Each beat of a candidate record holds the record's number in its low
  // byte, and the slave answers only bursts whose beats are all in
  always_comb begin
    if (!started) assume (!rst_n);
    for (int ring = 0; ring < 2; ring++) begin
      for (int index = 0; index < BEATS; index++) begin
        assume (ring_writer_record[ring][CSL_AXI_DATA_W*index+:8] == issued);
      end
    end
    if (rst_n) assume (!m_axi_bvalid || written != '0);
  end

  always_comb begin
    if (rst_n) begin
      a_beat_number : assert (!m_axi_wvalid || m_axi_wdata[7:0] == sent);
      a_issue_valid : assert ((writer_ring_issue & ~ring_writer_valid) == '0);
      a_response_ring : assert (writer_ring_response == '0 ||
                                writer_ring_response[1] == issue_ring[answered]);
    end
  end

  // Last beats taken from the buffer that have not left on W
  logic [1:0] last_held;
  assign last_held = 2'(w_valid && w_last) + 2'(skid_valid && skid_last);

  // Induction helpers: the buffered records, the skid entry and the response queue
  always_comb begin
    if (rst_n) begin
      assert (buffer_count <= 2'd2);
      assert (3'(buffer_count) == 3'(aw_ahead) + 3'(aw_valid));
      assert (outstanding <= 4'd8);
      assert (3'(outstanding) - 3'(response_valid) == response_tail - response_head);
      assert (32'(outstanding) >= 32'(buffer_count) + 32'(last_held) + 32'(written) +
              32'(response_valid));
      assert (issued == sent + 8'(last_held) + 8'(buffer_count));
      for (int index = 0; index < BEATS; index++) begin
        assert (buffer_count == '0 || buffer[0][CSL_AXI_DATA_W*index+:8] == sent + 8'(last_held));
        assert (buffer_count != 2'd2 ||
                buffer[1][CSL_AXI_DATA_W*index+:8] == sent + 8'(last_held) + 8'd1);
      end
      assert (!skid_valid || w_valid);
      assert (!w_valid || w_last == (beat == 3'(skid_valid)));
      assert (!skid_valid || skid_last == (beat == '0));
      assert (!skid_valid || skid_data[7:0] == sent + 8'(w_last));
      assert (beat == '0 || aw_ahead != '0);
      assert (response_tail == issued[2:0]);
      assert (response_head == answered + 3'(response_valid));
      assert (!response_valid || head_ring == issue_ring[answered]);
      for (int slot = 0; slot < CSL_AXI_MAX_OUTSTANDING; slot++) begin
        logic [2:0] distance;
        distance = 3'(slot) - answered;
        if (32'(distance) < 32'(outstanding)) begin
          assert (response_ring[slot] == issue_ring[slot]);
        end
      end
    end
  end

endmodule
