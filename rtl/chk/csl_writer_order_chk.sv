// Record order and progress checks on the AXI writer: bursts carry the
// issued records in issue order, each response returns to the ring that
// issued the burst, and does so in bounded time while the slave keeps its own
module csl_writer_order_chk
  import csl_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [               1:0]                   writer_ring_issue,
    input logic [               1:0][CSL_RECORD_W-1:0] ring_writer_record,
    input logic [               1:0]                   writer_ring_response,
    input logic                                        m_axi_awvalid,
    input logic                                        m_axi_awready,
    input logic                                        m_axi_wvalid,
    input logic                                        m_axi_wready,
    input logic [CSL_AXI_DATA_W-1:0]                   m_axi_wdata,
    input logic                                        m_axi_wlast,
    input logic                                        m_axi_bvalid,
    input logic                                        m_axi_bready
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned BEAT_W = $clog2(CSL_RECORD_BEATS);

  logic [CSL_RECORD_W-1:0] record_copy[DEPTH];
  logic                    ring_copy  [DEPTH];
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

  // Slave bounds of the interface specification. The writer's own bound
  // adds a W gap per beat of up to three addressed bursts and a response
  // wait per outstanding burst.
  localparam int unsigned AW_WAIT = 16;
  localparam int unsigned W_WAIT = 16;
  localparam int unsigned B_WAIT = 10400;
  localparam int unsigned W_GAP = W_WAIT + 1;
  localparam int unsigned BOUND = AW_WAIT + W_GAP * 3 * CSL_RECORD_BEATS +
      B_WAIT * CSL_AXI_MAX_OUTSTANDING + 2;

  logic [31:0] cycle;
  logic [31:0] issue_time        [DEPTH];
  logic [31:0] aw_stall;
  logic [31:0] w_stall;
  logic [31:0] b_wait;
  logic [31:0] w_idle;
  logic [ 7:0] beats_owed;
  logic [ 4:0] written;
  logic        slave_in_bounds;
  logic        slave_kept_bounds;
  logic        w_fire;
  logic        b_fire;

  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign slave_in_bounds = slave_kept_bounds && aw_stall < AW_WAIT && w_stall < W_WAIT &&
      b_wait < B_WAIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      aw_stall <= '0;
      w_stall <= '0;
      b_wait <= '0;
      w_idle <= '0;
      beats_owed <= '0;
      written <= '0;
      slave_kept_bounds <= 1'b1;
    end else begin
      cycle <= cycle + 32'd1;
      aw_stall <= m_axi_awvalid && !m_axi_awready ? aw_stall + 32'd1 : '0;
      w_stall <= m_axi_wvalid && !m_axi_wready ? w_stall + 32'd1 : '0;
      b_wait <= written != '0 && !m_axi_bvalid ? b_wait + 32'd1 : '0;
      w_idle <= beats_owed != '0 && !w_fire ? w_idle + 32'd1 : '0;
      beats_owed <= beats_owed + (m_axi_awvalid && m_axi_awready ? 8'(CSL_RECORD_BEATS) : '0) -
          8'(w_fire);
      written <= written + 5'(w_fire && m_axi_wlast) - 5'(b_fire);
      slave_kept_bounds <= slave_in_bounds;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) issue_time[issued] <= cycle;
  end

  // Checked only while the slave has kept its bounds since reset
  w_beats_keep_flowing :
  assert property (@(posedge clk) disable iff (!rst_n)
      slave_in_bounds && beats_owed != '0 |-> w_idle < W_GAP);

  record_answered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      slave_in_bounds && answered != issued |-> cycle - issue_time[answered] <= BOUND);

endmodule

bind csl_axi_writer csl_writer_order_chk u_csl_writer_order_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .writer_ring_issue   (writer_ring_issue),
    .ring_writer_record  (ring_writer_record),
    .writer_ring_response(writer_ring_response),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready)
);
