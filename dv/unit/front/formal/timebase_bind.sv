// Proof properties bound into csl_timebase

bind csl_timebase count_prop u_count_prop (
    .clk(clk),
    .rst_n(rst_n),
    .gap(gap),
    .count_step_low(count_step_low),
    .count_step_high(count_step_high),
    .count(count),
    .count_plus_one(count_plus_one),
    .count_carry(count_carry)
);

bind csl_timebase step_prop u_pps_step (
    .clk(clk),
    .rst_n(rst_n),
    .event_step(timebase_pps_fire && pps_periodic),
    .cancel(host_front_pps_arm || host_front_pps_disarm),
    .step_high(pps_step_high),
    .carry(pps_carry),
    .compare(pps_compare),
    .expect_now(pps_compare + 64'(pps_period))
);
