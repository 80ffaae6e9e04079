// Dump accounting of the loop unit: every entry taken from the dump side
// goes to the host once, unchanged, before the next is taken
module csl_loop_fv
  import csl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sync_loop_valid,
    input csl_dump_t             sync_loop_dump,
    input csl_sync_info_t        sync_loop_info,
    input logic                  loop_sync_ready,
    input logic                  loop_host_valid,
    input csl_dump_t             loop_host_dump,
    input csl_loop_res_t         loop_host_res,
    input logic                  host_loop_ready,
    input logic           [ 3:0] state,
    input csl_dump_t             dump_q,
    input logic           [15:0] sync_flags,
    input logic                  out_of_reset
);

  // Values of the unit's loop_state_e
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateOut = 4'd9;

  logic idle;
  assign idle = state == StateIdle;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // The dump side holds its head until taken
  logic           offer_held;
  csl_dump_t      offer_dump;
  csl_sync_info_t offer_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= sync_loop_valid && !loop_sync_ready;
    end
  end

  always_ff @(posedge clk) begin
    offer_dump <= sync_loop_dump;
    offer_info <= sync_loop_info;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && offer_held) begin
      assume (sync_loop_valid && sync_loop_dump == offer_dump && sync_loop_info == offer_info);
    end
`ifdef CONSUMER_READY
    assume (host_loop_ready);
`endif
  end

  // The entry in the unit and its age
  logic             intake;
  logic             leave;
  logic             held;
  csl_dump_t        held_dump;
  logic      [15:0] held_flags;
  logic      [ 4:0] age;

  assign intake = sync_loop_valid && loop_sync_ready;
  assign leave  = loop_host_valid && host_loop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      age  <= '0;
    end else begin
      if (intake) begin
        held <= 1'b1;
      end else if (leave) begin
        held <= 1'b0;
      end
      age <= (held && !leave) ? age + 5'd1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (intake) begin
      held_dump <= sync_loop_dump;
      held_flags <= '0;
      held_flags[CSL_FLAG_BIT_SYNC] <= sync_loop_info.bit_sync;
      held_flags[CSL_FLAG_SEC_SYNC] <= sync_loop_info.sec_sync;
      held_flags[CSL_FLAG_SYNC_FAIL] <= sync_loop_info.sync_fail;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_one_at_a_time : assert (!intake || !held);
      a_leaves_held : assert (!loop_host_valid || held);
`ifndef CONSUMER_READY
      a_unchanged : assert (!loop_host_valid || loop_host_dump == held_dump);
      // The cut stand-ins give free flags, so a result may show more than
      // the taken sync flags but never fewer
      a_sync_flags :
      assert (!loop_host_valid || loop_host_res == '0 ||
                             (loop_host_res.flags & held_flags) == held_flags);
`endif
      a_busy_until_left : assert (held == !idle);
      // Induction helpers
      assert (state <= StateOut);
      assert (loop_host_valid == (state == StateOut));
      assert (out_of_reset || idle);
`ifndef CONSUMER_READY
      assert (idle || (dump_q == held_dump && sync_flags == held_flags));
`endif
`ifdef CONSUMER_READY
      a_leave_bound : assert (age <= 5'd15);
`endif
    end
  end

endmodule
