// Record order checks on the AXI writer: bursts carry the issued records in
// issue order, and each response returns to the ring that issued the burst
module csl_writer_order_chk
  import csl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [1:0]                             writer_ring_issue,
    input logic [1:0][CSL_RECORD_W-1:0]           ring_writer_record,
    input logic [1:0]                             writer_ring_response,
    input logic                                   m_axi_wvalid,
    input logic                                   m_axi_wready,
    input logic [CSL_AXI_DATA_W-1:0]              m_axi_wdata,
    input logic                                   m_axi_wlast
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned BEAT_W = $clog2(CSL_RECORD_BEATS);

  logic [CSL_RECORD_W-1:0] record_copy [DEPTH];
  logic                    ring_copy   [DEPTH];
  logic [             3:0] issued;
  logic [             3:0] sent;
  logic [             3:0] answered;
  logic [      BEAT_W-1:0] beat;
  logic                    issue;

  assign issue = writer_ring_issue != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued   <= '0;
      sent     <= '0;
      answered <= '0;
      beat     <= '0;
    end else begin
      if (issue) issued <= issued + 4'd1;
      if (m_axi_wvalid && m_axi_wready) beat <= beat + 1'b1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) sent <= sent + 4'd1;
      if (writer_ring_response != '0) answered <= answered + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      record_copy[issued] <= ring_writer_record[writer_ring_issue[1]];
      ring_copy[issued]   <= writer_ring_issue[1];
    end
  end

  one_issue_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) writer_ring_issue != 2'b11);

  beat_from_issued_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> sent != issued &&
      m_axi_wdata == record_copy[sent][CSL_AXI_DATA_W*beat+:CSL_AXI_DATA_W]);

  response_to_issuing_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_response != '0 |-> answered != issued && writer_ring_response != 2'b11 &&
      writer_ring_response[1] == ring_copy[answered]);

endmodule

bind csl_axi_writer csl_writer_order_chk u_csl_writer_order_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .writer_ring_issue   (writer_ring_issue),
    .ring_writer_record  (ring_writer_record),
    .writer_ring_response(writer_ring_response),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wlast         (m_axi_wlast)
);
