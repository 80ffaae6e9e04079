// Stage-1 checks of the slot prep, on entry generations and the word-file write
module csl_generation_chk
  import csl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        read_valid_s1,
    input logic                        read_live_s1,
    input logic                        read_update_s1,
    input logic                        read_align_s1,
    input logic [CSL_GENERATION_W-1:0] read_generation_s1,
    input logic [CSL_GENERATION_W-1:0] update_generation_s1,
    input logic [CSL_GENERATION_W-1:0] align_generation_s1,
    input logic                        update_use_s1,
    input logic                        align_use_s1,
    input logic                        prep_update_clear,
    input logic                        prep_align_clear,
    input logic                        words_apply_s1,
    input logic                        prep_cfg_write
);

  logic update_entry;
  logic align_entry;

  assign update_entry = read_valid_s1 && read_live_s1 && read_update_s1;
  assign align_entry  = read_valid_s1 && read_live_s1 && read_align_s1;

  // An entry of another generation is never used and is cleared when read
  stale_update_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_use_s1 |-> update_entry && update_generation_s1 == read_generation_s1);

  stale_update_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_entry && update_generation_s1 != read_generation_s1 |-> prep_update_clear);

  stale_align_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_use_s1 |-> align_entry && align_generation_s1 == read_generation_s1);

  stale_align_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_entry && align_generation_s1 != read_generation_s1 |-> prep_align_clear);

  // The apply flop kept apart for the mask copies follows the word-file write
  words_apply_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n) words_apply_s1 == prep_cfg_write);

endmodule

bind csl_slot_prep csl_generation_chk u_csl_generation_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .read_valid_s1       (read_valid_s1),
    .read_live_s1        (read_live_s1),
    .read_update_s1      (read_update_s1),
    .read_align_s1       (read_align_s1),
    .read_generation_s1  (read_generation_s1),
    .update_generation_s1(update_slot_entry_s1.generation),
    .align_generation_s1 (align_slot_entry_s1.generation),
    .update_use_s1       (update_use_s1),
    .align_use_s1        (align_use_s1),
    .prep_update_clear   (prep_update_clear),
    .prep_align_clear    (prep_align_clear),
    .words_apply_s1      (words_apply_s1),
    .prep_cfg_write      (prep_cfg_write)
);
