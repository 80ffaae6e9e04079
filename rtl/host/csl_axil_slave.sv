// AXI4-Lite slave front end of the register block.
// One transaction is taken at a time and handed to the register block as a
// request that stays up until the block answers. A write wins over a read
// that arrives in the same cycle.
module csl_axil_slave
  import csl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [CSL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [CSL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [CSL_AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [CSL_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       slave_regs_req_s1,
    output logic                       slave_regs_write_s1,
    output logic [CSL_AXIL_ADDR_W-1:0] slave_regs_addr_s1,
    output logic [CSL_AXIL_DATA_W-1:0] slave_regs_wdata_s1,
    output logic                       slave_regs_strb_full_s1,
    input  logic                       regs_slave_done,
    input  logic                       regs_slave_error,
    input  logic [CSL_AXIL_DATA_W-1:0] regs_slave_rdata
);

  typedef enum logic [2:0] {
    StateIdle,
    StateRequest,
    StateWait,
    StateWriteResponse,
    StateReadResponse
  } state_e;

  state_e                       state;
  state_e                       state_next;
  logic                         started;
  logic                         write_accept;
  logic                         read_accept;
  logic                         request_write;
  logic   [CSL_AXIL_ADDR_W-1:0] request_addr;
  logic   [CSL_AXIL_DATA_W-1:0] request_wdata;
  logic                         request_strb_full;
  logic                         response_error;
  logic   [CSL_AXIL_DATA_W-1:0] response_rdata;

  // Ready stays low in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // Handshakes
  assign write_accept = started && (state == StateIdle) && s_axil_awvalid && s_axil_wvalid;
  assign read_accept = started && (state == StateIdle) && !write_accept && s_axil_arvalid;

  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  assign s_axil_arready = read_accept;

  // Request capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_write <= 1'b0;
      request_addr <= '0;
      request_wdata <= '0;
      request_strb_full <= 1'b0;
    end else if (write_accept) begin
      request_write <= 1'b1;
      request_addr <= s_axil_awaddr;
      request_wdata <= s_axil_wdata;
      request_strb_full <= (s_axil_wstrb == 4'hF);
    end else if (read_accept) begin
      request_write <= 1'b0;
      request_addr <= s_axil_araddr;
      request_wdata <= '0;
      request_strb_full <= 1'b1;
    end
  end

  // Response capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error <= 1'b0;
      response_rdata <= '0;
    end else if (regs_slave_done && (state == StateRequest || state == StateWait)) begin
      response_error <= regs_slave_error;
      response_rdata <= request_write ? '0 : regs_slave_rdata;
    end
  end

  // Transaction sequence
  always_comb begin
    state_next = state;
    unique case (state)
      StateIdle: begin
        if (write_accept || read_accept) begin
          state_next = StateRequest;
        end
      end
      StateRequest, StateWait: begin
        if (regs_slave_done) begin
          state_next = request_write ? StateWriteResponse : StateReadResponse;
        end else begin
          state_next = StateWait;
        end
      end
      StateWriteResponse: begin
        if (s_axil_bready) begin
          state_next = StateIdle;
        end
      end
      StateReadResponse: begin
        if (s_axil_rready) begin
          state_next = StateIdle;
        end
      end
      default: state_next = StateIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StateIdle;
    end else begin
      state <= state_next;
    end
  end

  // Register block request, one cycle after the handshake
  assign slave_regs_req_s1 = (state == StateRequest);
  assign slave_regs_write_s1 = request_write;
  assign slave_regs_addr_s1 = request_addr;
  assign slave_regs_wdata_s1 = request_wdata;
  assign slave_regs_strb_full_s1 = request_strb_full;

  // Responses
  assign s_axil_bvalid = (state == StateWriteResponse);
  assign s_axil_bresp = response_error ? CSL_AXI_RESP_SLVERR : CSL_AXI_RESP_OKAY;
  assign s_axil_rvalid = (state == StateReadResponse);
  assign s_axil_rresp = response_error ? CSL_AXI_RESP_SLVERR : CSL_AXI_RESP_OKAY;
  assign s_axil_rdata = response_rdata;

endmodule
