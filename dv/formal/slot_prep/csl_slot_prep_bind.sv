// The unit is the top of the proof, with every input free
bind csl_slot_prep csl_slot_prep_fv u_slot_prep_fv (
    .clk                 (clk),
    .rst_n               (rst_n),
    .read_valid_s1       (read_valid_s1),
    .read_live_s1        (read_live_s1),
    .read_update_s1      (read_update_s1),
    .read_align_s1       (read_align_s1),
    .read_generation_s1  (read_generation_s1),
    .update_slot_entry_s1(update_slot_entry_s1),
    .align_slot_entry_s1 (align_slot_entry_s1),
    .update_use_s1       (update_use_s1),
    .align_use_s1        (align_use_s1),
    .prep_update_clear   (prep_update_clear),
    .prep_align_clear    (prep_align_clear)
);
