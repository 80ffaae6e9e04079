// AXI4-Lite slave protocol checks on csl_host
module csl_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  logic started;
  logic write_open;
  logic write_data_open;
  logic read_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // Accepted transactions still waiting for their response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open      <= 1'b0;
      write_data_open <= 1'b0;
      read_open       <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write_data_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_data_open <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet in the first cycle after reset
  a_quiet_after_reset :
  assert property (!started |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_rvalid_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Address and data of a write are taken together
  a_aw_w_together :
  assert property (s_axil_awready == s_axil_wready);
  a_ready_needs_valid :
  assert property (s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);

  // One transaction at a time
  a_one_at_a_time :
  assert property (!(s_axil_awready && s_axil_arready) &&
                   !((write_open || read_open) && (s_axil_awready || s_axil_arready)));
  a_bvalid_after_write :
  assert property (s_axil_bvalid |-> write_open && write_data_open);
  a_rvalid_after_read :
  assert property (s_axil_rvalid |-> read_open);
  a_write_first :
  assert property (s_axil_arready |-> !(s_axil_awvalid && s_axil_wvalid));

  // Only OKAY and SLVERR
  a_bresp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_rresp_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);
  a_rdata_zero_on_error :
  assert property (s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == '0);

endmodule

bind csl_host csl_axil_chk u_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp)
);
