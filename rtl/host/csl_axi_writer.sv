// AXI4 write master shared by the two rings.
// Each record is one INCR burst of eight 64-bit beats. A loaded burst puts its
// address into the AW register and its record into a two-entry W buffer, so a
// burst can start every eight cycles. W beats start only after their own AW
// handshake and leave through a skid buffer. The loader looks at registered
// state alone, so awready, wready and bvalid reach nothing but flops.
module csl_axi_writer
  import csl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Candidates, index 0 dump and 1 measurement
    input  logic [               1:0]                     ring_writer_valid,
    input  logic [               1:0][CSL_AXI_ADDR_W-1:0] ring_writer_addr,
    input  logic [               1:0][  CSL_RECORD_W-1:0] ring_writer_record,
    output logic [               1:0]                     writer_ring_issue,
    output logic [               1:0]                     writer_ring_response,
    output logic                                          writer_ring_response_okay,
    // AXI4 master
    output logic                                          m_axi_awvalid,
    input  logic                                          m_axi_awready,
    output logic [CSL_AXI_ADDR_W-1:0]                     m_axi_awaddr,
    output logic [               7:0]                     m_axi_awlen,
    output logic [               2:0]                     m_axi_awsize,
    output logic [               1:0]                     m_axi_awburst,
    output logic [               3:0]                     m_axi_awcache,
    output logic [               2:0]                     m_axi_awprot,
    output logic                                          m_axi_wvalid,
    input  logic                                          m_axi_wready,
    output logic [CSL_AXI_DATA_W-1:0]                     m_axi_wdata,
    output logic [               7:0]                     m_axi_wstrb,
    output logic                                          m_axi_wlast,
    input  logic                                          m_axi_bvalid,
    output logic                                          m_axi_bready,
    input  logic [               1:0]                     m_axi_bresp
);

  localparam int unsigned BufferDepth = 2;
  localparam int unsigned BeatW = 3;
  localparam logic [1:0] BurstIncr = 2'b01;

  logic                                                 started;
  logic                                                 aw_fire;
  logic                                                 b_fire;
  logic                                                 response_valid;
  logic                                                 response_okay;
  logic                                                 load;
  logic                                                 load_ring;
  logic                                                 last_ring;
  logic [  CSL_AXI_OUTSTANDING_W-1:0]                   outstanding;
  logic                                                 aw_valid;
  logic [         CSL_AXI_ADDR_W-1:0]                   aw_addr;
  logic [                        1:0]                   buffer_count;
  logic                                                 buffer_read;
  logic                                                 buffer_write;
  logic [            BufferDepth-1:0][CSL_RECORD_W-1:0] buffer;
  logic [                        1:0]                   aw_ahead;
  logic [                  BeatW-1:0]                   beat;
  logic                                                 beat_valid;
  logic                                                 beat_last;
  logic                                                 beat_take;
  logic [         CSL_AXI_DATA_W-1:0]                   beat_data;
  logic                                                 w_valid;
  logic                                                 w_last;
  logic [         CSL_AXI_DATA_W-1:0]                   w_data;
  logic                                                 skid_valid;
  logic                                                 skid_last;
  logic [         CSL_AXI_DATA_W-1:0]                   skid_data;
  logic [CSL_AXI_MAX_OUTSTANDING-1:0]                   response_ring;
  logic [                  BeatW-1:0]                   response_head;
  logic [                  BeatW-1:0]                   response_tail;
  logic                                                 head_ring;

  // Master ports stay quiet in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // The response is registered before the rings see it, together with the
  // ring it belongs to, to keep bvalid and the ring lookup off the path into
  // the ring pointers and room flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      response_okay  <= 1'b0;
      head_ring      <= 1'b0;
    end else begin
      response_valid <= b_fire;
      if (b_fire) begin
        response_okay <= m_axi_bresp == CSL_AXI_RESP_OKAY;
        head_ring     <= response_ring[response_head];
      end
    end
  end

  // Arbitration, alternating when both rings have a record
  always_comb begin
    load_ring = 1'b0;
    if (ring_writer_valid == 2'b11) begin
      load_ring = !last_ring;
    end else begin
      load_ring = ring_writer_valid[1];
    end
  end

  // An AW or W handshake frees its entry for a load only from the next cycle.
  // A load still lands no later than the cycle of a failing response.
  assign load = started && (ring_writer_valid != '0) && !aw_valid &&
      (outstanding < CSL_AXI_OUTSTANDING_W'(CSL_AXI_MAX_OUTSTANDING)) &&
      (buffer_count < 2'(BufferDepth));

  assign writer_ring_issue[0] = load && !load_ring;
  assign writer_ring_issue[1] = load && load_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ring <= 1'b0;
    end else if (load) begin
      last_ring <= load_ring;
    end
  end

  // AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_addr  <= '0;
    end else if (load) begin
      aw_valid <= 1'b1;
      aw_addr  <= ring_writer_addr[load_ring];
    end else if (aw_fire) begin
      aw_valid <= 1'b0;
    end
  end

  // Bursts loaded and whose response has not reached the rings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (load != response_valid) begin
      outstanding <= load ? outstanding + CSL_AXI_OUTSTANDING_W'(1) :
          outstanding - CSL_AXI_OUTSTANDING_W'(1);
    end
  end

  // Record buffer, read side at entry 0
  assign buffer_read  = beat_take && beat_last;
  assign buffer_write = load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count <= '0;
    end else if (buffer_read != buffer_write) begin
      buffer_count <= buffer_write ? buffer_count + 2'd1 : buffer_count - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_read) begin
      buffer[0] <= buffer[1];
    end
    if (buffer_write) begin
      if (buffer_count == 2'd0 || buffer_count == 2'd1 && buffer_read) begin
        buffer[0] <= ring_writer_record[load_ring];
      end else begin
        buffer[1] <= ring_writer_record[load_ring];
      end
    end
  end

  // AW handshakes whose beats have not all entered the skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= '0;
    end else if (aw_fire != buffer_read) begin
      aw_ahead <= aw_fire ? aw_ahead + 2'd1 : aw_ahead - 2'd1;
    end
  end

  // Beats of the head record
  assign beat_valid = (aw_ahead != '0);
  assign beat_last = (beat == BeatW'(CSL_RECORD_BEATS - 1));
  assign beat_data = buffer[0][CSL_AXI_DATA_W*beat+:CSL_AXI_DATA_W];
  assign beat_take = beat_valid && !skid_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (beat_take) begin
      beat <= beat + BeatW'(1);
    end
  end

  // W skid buffer
  // The beat source sees only the registered skid flag. A beat taken while
  // the port stalls waits in the skid entry and goes out next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid    <= 1'b0;
      w_last     <= 1'b0;
      w_data     <= '0;
      skid_valid <= 1'b0;
      skid_last  <= 1'b0;
      skid_data  <= '0;
    end else if (!w_valid || m_axi_wready) begin
      if (skid_valid) begin
        w_valid    <= 1'b1;
        w_last     <= skid_last;
        w_data     <= skid_data;
        skid_valid <= 1'b0;
      end else begin
        w_valid <= beat_take;
        if (beat_take) begin
          w_last <= beat_last;
          w_data <= beat_data;
        end
      end
    end else if (beat_take) begin
      skid_valid <= 1'b1;
      skid_last  <= beat_last;
      skid_data  <= beat_data;
    end
  end

  // Ring of each burst in AW order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_tail <= '0;
      response_head <= '0;
    end else begin
      if (load) begin
        response_tail <= response_tail + BeatW'(1);
      end
      if (b_fire) begin
        response_head <= response_head + BeatW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      response_ring[response_tail] <= load_ring;
    end
  end

  assign writer_ring_response[0] = response_valid && !head_ring;
  assign writer_ring_response[1] = response_valid && head_ring;
  assign writer_ring_response_okay = response_okay;

  // Ports
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awaddr = aw_addr;
  assign m_axi_awlen = 8'(CSL_RECORD_BEATS - 1);
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = w_data;
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_wlast = w_last;
  assign m_axi_bready = started;

endmodule
