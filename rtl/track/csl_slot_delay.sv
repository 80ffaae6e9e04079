// Slot delay line that pads the pipeline to its fixed latency
module csl_slot_delay
  import csl_pkg::*;
#(
    parameter int unsigned DEPTH = 1
) (
    input  logic      clk,
    input  logic      rst_n,
    input  csl_slot_t slot_in,
    output csl_slot_t slot_out
);

  csl_slot_t       slot[DEPTH];
  logic      [1:0] live[DEPTH];

  // Valid and active are control, the rest is data without reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DEPTH; stage++) begin
        live[stage] <= '0;
      end
    end else begin
      live[0] <= {slot_in.valid, slot_in.active};
      for (int stage = 1; stage < DEPTH; stage++) begin
        live[stage] <= live[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot[0] <= slot_in;
    for (int stage = 1; stage < DEPTH; stage++) begin
      slot[stage] <= slot[stage-1];
    end
  end

  always_comb begin
    slot_out = slot[DEPTH-1];
    {slot_out.valid, slot_out.active} = live[DEPTH-1];
  end

endmodule
