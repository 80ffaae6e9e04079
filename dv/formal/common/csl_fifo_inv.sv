// Invariants of csl_fifo's own state, bound into every FIFO of a proof so
// that induction starts from reachable states
module csl_fifo_inv #(
    parameter int unsigned DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       full,
    input logic [$clog2(DEPTH+1)-1:0] ram_count,
    input logic [  $clog2(DEPTH)-1:0] read_addr,
    input logic [  $clog2(DEPTH)-1:0] write_addr,
    input logic [                1:0] head_count,
    input logic                       read_pending
);

  always_comb begin
    if (rst_n) begin
      assert (32'(count) == 32'(head_count) + 32'(read_pending) + 32'(ram_count));
      assert (32'(count) <= DEPTH);
      assert (full == (32'(count) == DEPTH));
      assert (head_count <= 2'd2);
      assert (!read_pending || head_count != 2'd2);
      assert (32'(read_addr) < DEPTH && 32'(write_addr) < DEPTH);
      assert (32'(write_addr) == (32'(read_addr) + 32'(ram_count)) % DEPTH);
      assert (ram_count == '0 || head_count + 2'(read_pending) == 2'd2 ||
              (head_count + 2'(read_pending) == 2'd1));
    end
  end

endmodule

bind csl_fifo csl_fifo_inv #(
    .DEPTH(DEPTH)
) u_fifo_inv (
    .clk         (clk),
    .rst_n       (rst_n),
    .count       (count),
    .full        (full),
    .ram_count   (ram_count),
    .read_addr   (read_addr),
    .write_addr  (write_addr),
    .head_count  (head_count),
    .read_pending(read_pending)
);
