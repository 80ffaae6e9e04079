// Assertions on the interrupt output of the host
module csl_host_irq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] irq_regs_status,
    input logic [31:0] irq_regs_enable,
    input logic        irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Register view of the rule, ERROR (bit 8) included
  logic irq_expected;

  assign irq_expected = |(irq_regs_status & irq_regs_enable);

  // irq is registered, one cycle behind IRQ_STATUS and IRQ_ENABLE
  a_irq_one_cycle_behind :
  assert property (1'b1 |=> irq == $past(irq_expected));

endmodule

bind csl_host_irq csl_host_irq_chk u_host_irq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .irq_regs_status(irq_regs_status),
    .irq_regs_enable(irq_regs_enable),
    .irq            (irq)
);
