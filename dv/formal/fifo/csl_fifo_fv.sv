// Order, count and head latency of csl_fifo with numbered entries
module csl_fifo_fv #(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic pop_ready
);

  localparam int unsigned WIDTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               push_ready;
  logic [WIDTH-1:0]   push_data;
  logic               pop_valid;
  logic [WIDTH-1:0]   pop_data;
  logic [COUNT_W-1:0] count;
  logic               full;

  csl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .full      (full)
  );

  // Entry numbers in and out
  logic             started = 1'b0;
  logic [WIDTH-1:0] pushed;
  logic [WIDTH-1:0] popped;
  logic [      1:0] head_wait;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  assign push_data = pushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
      head_wait <= '0;
    end else begin
      if (push_valid && push_ready) pushed <= pushed + 1'b1;
      if (pop_valid && pop_ready) popped <= popped + 1'b1;
      if (count != '0 && pop_ready && !pop_valid) begin
        head_wait <= head_wait + 2'd1;
      end else begin
        head_wait <= '0;
      end
    end
  end

  // Every entry leaves once, in push order
  always_comb begin
    if (rst_n) begin
      a_head_is_next : assert (!pop_valid || pop_data == popped);
      a_count : assert (WIDTH'(count) == pushed - popped);
      a_count_range : assert (count <= COUNT_W'(DEPTH));
      a_full : assert (full == (count == COUNT_W'(DEPTH)));
      a_ready : assert (push_ready == !full);
      a_head_wait : assert (head_wait <= 2'd2);
    end
  end

  // Induction helpers: every stored word holds its entry number
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  always_comb begin
    if (rst_n) begin
      assert (32'(count) == 32'(u_dut.head_count) + 32'(u_dut.read_pending) +
              32'(u_dut.ram_count));
      assert (u_dut.head_count <= 2'd2);
      assert (u_dut.head_count == '0 || u_dut.head_data[0] == popped);
      assert (u_dut.head_count != 2'd2 || u_dut.head_data[1] == popped + 1'b1);
      assert (!u_dut.read_pending || u_dut.ram_rdata == popped + WIDTH'(u_dut.head_count));
      assert (u_dut.write_addr == ADDR_W'((u_dut.read_addr + u_dut.ram_count) % DEPTH));
      assert (32'(u_dut.read_addr) < DEPTH && 32'(u_dut.write_addr) < DEPTH);
      assert (u_dut.ram_count <= COUNT_W'(DEPTH));
    end
  end

  for (genvar offset = 0; offset < DEPTH; offset++) begin : g_stored
    always_comb begin
      if (rst_n && offset < u_dut.ram_count) begin
        assert (u_dut.u_storage.u_rf.g_flops.mem[(u_dut.read_addr + offset) % DEPTH] ==
                popped + WIDTH'(u_dut.head_count) + WIDTH'(u_dut.read_pending) + WIDTH'(offset));
      end
    end
  end

endmodule
