// Synthesized csl_baseband from unknown values: control outputs must be known after reset
module csl_gate_xcheck;
  import csl_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic                       fe_valid = 1'b0;
  logic [CSL_FE_W-1:0]        fe_i = '0;
  logic [CSL_FE_W-1:0]        fe_q = '0;
  logic                       s_axil_awvalid = 1'b0;
  logic                       s_axil_awready;
  logic [CSL_AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0]                 s_axil_awprot = '0;
  logic                       s_axil_wvalid = 1'b0;
  logic                       s_axil_wready;
  logic [CSL_AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [3:0]                 s_axil_wstrb = '0;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready = 1'b1;
  logic [1:0]                 s_axil_bresp;
  logic                       s_axil_arvalid = 1'b0;
  logic                       s_axil_arready;
  logic [CSL_AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0]                 s_axil_arprot = '0;
  logic                       s_axil_rvalid;
  logic                       s_axil_rready = 1'b1;
  logic [CSL_AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0]                 s_axil_rresp;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready = 1'b1;
  logic [CSL_AXI_ADDR_W-1:0]  m_axi_awaddr;
  logic [7:0]                 m_axi_awlen;
  logic [2:0]                 m_axi_awsize;
  logic [1:0]                 m_axi_awburst;
  logic [3:0]                 m_axi_awcache;
  logic [2:0]                 m_axi_awprot;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready = 1'b1;
  logic [CSL_AXI_DATA_W-1:0]  m_axi_wdata;
  logic [7:0]                 m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_bvalid = 1'b0;
  logic                       m_axi_bready;
  logic [1:0]                 m_axi_bresp = '0;
  logic                       irq;
  logic                       pps_out;

  csl_baseband u_dut (.*);

  always #1302 clk = ~clk;

  // Control outputs
  logic [10:0] control;
  assign control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                    m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready, irq, pps_out};
  localparam string ControlNames[11] = '{"s_axil_awready", "s_axil_wready", "s_axil_bvalid",
      "s_axil_arready", "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_wlast",
      "m_axi_bready", "irq", "pps_out"};

  int unknown_in_reset[11];
  int unknown_after_reset[11];
  int failures = 0;

  task automatic read_register(input logic [CSL_AXIL_ADDR_W-1:0] address,
                               input logic [CSL_AXIL_DATA_W-1:0] expected);
    int wait_cycles = 0;
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (s_axil_arready !== 1'b1 && wait_cycles < 100);
    #1 s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && wait_cycles < 100) begin
      @(posedge clk);
      wait_cycles++;
    end
    #1;
    $display("xcheck read 0x%04h gives 0x%08h after %0d cycles, expected 0x%08h", address,
             s_axil_rdata, wait_cycles, expected);
    if (s_axil_rdata !== expected) failures++;
    @(posedge clk);
  endtask

  // Sample on the falling edge, through reset and after its release
  initial begin
    for (int cycle = 0; cycle < ResetCycles + CheckCycles; cycle++) begin
      if (cycle == ResetCycles) rst_n = 1'b1;
      @(negedge clk);
      for (int index = 0; index < 11; index++) begin
        if (!$isunknown(control[10-index])) continue;
        if (cycle < ResetCycles) unknown_in_reset[index]++;
        else unknown_after_reset[index]++;
      end
    end

    for (int index = 0; index < 11; index++) begin
      $display("xcheck %s unknown in %0d of %0d reset cycles and %0d of %0d cycles after",
               ControlNames[index], unknown_in_reset[index], ResetCycles,
               unknown_after_reset[index], CheckCycles);
      if (unknown_in_reset[index] != 0 || unknown_after_reset[index] != 0) failures++;
    end
    $display("xcheck data outputs unknown at the end: rdata %0d bits, awaddr %0d bits, wdata %0d bits",
             $countbits(s_axil_rdata, 1'bx, 1'bz), $countbits(m_axi_awaddr, 1'bx, 1'bz),
             $countbits(m_axi_wdata, 1'bx, 1'bz));

    // Read back ID and VERSION, which shows that the netlist runs at all
    read_register(16'h0000, 32'h4353_4C42);
    read_register(16'h0004, 32'h0001_0100);

    if (failures != 0) $error("xcheck: %0d control outputs unknown", failures);
    else $display("xcheck: every control output known from the first reset cycle on");
    $finish;
  end
endmodule
