// Synchronous FIFO on register-file storage with a two-entry head buffer.
// Words go straight to the head buffer while the RAM is empty, otherwise
// through the RAM, whose one-cycle read is issued early enough that the
// head buffer never runs dry under a steady push and pop per cycle.
// pop_data, pop_valid, push_ready and full come from flops. DEPTH must be 2
// or more.
module csl_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count,
    output logic                       full
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic               push_fire;
  logic               pop_fire;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;
  logic               read_pending;
  logic [ ADDR_W-1:0] write_addr;
  logic [ ADDR_W-1:0] read_addr;
  logic [COUNT_W-1:0] ram_count;
  logic [COUNT_W-1:0] count_next;
  logic [  WIDTH-1:0] ram_rdata;
  logic [        1:0] head_count;
  logic [        2:0] head_load;
  logic [        1:0] head_slot;
  logic               arrive;
  logic [  WIDTH-1:0] arrive_data;
  logic [  WIDTH-1:0] head_data    [2];

  // Handshakes
  assign push_ready = !full;
  assign push_fire = push_valid && push_ready;
  assign pop_valid = head_count != 2'd0;
  assign pop_data = head_data[0];
  assign pop_fire = pop_valid && pop_ready;

  // Route of a pushed word
  assign bypass = push_fire && ram_count == '0 && !read_pending && (head_count != 2'd2 || pop_fire);
  assign ram_write = push_fire && !bypass;

  // A read lands next cycle, so it needs a free head slot after this
  // cycle's pop and the read already in flight. This puts pop_ready on the
  // path to the RAM read enable. A third head entry would take it off that
  // path if timing needs it.
  assign head_load = 3'(head_count) + 3'(read_pending);
  assign ram_read = ram_count != '0 && head_load - 3'(pop_fire) <= 3'd1;

  // Arrival into the head buffer
  assign arrive = read_pending || bypass;
  assign arrive_data = read_pending ? ram_rdata : push_data;
  assign head_slot = head_count - 2'(pop_fire);

  // Storage
  csl_rf_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(write_addr),
      .wdata     (push_data),
      .read      (ram_read),
      .read_addr (read_addr),
      .rdata     (ram_rdata)
  );

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= '0;
    end else if (ram_write) begin
      write_addr <= write_addr == LAST_ADDR ? '0 : write_addr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr <= '0;
    end else if (ram_read) begin
      read_addr <= read_addr == LAST_ADDR ? '0 : read_addr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count <= '0;
    end else if (ram_write != ram_read) begin
      ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
    end
  end

  always_comb begin
    count_next = count;
    if (push_fire && !pop_fire) count_next = count + 1'b1;
    if (pop_fire && !push_fire) count_next = count - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      full  <= 1'b0;
    end else if (push_fire != pop_fire) begin
      count <= count_next;
      full  <= count_next == COUNT_W'(DEPTH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= ram_read;
    end
  end

  // Head buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count <= '0;
    end else if (arrive != pop_fire) begin
      head_count <= arrive ? head_count + 1'b1 : head_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && head_slot == 2'd0) begin
      head_data[0] <= arrive_data;
    end else if (pop_fire) begin
      head_data[0] <= head_data[1];
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && head_slot == 2'd1) begin
      head_data[1] <= arrive_data;
    end
  end

endmodule
