// Generation check of pending updates and alignment entries at stage 1
module csl_slot_prep_fv
  import csl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        read_valid_s1,
    input logic                        read_live_s1,
    input logic                        read_update_s1,
    input logic                        read_align_s1,
    input logic [CSL_GENERATION_W-1:0] read_generation_s1,
    input csl_update_t                 update_slot_entry_s1,
    input csl_align_post_t             align_slot_entry_s1,
    input logic                        update_use_s1,
    input logic                        align_use_s1,
    input logic                        prep_update_clear,
    input logic                        prep_align_clear
);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic update_entry;
  logic align_entry;
  logic update_stale;
  logic align_stale;

  assign update_entry = read_valid_s1 && read_live_s1 && read_update_s1;
  assign align_entry = read_valid_s1 && read_live_s1 && read_align_s1;
  assign update_stale = update_slot_entry_s1.generation != read_generation_s1;
  assign align_stale = align_slot_entry_s1.generation != read_generation_s1;

  // An entry of another generation is never used and is cleared when read
  always_comb begin
    if (rst_n) begin
      a_update_stale_unused : assert (!(update_use_s1 && update_stale));
      a_update_stale_cleared : assert (!(update_entry && update_stale) || prep_update_clear);
      a_align_stale_unused : assert (!(align_use_s1 && align_stale));
      a_align_stale_cleared : assert (!(align_entry && align_stale) || prep_align_clear);
      a_update_needs_read : assert (!update_use_s1 || update_entry);
      a_align_needs_read : assert (!align_use_s1 || align_entry);
    end
  end

endmodule
