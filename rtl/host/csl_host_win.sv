// Register windows of the units behind the host.
// An accepted access to a window becomes one request to its unit, valid for
// one cycle, and the AXI4-Lite response waits for the unit's done pulse. A unit
// answers SLVERR through rsp.error.
module csl_host_win
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decode of the request in s1
    input  logic [CSL_AXIL_ADDR_W-1:0] regs_win_addr,
    input  logic [CSL_AXIL_DATA_W-1:0] regs_win_wdata,
    input  logic                       regs_win_write,
    output logic                       win_regs_hit,

    // Accepted access and its answer
    input  logic                       regs_win_start,
    output logic                       win_regs_done,
    output logic                       win_regs_error,
    output logic [CSL_AXIL_DATA_W-1:0] win_regs_rdata,

    // Front end: notch filters and blanker
    output logic         host_front_win_valid,
    output csl_win_req_t host_front_win_req,
    input  logic         front_host_win_done,
    input  csl_win_rsp_t front_host_win_rsp,

    // Dump side
    output logic         host_sync_win_valid,
    output csl_win_req_t host_sync_win_req,
    input  logic         sync_host_win_done,
    input  csl_win_rsp_t sync_host_win_rsp,

    // Loop unit
    output logic         host_loop_win_valid,
    output csl_win_req_t host_loop_win_req,
    input  logic         loop_host_win_done,
    input  csl_win_rsp_t loop_host_win_rsp,

    // Acquisition
    output logic         host_acq_win_valid,
    output csl_win_req_t host_acq_win_req,
    input  logic         acq_host_win_done,
    input  csl_win_rsp_t acq_host_win_rsp
);

  localparam int unsigned WINDOWS = 4;
  localparam int unsigned FRONT = 0;
  localparam int unsigned SYNC = 1;
  localparam int unsigned LOOP = 2;
  localparam int unsigned ACQ = 3;

  // Window ranges
  localparam logic [15:0] AddrFront = 16'h0120;
  localparam logic [15:0] AddrSync = 16'h0300;
  localparam logic [15:0] AddrLoop = 16'h0340;
  localparam logic [15:0] AddrAcq = 16'h0800;

  logic         [WINDOWS-1:0] select;
  logic         [WINDOWS-1:0] active;
  logic                       issued;
  logic         [        9:0] offset;
  csl_win_req_t               request;
  logic         [WINDOWS-1:0] unit_done;
  csl_win_rsp_t               unit_rsp    [WINDOWS];

  // Decode
  always_comb begin
    select = '0;
    offset = '0;
    if (regs_win_addr[15:5] == AddrFront[15:5]) begin
      select[FRONT] = 1'b1;
      offset = 10'(regs_win_addr[4:0]);
    end
    if (regs_win_addr[15:6] == AddrSync[15:6]) begin
      select[SYNC] = 1'b1;
      offset = 10'(regs_win_addr[5:0]);
    end
    if (regs_win_addr[15:6] == AddrLoop[15:6]) begin
      select[LOOP] = 1'b1;
      offset = 10'(regs_win_addr[5:0]);
    end
    if (regs_win_addr[15:8] == AddrAcq[15:8]) begin
      select[ACQ] = 1'b1;
      offset = 10'(regs_win_addr[7:0]);
    end
  end

  assign win_regs_hit = select != '0;

  // One request at a time: valid for one cycle, then held open until its
  // unit is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      issued <= 1'b0;
    end else if (regs_win_start) begin
      active <= select;
      issued <= 1'b0;
    end else begin
      issued <= 1'b1;
      if (win_regs_done) active <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_win_start) begin
      request.write <= regs_win_write;
      request.addr  <= offset;
      request.wdata <= regs_win_wdata;
    end
  end

  // Answers
  assign unit_done[FRONT] = front_host_win_done;
  assign unit_done[SYNC]  = sync_host_win_done;
  assign unit_done[LOOP]  = loop_host_win_done;
  assign unit_done[ACQ]   = acq_host_win_done;
  assign unit_rsp[FRONT]  = front_host_win_rsp;
  assign unit_rsp[SYNC]   = sync_host_win_rsp;
  assign unit_rsp[LOOP]   = loop_host_win_rsp;
  assign unit_rsp[ACQ]    = acq_host_win_rsp;

  always_comb begin
    win_regs_done  = 1'b0;
    win_regs_error = 1'b0;
    win_regs_rdata = '0;
    for (int unit = 0; unit < WINDOWS; unit++) begin
      if (active[unit] && unit_done[unit]) begin
        win_regs_done  = 1'b1;
        win_regs_error = unit_rsp[unit].error;
        win_regs_rdata = unit_rsp[unit].error || request.write ? '0 : unit_rsp[unit].rdata;
      end
    end
  end

  // Ports
  assign host_front_win_valid = active[FRONT] && !issued;
  assign host_sync_win_valid  = active[SYNC] && !issued;
  assign host_loop_win_valid  = active[LOOP] && !issued;
  assign host_acq_win_valid   = active[ACQ] && !issued;
  assign host_front_win_req   = request;
  assign host_sync_win_req    = request;
  assign host_loop_win_req    = request;
  assign host_acq_win_req     = request;

endmodule
