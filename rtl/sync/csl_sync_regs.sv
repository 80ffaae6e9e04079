// Dump-side global settings and declaration counters behind the host window
module csl_sync_regs
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         host_sync_win_valid,
    input  csl_win_req_t host_sync_win_req,
    output logic         sync_host_win_done,
    output csl_win_rsp_t sync_host_win_rsp,

    output csl_sync_settings_t regs_settings,

    input logic pipe_regs_bit,
    input logic pipe_regs_sec,
    input logic pipe_regs_fail
);

  localparam int unsigned COUNT_W = 8;

  logic [COUNT_W-1:0] count_bit;
  logic [COUNT_W-1:0] count_sec;
  logic [COUNT_W-1:0] count_fail;
  logic               write;
  logic [       31:0] rdata;
  logic               refused;

  assign write = host_sync_win_valid && host_sync_win_req.write;

  // Settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_settings <= CSL_SYNC_SETTINGS_RESET;
    end else if (write) begin
      case (host_sync_win_req.addr)
        CSL_SYNC_REG_BIT: begin
          regs_settings.bit_count  <= host_sync_win_req.wdata[7:0];
          regs_settings.bit_margin <= host_sync_win_req.wdata[15:8];
        end
        CSL_SYNC_REG_SEC: begin
          regs_settings.sec_errors <= host_sync_win_req.wdata[7:0];
          regs_settings.sec_hits   <= host_sync_win_req.wdata[11:8];
        end
        CSL_SYNC_REG_TIMEOUT: begin
          regs_settings.timeout <= host_sync_win_req.wdata[15:0];
        end
        default: ;
      endcase
    end
  end

  // Declarations, wrapping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_bit  <= '0;
      count_sec  <= '0;
      count_fail <= '0;
    end else begin
      if (pipe_regs_bit) count_bit <= count_bit + 1'b1;
      if (pipe_regs_sec) count_sec <= count_sec + 1'b1;
      if (pipe_regs_fail) count_fail <= count_fail + 1'b1;
    end
  end

  always_comb begin
    rdata = '0;
    case (host_sync_win_req.addr)
      CSL_SYNC_REG_BIT: rdata = {16'h0, regs_settings.bit_margin, regs_settings.bit_count};
      CSL_SYNC_REG_SEC: rdata = {20'h0, regs_settings.sec_hits, regs_settings.sec_errors};
      CSL_SYNC_REG_TIMEOUT: rdata = {16'h0, regs_settings.timeout};
      CSL_SYNC_REG_COUNT: rdata = {8'h0, count_fail, count_sec, count_bit};
      default: rdata = '0;
    endcase
  end

  // One request at a time, answered in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_host_win_done <= 1'b0;
    end else begin
      sync_host_win_done <= host_sync_win_valid;
    end
  end

  // Unlisted offsets and a write to the read-only count answer with an error
  always_comb begin
    case (host_sync_win_req.addr)
      CSL_SYNC_REG_BIT, CSL_SYNC_REG_SEC, CSL_SYNC_REG_TIMEOUT: refused = 1'b0;
      CSL_SYNC_REG_COUNT: refused = host_sync_win_req.write;
      default: refused = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (host_sync_win_valid) begin
      sync_host_win_rsp.error <= refused;
      sync_host_win_rsp.rdata <= host_sync_win_req.write || refused ? 32'h0 : rdata;
    end
  end

endmodule
