// Progress of the AXI writer: with the slave answering within its bounds,
// an issued record reaches its ring's response within BOUND cycles
module csl_axi_writer_progress_fv
  import csl_pkg::*;
#(
    parameter int unsigned AW_WAIT = 2,
    parameter int unsigned W_WAIT  = 2,
    parameter int unsigned B_WAIT  = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] writer_ring_issue,
    input logic [1:0] writer_ring_response,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] aw_ahead,
    input logic [2:0] beat,
    input logic [1:0] buffer_count,
    input logic       w_valid,
    input logic       w_last,
    input logic       skid_valid,
    input logic       skid_last,
    input logic [3:0] outstanding,
    input logic       response_valid
);

  // The gap allowed between two W beats of bursts already addressed
  localparam int unsigned W_GAP = W_WAIT + 1;
  localparam int unsigned MAX_BEATS = 3 * CSL_RECORD_BEATS;
  localparam int unsigned MAX_RESPONSES = CSL_AXI_MAX_OUTSTANDING;
  localparam int unsigned BOUND = AW_WAIT + W_GAP * MAX_BEATS + B_WAIT * MAX_RESPONSES + 2;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic beats_owed;
  logic [4:0] written;
  logic [7:0] aw_stall;
  logic [7:0] w_stall;
  logic [7:0] b_stall;
  logic [7:0] w_idle;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign beats_owed = aw_ahead != '0 || m_axi_wvalid;

  // Slave waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written  <= '0;
      aw_stall <= '0;
      w_stall  <= '0;
      b_stall  <= '0;
      w_idle   <= '0;
    end else begin
      written  <= written + 5'(w_fire && m_axi_wlast) - 5'(b_fire);
      aw_stall <= m_axi_awvalid && !m_axi_awready ? aw_stall + 8'd1 : '0;
      w_stall  <= m_axi_wvalid && !m_axi_wready ? w_stall + 8'd1 : '0;
      b_stall  <= written != '0 && !m_axi_bvalid ? b_stall + 8'd1 : '0;
      w_idle   <= beats_owed && !w_fire ? w_idle + 8'd1 : '0;
    end
  end

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (!m_axi_bvalid || written != '0);
      assume (!m_axi_awvalid || m_axi_awready || 32'(aw_stall) < AW_WAIT - 1);
      assume (!m_axi_wvalid || m_axi_wready || 32'(w_stall) < W_WAIT - 1);
      assume (written == '0 || m_axi_bvalid || 32'(b_stall) < B_WAIT - 1);
    end
  end

  // Watched record, from its issue to its ring's response
  logic        watch_pick;
  logic        watching;
  logic [ 1:0] stage;
  logic [ 5:0] remaining_beats;
  logic [ 3:0] remaining_responses;
  logic [15:0] age;
  logic [ 5:0] beats_loaded;
  logic [ 3:0] loaded;

  localparam logic [1:0] StageAddress = 2'd0;
  localparam logic [1:0] StageBeats = 2'd1;
  localparam logic [1:0] StageResponse = 2'd2;
  localparam logic [1:0] StageRing = 2'd3;

  // Beats and responses still owed by every loaded record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_loaded <= '0;
      loaded <= '0;
    end else begin
      beats_loaded <= beats_loaded + (writer_ring_issue != '0 ? 6'(CSL_RECORD_BEATS) : '0) -
          6'(w_fire);
      loaded <= loaded + 4'(writer_ring_issue != '0) - 4'(b_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      stage <= StageAddress;
      remaining_beats <= '0;
      remaining_responses <= '0;
      age <= '0;
    end else if (!watching) begin
      if (writer_ring_issue != '0 && watch_pick) begin
        watching <= 1'b1;
        stage <= StageAddress;
        remaining_beats <= beats_loaded + 6'(CSL_RECORD_BEATS) - 6'(w_fire);
        remaining_responses <= loaded + 4'd1 - 4'(b_fire);
        age <= 16'd1;
      end
    end else begin
      age <= age + 16'd1;
      if (remaining_beats != '0) remaining_beats <= remaining_beats - 6'(w_fire);
      if (remaining_responses != '0) remaining_responses <= remaining_responses - 4'(b_fire);
      case (stage)
        StageAddress: if (aw_fire) stage <= StageBeats;
        StageBeats: if (w_fire && remaining_beats == 6'd1) stage <= StageResponse;
        StageResponse: if (b_fire && remaining_responses == 4'd1) stage <= StageRing;
        default: watching <= 1'b0;
      endcase
    end
  end

  always_comb begin
    if (rst_n) begin
      a_progress_bound : assert (!watching || 32'(age) <= BOUND);
      a_progress_ring : assert (!(watching && stage == StageRing) || writer_ring_response != '0);
      a_progress_last_beat :
      assert (!(watching && stage == StageBeats && w_fire &&
                                       remaining_beats == 6'd1) || m_axi_wlast);
      a_progress_w_gap : assert (!beats_owed || 32'(w_idle) < W_GAP);
    end
  end

  // Induction helpers: the time left covers the work left
  int slack;
  assign slack = int'(BOUND) - int'(age);

  always_comb begin
    if (rst_n) begin
      assert (32'(beats_loaded) <= MAX_BEATS);
      assert (32'(loaded) <= MAX_RESPONSES);
      assert (32'(loaded) == 32'(outstanding) - 32'(response_valid));
      assert (32'(beats_loaded) == 32'(CSL_RECORD_BEATS) * 32'(buffer_count) - 32'(beat) +
              32'(w_valid) + 32'(skid_valid));
      assert (32'(b_stall) < B_WAIT);
      assert (32'(written) + 32'(buffer_count) + 32'(w_valid && w_last) +
              32'(skid_valid && skid_last) == 32'(loaded));
      if (watching) begin
        assert (remaining_beats <= beats_loaded);
        assert (remaining_responses <= loaded);
        assert (remaining_responses != '0 || stage == StageRing);
        case (stage)
          StageAddress: begin
            assert (m_axi_awvalid && age == 16'(aw_stall) + 16'd1);
            assert (remaining_beats >= 6'(CSL_RECORD_BEATS));
            assert (remaining_beats == beats_loaded && remaining_responses == loaded);
            assert (32'(written) < 32'(remaining_responses));
            assert (slack >= int'(AW_WAIT) - int'(aw_stall) + int'(W_GAP) * int'(remaining_beats) +
                    int'(B_WAIT) * int'(remaining_responses) + 1);
          end
          StageBeats: begin
            assert (remaining_beats != '0 && beats_owed);
            assert (32'(beats_loaded) - 32'(remaining_beats) ==
                    32'(CSL_RECORD_BEATS) * (32'(loaded) - 32'(remaining_responses)));
            assert (32'(written) < 32'(remaining_responses));
            assert (slack >= int'(W_GAP) * int'(remaining_beats) - int'(w_idle) +
                    int'(B_WAIT) * int'(remaining_responses) + 1);
          end
          StageResponse: begin
            assert (remaining_beats == '0 && written != '0);
            assert (32'(remaining_responses) <= 32'(written));
            assert (slack >= int'(B_WAIT) * int'(remaining_responses) - int'(b_stall) + 1);
          end
          default: begin
            assert (response_valid);
            assert (slack >= 0);
          end
        endcase
      end
    end
  end

endmodule
