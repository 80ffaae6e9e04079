// State and pointers of one ring.
// The ring is open while enabled with no bus error and no quiesce. An open
// ring issues records while the issue pointer is less than a ring size ahead
// of the software read pointer, and the write pointer follows the OKAY
// responses in order. A bus error stops issue until ENABLE is written again
// and every outstanding response is back, then issue restarts from WR_PTR.
// A dump with its shape record is a pair: its dump burst needs room for both,
// and the write pointer steps over the pair only on the shape's OKAY.
module csl_ring_ctrl
  import csl_pkg::*;
#(
    parameter bit HasInterrupts = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Configuration
    input  logic [CSL_AXI_ADDR_W-1:12] regs_ring_base,
    input  logic [                4:0] regs_ring_size_log2,
    input  logic [ CSL_RING_PTR_W-1:0] regs_ring_watermark,
    input  logic [               23:0] regs_ring_timeout,
    input  logic                       regs_ring_ctrl_write_s2,
    input  logic                       regs_ring_rd_ptr_write_s2,
    input  logic [ CSL_RING_PTR_W-1:0] regs_ring_wdata_s2,
    input  logic                       front_ring_block_pulse,
    // Records
    input  logic [                1:0] ring_seq_step,
    input  logic                       ring_queue_empty,
    input  logic                       ring_head_pair,
    input  logic                       ring_shape_flush,
    input  logic [                1:0] ring_drop_step,
    input  logic                       writer_ring_issue,
    input  logic                       writer_ring_response,
    input  logic                       writer_ring_response_okay,
    output logic                       ring_open,
    output logic                       ring_issue_allowed,
    output logic                       ring_flush,
    output logic [ CSL_AXI_ADDR_W-1:0] ring_issue_addr,
    output logic [      CSL_SEQ_W-1:0] ring_seq,
    // Status
    output logic                       ring_regs_enable,
    output logic                       ring_regs_busy,
    output logic                       ring_regs_error,
    output logic [ CSL_RING_PTR_W-1:0] ring_regs_rd_ptr,
    output logic [ CSL_RING_PTR_W-1:0] ring_regs_wr_ptr,
    output logic [               31:0] ring_regs_drop_count,
    output logic [ CSL_AXI_ADDR_W-1:0] ring_regs_err_addr,
    output logic                       ring_irq_watermark,
    output logic                       ring_irq_timeout,
    output logic                       ring_irq_axi,
    output logic                       ring_irq_drop
);

  localparam int unsigned SlotShift = 6;
  localparam int unsigned TimeoutW = 24;
  localparam int unsigned OutstandingPtrW = $clog2(CSL_AXI_MAX_OUTSTANDING);

  logic                               enable;
  logic                               quiesce;
  logic                               error;
  logic                               error_clear_pending;
  logic [         CSL_RING_PTR_W-1:0] issue_ptr;
  logic [         CSL_RING_PTR_W-1:0] wr_ptr;
  logic [         CSL_RING_PTR_W-1:0] rd_ptr;
  logic [              CSL_SEQ_W-1:0] seq;
  logic [                       31:0] drop_count;
  logic [         CSL_AXI_ADDR_W-1:0] err_addr;
  logic [  CSL_AXI_OUTSTANDING_W-1:0] outstanding;
  logic [         CSL_RING_PTR_W-1:0] ptr_mask;
  logic [         CSL_RING_PTR_W-1:0] slot_mask;
  logic [         CSL_RING_PTR_W-1:0] ring_size;
  logic [         CSL_RING_PTR_W-1:0] issue_ptr_next;
  logic [         CSL_RING_PTR_W-1:0] wr_ptr_next;
  logic [         CSL_RING_PTR_W-1:0] rd_ptr_next;
  logic                               room;
  logic                               issue_step;
  logic [         CSL_RING_PTR_W-1:0] issue_ptr_held;
  logic                               room_held;
  logic                               room_after_issue;
  logic                               room_held_q;
  logic                               room_after_issue_q;
  logic                               issue_step_q;
  logic [         CSL_RING_PTR_W-1:0] unread;
  logic                               fresh_start;
  logic                               quiesce_end;
  logic                               error_clear;
  logic                               response_move;
  logic                               response_fail;
  logic                               wr_moved;
  logic                               rd_moved;
  logic [               TimeoutW-1:0] sweep_count;
  logic                               timeout_raised;
  logic                               timeout_reached;
  logic                               timeout_overdue;
  logic                               room_pair;
  logic                               room_pair_held;
  logic                               room_pair_after_issue;
  logic                               room_pair_held_q;
  logic                               room_pair_after_issue_q;
  logic [CSL_AXI_MAX_OUTSTANDING-1:0] burst_pair;
  logic [        OutstandingPtrW-1:0] burst_head;
  logic [        OutstandingPtrW-1:0] burst_tail;
  logic                               response_pair_dump;
  logic                               pair_owed;
  logic                               pair_half;
  logic                               shape_lost;
  logic                               owed_flush;
  logic                               owed_dump_back;
  logic                               pair_dump_lost;
  logic                               pair_reset;
  logic [         CSL_RING_PTR_W-1:0] fail_ptr;
  logic [ CSL_AXI_ADDR_W-1:SlotShift] fail_addr;

  // Ring geometry
  // SIZE_LOG2 changes only while the ring is disabled, so the masks are
  // registered to keep the shift out of the address adder path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size <= CSL_RING_PTR_W'(1) << CSL_RING_SIZE_LOG2_MIN;
      slot_mask <= (CSL_RING_PTR_W'(1) << CSL_RING_SIZE_LOG2_MIN) - CSL_RING_PTR_W'(1);
      ptr_mask  <= (CSL_RING_PTR_W'(2) << CSL_RING_SIZE_LOG2_MIN) - CSL_RING_PTR_W'(1);
    end else begin
      ring_size <= CSL_RING_PTR_W'(1) << regs_ring_size_log2;
      slot_mask <= (CSL_RING_PTR_W'(1) << regs_ring_size_log2) - CSL_RING_PTR_W'(1);
      ptr_mask  <= (CSL_RING_PTR_W'(2) << regs_ring_size_log2) - CSL_RING_PTR_W'(1);
    end
  end

  assign unread = (wr_ptr - rd_ptr) & ptr_mask;

  // Addresses of the next issue and of the failed record
  assign ring_issue_addr = {
    {regs_ring_base, 6'd0} + (CSL_AXI_ADDR_W - SlotShift)'(issue_ptr & slot_mask), 6'd0
  };
  assign fail_ptr = wr_ptr + CSL_RING_PTR_W'(pair_half);
  assign fail_addr = {regs_ring_base, 6'd0} + (CSL_AXI_ADDR_W - SlotShift)'(fail_ptr & slot_mask);

  // Mode changes
  assign fresh_start = regs_ring_ctrl_write_s2 && regs_ring_wdata_s2[0] && !enable && !quiesce ||
      quiesce_end && enable;
  assign quiesce_end = quiesce && (outstanding == '0) && ring_queue_empty;
  assign error_clear = error && error_clear_pending && (outstanding == '0) && ring_queue_empty &&
      !quiesce;
  assign response_move = writer_ring_response && writer_ring_response_okay && !error;
  assign response_fail = writer_ring_response && !writer_ring_response_okay && !error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= 1'b0;
      quiesce <= 1'b0;
      error <= 1'b0;
      error_clear_pending <= 1'b0;
    end else begin
      if (regs_ring_ctrl_write_s2) begin
        enable <= regs_ring_wdata_s2[0];
        if (!regs_ring_wdata_s2[0] && enable) begin
          quiesce <= 1'b1;
        end
        error_clear_pending <= regs_ring_wdata_s2[0] && enable && error;
      end
      if (quiesce_end) begin
        quiesce <= 1'b0;
      end
      if (response_fail) begin
        error <= 1'b1;
      end else if (fresh_start || error_clear) begin
        error <= 1'b0;
      end
      if (error_clear) begin
        error_clear_pending <= 1'b0;
      end
    end
  end

  // Pointers
  always_comb begin
    issue_ptr_next = issue_ptr;
    wr_ptr_next = wr_ptr;
    rd_ptr_next = rd_ptr;
    if (fresh_start || quiesce_end) begin
      issue_ptr_next = '0;
      wr_ptr_next = '0;
      rd_ptr_next = '0;
    end else begin
      if (error_clear) begin
        issue_ptr_next = wr_ptr;
      end else if (writer_ring_issue) begin
        issue_ptr_next = (issue_ptr + CSL_RING_PTR_W'(1)) & ptr_mask;
      end
      if (response_move && !response_pair_dump) begin
        wr_ptr_next = (wr_ptr + (pair_half ? CSL_RING_PTR_W'(2) : CSL_RING_PTR_W'(1))) & ptr_mask;
      end
      if (regs_ring_rd_ptr_write_s2) begin
        rd_ptr_next = regs_ring_wdata_s2;
      end
    end
  end

  // Room is judged on the next pointers. Both outcomes of an issue are
  // registered and the registered issue picks one in the next cycle, so the
  // issue, which arrives late, never reaches the subtracts. Synthesis would
  // otherwise share one subtract behind the issue's mux.
  assign issue_step = writer_ring_issue && !(fresh_start || quiesce_end) && !error_clear;
  assign issue_ptr_held = (fresh_start || quiesce_end) ? '0 : error_clear ? wr_ptr : issue_ptr;
  assign room_held = ((issue_ptr_held - rd_ptr_next) & ptr_mask) < ring_size;
  assign room_after_issue = ((issue_ptr + CSL_RING_PTR_W'(1) - rd_ptr_next) & ptr_mask) < ring_size;
  assign room_pair_held =
      ((issue_ptr_held + CSL_RING_PTR_W'(1) - rd_ptr_next) & ptr_mask) < ring_size;
  assign room_pair_after_issue =
      ((issue_ptr + CSL_RING_PTR_W'(2) - rd_ptr_next) & ptr_mask) < ring_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr <= '0;
      wr_ptr <= '0;
      rd_ptr <= '0;
      room_held_q <= 1'b1;
      room_after_issue_q <= 1'b1;
      room_pair_held_q <= 1'b1;
      room_pair_after_issue_q <= 1'b1;
      issue_step_q <= 1'b0;
    end else begin
      issue_ptr <= issue_ptr_next;
      wr_ptr <= wr_ptr_next;
      rd_ptr <= rd_ptr_next;
      room_held_q <= room_held;
      room_after_issue_q <= room_after_issue;
      room_pair_held_q <= room_pair_held;
      room_pair_after_issue_q <= room_pair_after_issue;
      issue_step_q <= issue_step;
    end
  end

  assign room = issue_step_q ? room_after_issue_q : room_held_q;
  assign room_pair = issue_step_q ? room_pair_after_issue_q : room_pair_held_q;

  // Pair tracking
  // Each burst keeps a flag for a pair's dump until its response. A dump
  // OKAY sets pair_half, and the next response of the ring is then its shape.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      burst_pair <= '0;
    end else begin
      if (writer_ring_issue) begin
        burst_tail <= burst_tail + OutstandingPtrW'(1);
        burst_pair[burst_tail] <= ring_head_pair;
      end
      if (writer_ring_response) begin
        burst_head <= burst_head + OutstandingPtrW'(1);
      end
    end
  end


  assign response_pair_dump = writer_ring_response && burst_pair[burst_head];

  // A shape flushed after its dump was issued breaks the pair. Nothing issues
  // after it until the ring restarts, so its dump is the last burst out, and
  // the dump counts as dropped once its response is known to be OKAY.
  assign owed_flush = ring_shape_flush && pair_owed;
  assign owed_dump_back = writer_ring_response && (outstanding == CSL_AXI_OUTSTANDING_W'(1));
  assign pair_reset = fresh_start || quiesce_end || error_clear;
  assign pair_dump_lost =
      response_fail && pair_half ||
      response_move && response_pair_dump && shape_lost && owed_dump_back ||
      owed_flush && (outstanding == '0) && pair_half ||
      owed_flush && owed_dump_back && response_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_owed  <= 1'b0;
      pair_half  <= 1'b0;
      shape_lost <= 1'b0;
    end else if (pair_reset) begin
      pair_owed  <= 1'b0;
      pair_half  <= 1'b0;
      shape_lost <= 1'b0;
    end else begin
      if (writer_ring_issue) begin
        pair_owed <= ring_head_pair;
      end else if (ring_shape_flush) begin
        pair_owed <= 1'b0;
      end
      if (writer_ring_response) begin
        pair_half <= response_move && response_pair_dump && !(shape_lost && owed_dump_back) &&
            !(owed_flush && owed_dump_back);
      end else if (owed_flush && (outstanding == '0)) begin
        pair_half <= 1'b0;
      end
      if (owed_flush && (outstanding != '0) && !owed_dump_back) begin
        shape_lost <= 1'b1;
      end else if (owed_dump_back) begin
        shape_lost <= 1'b0;
      end
    end
  end

  // Outstanding bursts of this ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (writer_ring_issue != writer_ring_response) begin
      outstanding <= writer_ring_issue ? outstanding + CSL_AXI_OUTSTANDING_W'(1) :
          outstanding - CSL_AXI_OUTSTANDING_W'(1);
    end
  end

  // Sequence numbers and drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq <= '0;
    end else if (fresh_start) begin
      seq <= '0;
    end else begin
      seq <= seq + CSL_SEQ_W'(ring_seq_step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else begin
      drop_count <= drop_count + 32'(ring_drop_step) +
          32'(writer_ring_response && (error || !writer_ring_response_okay)) +
          32'(pair_dump_lost);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_addr <= '0;
    end else if (response_fail) begin
      err_addr <= {fail_addr, 6'd0};
    end
  end

  // Watermark, judged with the pointers of the cycle after the move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_moved <= 1'b0;
      rd_moved <= 1'b0;
    end else begin
      wr_moved <= response_move && !response_pair_dump;
      rd_moved <= regs_ring_rd_ptr_write_s2 && (regs_ring_wdata_s2[CSL_RING_PTR_W-1:0] != rd_ptr);
    end
  end

  // Sweeps with unread records and no pointer movement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count <= '0;
      timeout_raised <= 1'b0;
    end else if (wr_moved || rd_moved || unread == '0) begin
      sweep_count <= '0;
      timeout_raised <= 1'b0;
    end else begin
      if (front_ring_block_pulse && sweep_count != '1) begin
        sweep_count <= sweep_count + TimeoutW'(1);
      end
      if (ring_irq_timeout) begin
        timeout_raised <= 1'b1;
      end
    end
  end

  // A TIMEOUT write can leave the count at or past the setting, where the
  // equality never comes. Such a run times out at its next sweep, once.
  assign timeout_reached = sweep_count + TimeoutW'(1) == regs_ring_timeout;
  assign timeout_overdue = sweep_count >= regs_ring_timeout && !timeout_raised;

  if (HasInterrupts) begin : gen_interrupts
    assign ring_irq_watermark = wr_moved && (regs_ring_watermark != '0) &&
        (unread >= regs_ring_watermark);
    assign ring_irq_timeout = front_ring_block_pulse && !wr_moved && !rd_moved &&
        (unread != '0) && (regs_ring_timeout != '0) && (timeout_reached || timeout_overdue);
  end else begin : gen_no_interrupts
    logic unused_interrupt_inputs;
    assign unused_interrupt_inputs = ^{regs_ring_watermark, front_ring_block_pulse,
                                       timeout_reached, timeout_overdue};
    assign ring_irq_watermark = 1'b0;
    assign ring_irq_timeout = 1'b0;
  end

  // Outputs
  // A failing response closes the ring in its own cycle, so no AW is loaded behind it
  assign ring_open = enable && !quiesce && !error && !response_fail;
  assign ring_issue_allowed = ring_open && (ring_head_pair ? room_pair : room);
  assign ring_flush = error || quiesce || !enable;
  assign ring_seq = seq;
  assign ring_regs_enable = enable;
  assign ring_regs_busy = quiesce;
  assign ring_regs_error = error;
  assign ring_regs_rd_ptr = rd_ptr;
  assign ring_regs_wr_ptr = wr_ptr;
  assign ring_regs_drop_count = drop_count;
  assign ring_regs_err_addr = err_addr;
  assign ring_irq_axi = response_fail;
  assign ring_irq_drop = (ring_drop_step != '0) || pair_dump_lost ||
      (writer_ring_response && (error || !writer_ring_response_okay));

endmodule
