// Sequence numbers of the ring writer's records, followed through the
// record FIFO to the bus
module csl_ring_seq_fv #(
    parameter int unsigned DEPTH = 192
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dump_arrive,
    input logic                             dump_flagged,
    input logic                             pair_admit,
    input logic                             dump_push_valid,
    input logic                             dump_push_ready,
    input logic                             dump_push_shape,
    input logic [               31:0]       dump_push_seq,
    input logic                             dump_pop_valid,
    input logic                             dump_pop_ready,
    input logic [               31:0]       dump_pop_seq,
    input logic                             meas_take,
    input logic                             track_host_meas_valid,
    input logic [                1:0]       writer_ring_issue,
    input logic [               31:0]       dump_record_seq,
    input logic [               31:0]       meas_record_seq,
    input logic [                1:0][31:0] ring_regs_seq,
    input logic                             dump_fresh_start,
    input logic                             meas_fresh_start,
    input logic [$clog2(DEPTH+1)-1:0]       fifo_count,
    input logic [                1:0]       fifo_head_count,
    input logic                             fifo_read_pending,
    input logic [  $clog2(DEPTH)-1:0]       fifo_read_addr,
    input logic [               31:0]       fifo_head_seq_0,
    input logic [               31:0]       fifo_head_seq_1,
    input logic [               31:0]       fifo_rdata_seq,
    input logic [          DEPTH-1:0][31:0] fifo_mem_seq
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // The tracking path holds a measurement until it is taken
  logic meas_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meas_held <= 1'b0;
    else meas_held <= track_host_meas_valid && !meas_take;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && meas_held) assume (track_host_meas_valid);
  end

  // Numbers taken since the ring last started afresh, two for a pair, and
  // the number of the shape record that follows an admitted pair's dump
  logic [31:0] dump_numbered;
  logic [31:0] shape_expected;
  logic [31:0] push_expected;

  assign push_expected = dump_push_shape ? shape_expected : dump_numbered;

  always_ff @(posedge clk) begin
    if (pair_admit) shape_expected <= dump_numbered + 32'd1;
  end

  logic [31:0] meas_numbered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_numbered <= '0;
      meas_numbered <= '0;
    end else begin
      if (dump_fresh_start) dump_numbered <= '0;
      else if (dump_arrive) dump_numbered <= dump_numbered + (dump_flagged ? 32'd2 : 32'd1);
      if (meas_fresh_start) meas_numbered <= '0;
      else if (meas_take) meas_numbered <= meas_numbered + 32'd1;
    end
  end

  // Watched record
  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] queued;
  logic               watch_pick;
  logic               watching;
  logic [       31:0] watch_seq;
  logic [COUNT_W-1:0] watch_ahead;
  logic               watch_leaves;

  assign push_fire = dump_push_valid && dump_push_ready;
  assign pop_fire = dump_pop_valid && dump_pop_ready;
  assign watch_leaves = watching && pop_fire && watch_ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_seq <= '0;
      watch_ahead <= '0;
    end else if (!watching) begin
      if (push_fire && watch_pick) begin
        watching <= 1'b1;
        watch_seq <= push_expected;
        watch_ahead <= queued - COUNT_W'(pop_fire);
      end
    end else if (pop_fire) begin
      if (watch_ahead == '0) watching <= 1'b0;
      else watch_ahead <= watch_ahead - COUNT_W'(1);
    end
  end

  // Where the watched record sits: head buffer, read in flight or RAM
  logic [31:0] watch_ram_offset;
  logic [31:0] watch_ram_addr;

  assign watch_ram_offset = 32'(watch_ahead) - 32'(fifo_head_count) - 32'(fifo_read_pending);
  assign watch_ram_addr   = (32'(fifo_read_addr) + watch_ram_offset) % DEPTH;

  always_comb begin
    if (rst_n) begin
      a_seq_dump_register : assert (ring_regs_seq[0] == dump_numbered);
      a_seq_meas_register : assert (ring_regs_seq[1] == meas_numbered);
      a_seq_dump_arrival : assert (!(dump_push_valid && dump_push_ready) ||
                                   dump_push_seq == push_expected);
      a_seq_dump_leaves : assert (!watch_leaves || dump_pop_seq == watch_seq);
      a_seq_dump_record :
      assert (!(watch_leaves && writer_ring_issue[0]) || dump_record_seq == watch_seq);
      a_seq_meas_record : assert (!writer_ring_issue[1] || meas_record_seq == meas_numbered);

      // Induction helpers
      assert (queued == fifo_count);
      assert (!watching || watch_ahead < queued);
      if (watching) begin
        if (32'(watch_ahead) < 32'(fifo_head_count)) begin
          assert ((watch_ahead == '0 ? fifo_head_seq_0 : fifo_head_seq_1) == watch_seq);
        end else if (fifo_read_pending && 32'(watch_ahead) == 32'(fifo_head_count)) begin
          assert (fifo_rdata_seq == watch_seq);
        end else begin
          assert (fifo_mem_seq[watch_ram_addr] == watch_seq);
        end
      end
    end
  end

endmodule
