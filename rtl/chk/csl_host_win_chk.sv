// Assertions on the register windows of the host
module csl_host_win_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] active,
    input logic       regs_win_start,
    input logic       win_regs_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One request at a time, held until its unit is done
  a_one_window :
  assert property ($onehot0(active));

  a_held_until_done :
  assert property (active != '0 && !win_regs_done |=> $stable(active));

  a_start_when_idle :
  assert property (regs_win_start |-> active == '0);

  a_done_needs_request :
  assert property (win_regs_done |-> active != '0);

endmodule

bind csl_host_win csl_host_win_chk u_host_win_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .active        (active),
    .regs_win_start(regs_win_start),
    .win_regs_done (win_regs_done)
);
