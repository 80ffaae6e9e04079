// Dump and shape pairs of csl_dump_queue at reduced size: every flagged dump
// that reaches the record builder finds its own shape entry at the head of
// the shape FIFO, and the FIFO holds exactly one entry for each flagged dump
// in the queue or the chain behind it. The dump side and the loop unit are
// cut to an in-order chain of CHAIN entries that may stall at either end.
// A serial number in the low sum bits marks each pair beside its tags. The
// builder takes at most every other cycle, because the loop unit hands on at
// most one entry in three. csl_fifo's head runs dry for a cycle after two pops
// in a row while its RAM holds words, and the shape FIFO would then look empty
// to a second flagged dump in the next cycle.
module csl_shape_pair_fv
  import csl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dump_request,
    input logic                        dump_shape,
    input logic [   CSL_CHANNEL_W-1:0] dump_channel,
    input logic [CSL_GENERATION_W-1:0] dump_generation,
    input logic                        apply_request,
    input logic                        chain_take,
    input logic                        builder_take
);

  localparam int unsigned DUMPS = 2;
  localparam int unsigned MARKERS = 2;
  localparam int unsigned DEPTH = DUMPS + MARKERS;
  localparam int unsigned CHAIN = 2;
  localparam int unsigned NEED = DUMPS + CHAIN;
  localparam int unsigned SHAPES = NEED;
  localparam int unsigned SERIAL_W = 3;

  typedef struct packed {
    logic                        marker;
    logic                        shape;
    logic [CSL_CHANNEL_W-1:0]    channel;
    logic [CSL_GENERATION_W-1:0] generation;
    logic [SERIAL_W-1:0]         serial;
  } tag_t;

  logic            integ_queue_push;
  csl_dump_t       integ_queue_dump;
  csl_shape_t      integ_queue_shape;
  logic            queue_host_valid;
  csl_dump_t       queue_host_dump;
  logic            host_queue_ready;
  logic            shape_valid;
  csl_shape_t      shape_head;
  logic            shape_pop;
  logic            life_queue_apply;
  logic            queue_life_marker_full;
  logic            queue_life_apply_hold;
  logic            drop_valid;
  csl_queue_drop_t drop;

  csl_dump_queue #(
      .DUMPS  (DUMPS),
      .MARKERS(MARKERS),
      .DEPTH  (DEPTH),
      .SHAPES (SHAPES)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .integ_queue_push           (integ_queue_push),
      .integ_queue_dump           (integ_queue_dump),
      .integ_queue_shape          (integ_queue_shape),
      .queue_host_valid           (queue_host_valid),
      .queue_host_dump            (queue_host_dump),
      .host_queue_ready           (host_queue_ready),
      .queue_host_shape_valid     (shape_valid),
      .queue_host_shape           (shape_head),
      .host_queue_shape_pop       (shape_pop),
      .life_queue_start           (1'b0),
      .life_queue_apply           (life_queue_apply),
      .life_queue_abort_armed     (1'b0),
      .queue_life_marker_full     (queue_life_marker_full),
      .queue_life_apply_hold      (queue_life_apply_hold),
      .track_host_queue_drop_valid(drop_valid),
      .track_host_queue_drop      (drop)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Slots: an apply reserves its place and pushes its marker a cycle later,
  // and a slot pushes at most one entry
  logic                marker_out;
  logic [SERIAL_W-1:0] serial;

  assign life_queue_apply = apply_request && !queue_life_apply_hold;
  assign integ_queue_push = marker_out || dump_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_out <= 1'b0;
      serial     <= '0;
    end else begin
      marker_out <= life_queue_apply;
      if (u_dut.shape_push) serial <= serial + 1'b1;
    end
  end

  always_comb begin
    integ_queue_dump = '0;
    integ_queue_dump.apply_marker = marker_out;
    integ_queue_dump.channel = dump_channel;
    integ_queue_dump.generation = dump_generation;
    integ_queue_dump.shape = !marker_out && dump_shape;
    integ_queue_dump.sums[0].i[SERIAL_W-1:0] = serial;
    integ_queue_shape = '0;
    integ_queue_shape.channel = dump_channel;
    integ_queue_shape.generation = dump_generation;
    integ_queue_shape.sums[0].i[SERIAL_W-1:0] = serial;
  end

  function automatic tag_t dump_tag(csl_dump_t entry);
    tag_t tag;
    tag.marker = entry.start_marker || entry.apply_marker;
    tag.shape = entry.shape;
    tag.channel = entry.channel;
    tag.generation = entry.generation;
    tag.serial = entry.sums[0].i[SERIAL_W-1:0];
    return tag;
  endfunction

  function automatic tag_t shape_tag(csl_shape_t entry);
    tag_t tag;
    tag.marker = 1'b0;
    tag.shape = 1'b1;
    tag.channel = entry.channel;
    tag.generation = entry.generation;
    tag.serial = entry.sums[0].i[SERIAL_W-1:0];
    return tag;
  endfunction

  // Chain behind the queue, oldest entry first
  tag_t chain           [CHAIN];
  int   chain_count;
  logic chain_pop;
  logic builder_flagged;
  tag_t builder_entry;

  assign host_queue_ready = chain_take && ((chain_count < int'(CHAIN)) || chain_pop);
  logic chain_popped;

  assign chain_pop = builder_take && (chain_count > 0) && !chain_popped;
  assign builder_entry = chain[0];
  assign builder_flagged = chain_pop && builder_entry.shape && !builder_entry.marker;
  assign shape_pop = builder_flagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_count <= 0;
    end else begin
      chain_count <= chain_count + int'(queue_host_valid && host_queue_ready) - int'(chain_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_popped <= 1'b0;
    end else begin
      chain_popped <= chain_pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int place = 0; place < int'(CHAIN); place++) begin
      int source;
      source = chain_pop ? place + 1 : place;
      if (queue_host_valid && host_queue_ready && (source == chain_count)) begin
        chain[place] <= dump_tag(queue_host_dump);
      end else if (chain_pop && (place + 1 < int'(CHAIN))) begin
        chain[place] <= chain[place+1];
      end
    end
  end

  // Ordered contents of the queue and of the shape FIFO, each from its
  // head buffer, the read in flight and the storage
  tag_t queue_order[DEPTH];
  int queue_held;
  tag_t shape_order[SHAPES];
  int shape_held;
  tag_t flagged_order[NEED];
  int flagged_held;
  int markers_queued;
  int dumps_queued;

  always_comb begin
    queue_held = 0;
    for (int slot = 0; slot < int'(DEPTH); slot++) queue_order[slot] = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < int'(u_dut.u_fifo.head_count)) begin
        queue_order[queue_held] = dump_tag(u_dut.u_fifo.head_data[slot]);
        queue_held += 1;
      end
    end
    if (u_dut.u_fifo.read_pending) begin
      queue_order[queue_held] = dump_tag(u_dut.u_fifo.ram_rdata);
      queue_held += 1;
    end
    for (int offset = 0; offset < int'(DEPTH); offset++) begin
      if ((offset < int'(u_dut.u_fifo.ram_count)) && (queue_held < int'(DEPTH))) begin
        queue_order[queue_held] = dump_tag(
            u_dut.u_fifo.u_storage.u_rf.g_flops.mem[(int'(u_dut.u_fifo.read_addr)+offset)%DEPTH]);
        queue_held += 1;
      end
    end

    shape_held = 0;
    for (int slot = 0; slot < int'(SHAPES); slot++) shape_order[slot] = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < int'(u_dut.u_shape_fifo.head_count)) begin
        shape_order[shape_held] = shape_tag(u_dut.u_shape_fifo.head_data[slot]);
        shape_held += 1;
      end
    end
    if (u_dut.u_shape_fifo.read_pending) begin
      shape_order[shape_held] = shape_tag(u_dut.u_shape_fifo.ram_rdata);
      shape_held += 1;
    end
    for (int offset = 0; offset < int'(SHAPES); offset++) begin
      if ((offset < int'(u_dut.u_shape_fifo.ram_count)) && (shape_held < int'(SHAPES))) begin
        shape_order[shape_held] = shape_tag(u_dut.u_shape_fifo.u_storage.u_rf.g_flops.mem[
            (int'(u_dut.u_shape_fifo.read_addr)+offset)%SHAPES]);
        shape_held += 1;
      end
    end

    // Flagged dumps from the builder's end: the chain, then the queue
    flagged_held   = 0;
    markers_queued = 0;
    dumps_queued   = 0;
    for (int slot = 0; slot < int'(NEED); slot++) flagged_order[slot] = '0;
    for (int place = 0; place < int'(CHAIN); place++) begin
      if ((place < chain_count) && chain[place].shape && !chain[place].marker &&
          (flagged_held < int'(NEED))) begin
        flagged_order[flagged_held] = chain[place];
        flagged_held += 1;
      end
    end
    for (int slot = 0; slot < int'(DEPTH); slot++) begin
      if (slot < queue_held) begin
        markers_queued += int'(queue_order[slot].marker);
        dumps_queued += int'(!queue_order[slot].marker);
        if (queue_order[slot].shape && !queue_order[slot].marker &&
            (flagged_held < int'(NEED))) begin
          flagged_order[flagged_held] = queue_order[slot];
          flagged_held += 1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // The builder's flagged dump meets its own entry at the head
      a_pair_found : assert (!builder_flagged || shape_valid);
      a_pair_tags :
      assert (!builder_flagged || ((shape_head.channel == builder_entry.channel) &&
                                   (shape_head.generation == builder_entry.generation)));
      a_pair_serial :
      assert (!builder_flagged || (shape_head.sums[0].i[SERIAL_W-1:0] == builder_entry.serial));

      // Nothing left behind or popped twice: one entry for each flagged dump
      // in the queue or the chain, in the same order
      a_count : assert (int'(u_dut.shape_count) == flagged_held);
      a_need : assert (int'(u_dut.shape_count) <= int'(NEED));
      a_push_room : assert (!u_dut.shape_push || u_dut.shape_push_ready);
      a_queue_room : assert (!u_dut.push_accept || u_dut.queue_push_ready);

      // Induction helpers
      assert (shape_held == int'(u_dut.shape_count));
      for (int slot = 0; slot < int'(SHAPES); slot++) begin
        assert ((slot >= shape_held) || (shape_order[slot] == flagged_order[slot]));
      end
      assert (queue_held == int'(u_dut.u_fifo.count));
      assert ((u_dut.u_shape_fifo.head_count != '0) || (u_dut.shape_count == '0) ||
              (u_dut.u_shape_fifo.read_pending && chain_popped));
      assert ((u_dut.u_shape_fifo.head_count != '0) || u_dut.u_shape_fifo.read_pending ||
              (u_dut.u_shape_fifo.ram_count == '0));
      assert (chain_count >= 0 && chain_count <= int'(CHAIN));
      assert (int'(u_dut.dump_count) == dumps_queued);
      assert (int'(u_dut.dump_count) <= int'(DUMPS));
      assert (int'(u_dut.reserved) == markers_queued + int'(marker_out));
      assert (int'(u_dut.reserved) <= int'(MARKERS));
      assert (u_dut.reserved_full == (int'(u_dut.reserved) >= int'(MARKERS)));
      assert (u_dut.reserved_nearly == (int'(u_dut.reserved) == int'(MARKERS) - 1));
    end
  end

  // A flagged pair is taken by the builder while another waits behind it
  always_comb begin
    if (rst_n) c_builder_pair : cover (builder_flagged && (u_dut.shape_count > 1));
  end

endmodule
