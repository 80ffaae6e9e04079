// Code SRAM shared by tracking reads, acquisition code-buffer reads and host
// accesses. Requests are registered, then the SRAM cycle goes to tracking
// first, then acquisition, then the host, so a tracking read returns exactly
// two cycles after it was asked. Acquisition and host hold their request
// until done.
module csl_code_mem
  import csl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       codegen_mem_read,
    input  logic [CSL_CODE_ADDR_W-1:0] codegen_mem_addr,
    output logic [CSL_CODE_DATA_W-1:0] mem_codegen_data,
    input  logic                       acq_mem_req,
    input  logic [CSL_CODE_ADDR_W-1:0] acq_mem_addr,
    output logic                       mem_acq_done,
    output logic [CSL_CODE_DATA_W-1:0] mem_acq_rdata,
    input  logic                       host_mem_req,
    input  logic                       host_mem_write,
    input  logic [CSL_CODE_ADDR_W-1:0] host_mem_addr,
    input  logic [CSL_CODE_DATA_W-1:0] host_mem_wdata,
    output logic                       mem_host_done,
    output logic [CSL_CODE_DATA_W-1:0] mem_host_rdata
);

  logic                       track_read_q;
  logic [CSL_CODE_ADDR_W-1:0] track_addr_q;
  logic                       acq_grant;
  logic                       host_grant;
  logic                       sram_en;
  logic                       sram_write;
  logic [CSL_CODE_ADDR_W-1:0] sram_addr;
  logic [CSL_CODE_DATA_W-1:0] sram_wdata;
  logic [CSL_CODE_DATA_W-1:0] sram_rdata;

  // Tracking request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_read_q <= 1'b0;
    end else begin
      track_read_q <= codegen_mem_read;
    end
  end

  always_ff @(posedge clk) begin
    if (codegen_mem_read) begin
      track_addr_q <= codegen_mem_addr;
    end
  end

  // Grants. A request is still high in its done cycle, so the done flag
  // blocks a second grant of the same request.
  assign acq_grant = !track_read_q && acq_mem_req && !mem_acq_done;
  assign host_grant = !track_read_q && !(acq_mem_req && !mem_acq_done) && host_mem_req &&
      !mem_host_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_acq_done  <= 1'b0;
      mem_host_done <= 1'b0;
    end else begin
      mem_acq_done  <= acq_grant;
      mem_host_done <= host_grant;
    end
  end

  // SRAM port
  always_comb begin
    sram_en    = track_read_q || acq_grant || host_grant;
    sram_write = 1'b0;
    sram_addr  = track_addr_q;
    sram_wdata = host_mem_wdata;
    if (!track_read_q && acq_grant) begin
      sram_addr = acq_mem_addr;
    end else if (!track_read_q && host_grant) begin
      sram_write = host_mem_write;
      sram_addr  = host_mem_addr;
    end
  end

  csl_sram_1p #(
      .WORDS(CSL_CODE_MEM_WORDS),
      .WIDTH(CSL_CODE_DATA_W)
  ) u_sram (
      .clk  (clk),
      .en   (sram_en),
      .write(sram_write),
      .addr (sram_addr),
      .wdata(sram_wdata),
      .rdata(sram_rdata)
  );

  assign mem_codegen_data = sram_rdata;
  assign mem_acq_rdata    = sram_rdata;
  assign mem_host_rdata   = sram_rdata;

endmodule
