// Proof properties and input assumptions bound into csl_strobe_gen

bind csl_strobe_gen step_prop u_stb_step (
    .clk(clk),
    .rst_n(rst_n),
    .event_step(step),
    .cancel(host_front_stb_arm),
    .step_high(step_high),
    .carry(carry),
    .compare(compare),
    .expect_now((arm_ok ? host_compare : compare) + 64'(arm_ok ? host_period : period))
);

bind csl_strobe_gen block_spacing u_block_spacing (
    .clk(clk),
    .block_valid(packer_strobe_block_valid)
);
