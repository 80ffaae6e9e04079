// Record accounting of the ring writer: every dump, pair and measurement is
// queued, issued or dropped exactly once, and WR_PTR steps over whole pairs
module csl_ring_writer_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        dump_arrive,
    input logic        dump_flagged,
    input logic        single_admit,
    input logic        single_drop,
    input logic        pair_admit,
    input logic        pair_drop,
    input logic        shape_pending,
    input logic        dump_push_valid,
    input logic        dump_push_ready,
    input logic        dump_push_shape,
    input logic        dump_pop_valid,
    input logic        dump_pop_ready,
    input logic        dump_pop_pair,
    input logic        dump_flush_drop,
    input logic        track_host_shape_valid,
    input logic        host_track_shape_pop,
    input logic        meas_take,
    input logic        meas_drop,
    input logic        track_host_meas_valid,
    input logic [ 1:0] writer_ring_issue,
    input logic        dump_ring_response,
    input logic        writer_ring_response_okay,
    input logic        dump_ring_error,
    input logic        dump_pointer_reset,
    input logic [16:0] dump_wr_ptr,
    input logic [16:0] dump_ptr_mask,
    input logic [ 3:0] dump_outstanding,
    input logic        dump_pair_half,
    input logic        dump_ring_flush,
    input logic [ 2:0] dump_burst_head,
    input logic [ 2:0] dump_burst_tail,
    input logic [ 7:0] dump_burst_pair,
    input logic [ 3:0] meas_outstanding,
    input logic [ 3:0] writer_outstanding,
    input logic        writer_response_valid,
    input logic        writer_head_ring,
    input logic [ 7:0] writer_response_ring,
    input logic [ 2:0] writer_response_head,
    input logic [ 2:0] writer_response_tail,
    input logic        m_axi_bvalid,
    input logic [ 4:0] dump_size_log2,
    input logic        dump_enable,
    input logic        dump_quiesce,
    input logic        dump_shape_lost,
    input logic        dump_pair_owed
);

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

  // The pair admitted in the last cycle
  logic pair_admitted;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_admitted <= 1'b0;
    else pair_admitted <= pair_admit;
  end

  // Each dump ring burst keeps whether it carried a pair's dump until its
  // response. A move by 2 must follow the OKAY of the pair's shape.
  logic [7:0] burst_pair;
  logic [2:0] burst_head;
  logic [2:0] burst_tail;
  logic       response_pair;
  logic       after_pair_okay;
  logic       move_expected;
  logic       move_by_two;
  logic       pointer_reset;
  logic [16:0] wr_ptr_last;
  logic [16:0] wr_step;

  assign response_pair = burst_pair[burst_head];
  assign wr_step = (dump_wr_ptr - wr_ptr_last) & dump_ptr_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      after_pair_okay <= 1'b0;
      move_expected <= 1'b0;
      move_by_two <= 1'b0;
      pointer_reset <= 1'b0;
      wr_ptr_last <= '0;
    end else begin
      if (writer_ring_issue[0]) burst_tail <= burst_tail + 3'd1;
      if (dump_ring_response) begin
        burst_head <= burst_head + 3'd1;
        after_pair_okay <= response_pair && writer_ring_response_okay && !dump_ring_error;
      end
      if (dump_pointer_reset) after_pair_okay <= 1'b0;
      move_expected <= dump_ring_response && writer_ring_response_okay && !dump_ring_error &&
          !response_pair;
      move_by_two <= after_pair_okay;
      pointer_reset <= dump_pointer_reset;
      wr_ptr_last <= dump_wr_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_ring_issue[0]) burst_pair[burst_tail] <= dump_pop_pair;
  end

  // Bursts of each ring between the writer's load and the ring's response
  logic [4:0] window;
  logic [4:0] dump_in_window;
  logic [4:0] meas_in_window;

  assign window = 5'(writer_outstanding) - 5'(writer_response_valid);

  always_comb begin
    dump_in_window = '0;
    meas_in_window = '0;
    for (int index = 0; index < 8; index++) begin
      if (5'(index) < window) begin
        if (writer_response_ring[3'(writer_response_head+3'(index))]) begin
          meas_in_window = meas_in_window + 5'd1;
        end else begin
          dump_in_window = dump_in_window + 5'd1;
        end
      end
    end
  end

  // The slave answers only bursts that were loaded. The dump ring keeps one
  // size in the register range, which the registers allow to change only
  // while the ring is disabled.
  logic [4:0] size_first;
  logic       size_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_taken <= 1'b0;
    end else begin
      size_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!size_taken) size_first <= dump_size_log2;
  end

  always_comb begin
    if (rst_n) assume (!m_axi_bvalid || window != '0);
    assume (dump_size_log2 >= 5'd6 && dump_size_log2 <= 5'd16);
    if (size_taken) assume (dump_size_log2 == size_first);
  end

  always_comb begin
    if (rst_n) begin
      a_dump_queued_or_dropped : assert (!dump_arrive ||
          (32'(single_admit) + 32'(single_drop) + 32'(pair_admit) + 32'(pair_drop) == 32'd1));
      a_dump_pair_flag : assert (!dump_arrive || dump_flagged == (pair_admit || pair_drop));
      a_dump_admit_pushes : assert (!(single_admit || pair_admit) ||
                                    (dump_push_valid && dump_push_ready && !dump_push_shape));
      a_dump_drop_on_arrival : assert (!(single_drop || pair_drop) || dump_arrive);
      a_shape_follows_dump : assert (pair_admitted == shape_pending);
      a_shape_push : assert (!shape_pending ||
                             (dump_push_valid && dump_push_ready && dump_push_shape &&
                              !dump_arrive));
      a_shape_push_only_for_pair : assert (!(dump_push_valid && dump_push_shape) || shape_pending);
      a_shape_pop_flagged : assert (host_track_shape_pop ==
                                    (dump_flagged && track_host_shape_valid));
      a_dump_pop_once : assert (dump_pop_ready == (writer_ring_issue[0] || dump_flush_drop) &&
                                !(writer_ring_issue[0] && dump_flush_drop));
      a_dump_issue_has_record : assert (!writer_ring_issue[0] || dump_pop_valid);
      a_meas_once : assert (!meas_take ||
                            (track_host_meas_valid && (writer_ring_issue[1] != meas_drop)));

      // WR_PTR moves only past a single record or a whole pair
      a_wr_ptr_moves : assert (pointer_reset || ((wr_step != '0) == move_expected));
      a_wr_ptr_pair_step : assert (pointer_reset || !move_expected ||
                                   wr_step == (move_by_two ? 17'd2 : 17'd1));

      // Induction helpers
      if (size_taken) assert (dump_ptr_mask == (17'd2 << size_first) - 17'd1);
      assert (3'(burst_tail - burst_head) == 3'(dump_outstanding));
      assert (writer_outstanding <= 4'd8);
      assert (5'(dump_outstanding) + 5'(meas_outstanding) == 5'(writer_outstanding));
      assert (writer_outstanding >= 4'(writer_response_valid));
      assert (3'(writer_response_tail - writer_response_head) == 3'(window));
      assert (5'(dump_outstanding) ==
              dump_in_window + 5'(writer_response_valid && !writer_head_ring));
      assert (5'(meas_outstanding) ==
              meas_in_window + 5'(writer_response_valid && writer_head_ring));
      assert (burst_head == dump_burst_head);
      assert (burst_tail == dump_burst_tail);
      for (int index = 0; index < 8; index++) begin
        if (3'(3'(index) - burst_head) < 3'(dump_outstanding) || dump_outstanding == 4'd8) begin
          assert (burst_pair[index] == dump_burst_pair[index]);
        end
      end
      assert (!(dump_ring_error && dump_pair_half));
      assert (dump_enable || dump_quiesce || dump_outstanding == '0);
      assert (!dump_shape_lost || dump_ring_flush && dump_outstanding != '0 && !dump_pair_owed);
      assert (after_pair_okay == dump_pair_half ||
              !dump_pair_half && dump_outstanding == '0 && dump_ring_flush && !dump_ring_error);
    end
  end

endmodule
