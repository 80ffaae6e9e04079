// Ring setup registers and the read-back of ring status
module csl_host_ring_regs
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoded request
    input  logic [CSL_AXIL_ADDR_W-1:0] regs_ring_addr,
    input  logic [CSL_AXIL_DATA_W-1:0] regs_ring_wdata,
    input  logic                       regs_ring_write,
    output logic                       ring_regs_hit,
    output logic                       ring_regs_writable,
    output logic                       ring_regs_locked,
    output logic [CSL_AXIL_DATA_W-1:0] ring_regs_rdata,

    // Rings, index 0 dump and 1 measurement
    output logic [               1:0][CSL_AXI_ADDR_W-1:12] regs_ring_base,
    output logic [               1:0][                4:0] regs_ring_size_log2,
    output logic [CSL_RING_PTR_W-1:0]                      regs_ring_watermark,
    output logic [              23:0]                      regs_ring_timeout,
    output logic [               1:0]                      regs_ring_ctrl_write_s2,
    output logic [               1:0]                      regs_ring_rd_ptr_write_s2,
    output logic [CSL_RING_PTR_W-1:0]                      regs_ring_wdata_s2,
    input  logic [               1:0]                      ring_regs_enable,
    input  logic [               1:0]                      ring_regs_busy,
    input  logic [               1:0]                      ring_regs_error,
    input  logic [               1:0][ CSL_RING_PTR_W-1:0] ring_regs_rd_ptr,
    input  logic [               1:0][ CSL_RING_PTR_W-1:0] ring_regs_wr_ptr,
    input  logic [               1:0][               31:0] ring_regs_drop_count,
    input  logic [               1:0][ CSL_AXI_ADDR_W-1:0] ring_regs_err_addr,
    input  logic [               1:0][      CSL_SEQ_W-1:0] ring_regs_seq
);

  localparam logic [15:0] AddrRingDump = 16'h0700;

  // Ring register offsets
  localparam logic [5:0] RingBaseLo = 6'h00;
  localparam logic [5:0] RingBaseHi = 6'h04;
  localparam logic [5:0] RingSizeLog2 = 6'h08;
  localparam logic [5:0] RingCtrl = 6'h0C;
  localparam logic [5:0] RingRdPtr = 6'h10;
  localparam logic [5:0] RingWrPtr = 6'h14;
  localparam logic [5:0] RingDropCount = 6'h18;
  localparam logic [5:0] RingErrAddrLo = 6'h1C;
  localparam logic [5:0] RingErrAddrHi = 6'h20;
  localparam logic [5:0] RingWatermark = 6'h24;
  localparam logic [5:0] RingTimeout = 6'h28;
  localparam logic [5:0] RingSeq = 6'h2C;

  logic [                  15:0] addr;
  logic [                  31:0] wdata;
  logic                          ring_select;
  logic [                   5:0] ring_offset;
  logic                          ring_quiet;
  logic                          write_commit;

  logic [                   1:0][CSL_AXI_ADDR_W-1:12] ring_base;
  logic [                   1:0][                4:0] ring_size_log2;
  logic [    CSL_RING_PTR_W-1:0]                      ring_watermark;
  logic [                  23:0]                      ring_timeout;

  assign addr = regs_ring_addr;
  assign wdata = regs_ring_wdata;
  assign ring_select = addr[6];
  assign ring_offset = addr[5:0];
  assign ring_quiet = !ring_regs_enable[ring_select] && !ring_regs_busy[ring_select];
  assign write_commit = regs_ring_write;

  // Decode and read mux
  always_comb begin
    ring_regs_hit = (addr[15:7] == AddrRingDump[15:7]) && (addr[5:0] <= RingSeq);
    ring_regs_writable = 1'b1;
    ring_regs_locked = !ring_quiet;
    ring_regs_rdata = '0;
    unique case (ring_offset)
      RingBaseLo: begin
        ring_regs_rdata = {ring_base[ring_select][31:12], 12'h000};
      end
      RingBaseHi: begin
        ring_regs_rdata = 32'(ring_base[ring_select][CSL_AXI_ADDR_W-1:32]);
      end
      RingSizeLog2: begin
        ring_regs_rdata = 32'(ring_size_log2[ring_select]);
      end
      RingCtrl: begin
        ring_regs_rdata = {
          29'd0,
          ring_regs_error[ring_select],
          ring_regs_busy[ring_select],
          ring_regs_enable[ring_select]
        };
        ring_regs_locked = 1'b0;
      end
      RingRdPtr: begin
        ring_regs_rdata = 32'(ring_regs_rd_ptr[ring_select]);
        ring_regs_locked = 1'b0;
      end
      RingWrPtr: begin
        ring_regs_rdata = 32'(ring_regs_wr_ptr[ring_select]);
        ring_regs_writable = 1'b0;
      end
      RingDropCount: begin
        ring_regs_rdata = ring_regs_drop_count[ring_select];
        ring_regs_writable = 1'b0;
      end
      RingErrAddrLo: begin
        ring_regs_rdata = ring_regs_err_addr[ring_select][31:0];
        ring_regs_writable = 1'b0;
      end
      RingErrAddrHi: begin
        ring_regs_rdata = 32'(ring_regs_err_addr[ring_select][CSL_AXI_ADDR_W-1:32]);
        ring_regs_writable = 1'b0;
      end
      RingWatermark: begin
        ring_regs_rdata = ring_select ? '0 : 32'(ring_watermark);
        ring_regs_locked = 1'b0;
      end
      RingTimeout: begin
        ring_regs_rdata = ring_select ? '0 : 32'(ring_timeout);
        ring_regs_locked = 1'b0;
      end
      RingSeq: begin
        ring_regs_rdata = ring_regs_seq[ring_select];
        ring_regs_writable = 1'b0;
      end
      default: begin
        ring_regs_hit = 1'b0;
      end
    endcase
    if (!ring_regs_hit) begin
      ring_regs_rdata = '0;
      ring_regs_writable = 1'b0;
      ring_regs_locked = 1'b0;
    end
  end

  // Ring configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base <= '0;
      ring_size_log2 <= {5'(CSL_RING_SIZE_LOG2_MIN), 5'(CSL_RING_SIZE_LOG2_MIN)};
      ring_watermark <= '0;
      ring_timeout <= '0;
    end else if (write_commit) begin
      unique case (ring_offset)
        RingBaseLo: ring_base[ring_select][31:12] <= wdata[31:12];
        RingBaseHi: ring_base[ring_select][CSL_AXI_ADDR_W-1:32] <= wdata[7:0];
        RingSizeLog2: begin
          if (wdata[4:0] < 5'(CSL_RING_SIZE_LOG2_MIN)) begin
            ring_size_log2[ring_select] <= 5'(CSL_RING_SIZE_LOG2_MIN);
          end else if (wdata[4:0] > 5'(CSL_RING_SIZE_LOG2_MAX)) begin
            ring_size_log2[ring_select] <= 5'(CSL_RING_SIZE_LOG2_MAX);
          end else begin
            ring_size_log2[ring_select] <= wdata[4:0];
          end
        end
        RingWatermark: begin
          if (!ring_select) begin
            ring_watermark <= wdata[CSL_RING_PTR_W-1:0];
          end
        end
        RingTimeout: begin
          if (!ring_select) begin
            ring_timeout <= wdata[23:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Ring control writes act one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_ctrl_write_s2 <= '0;
      regs_ring_rd_ptr_write_s2 <= '0;
      regs_ring_wdata_s2 <= '0;
    end else begin
      regs_ring_ctrl_write_s2   <= '0;
      regs_ring_rd_ptr_write_s2 <= '0;
      if (write_commit && ring_offset == RingCtrl) begin
        regs_ring_ctrl_write_s2[ring_select] <= 1'b1;
      end
      if (write_commit && ring_offset == RingRdPtr) begin
        regs_ring_rd_ptr_write_s2[ring_select] <= 1'b1;
      end
      if (write_commit) begin
        regs_ring_wdata_s2 <= wdata[CSL_RING_PTR_W-1:0];
      end
    end
  end

  assign regs_ring_base = ring_base;
  assign regs_ring_size_log2 = ring_size_log2;
  assign regs_ring_watermark = ring_watermark;
  assign regs_ring_timeout = ring_timeout;

endmodule
