// Assertions on the context and setup bank ports
module csl_ctx_store_chk
  import csl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic     [CSL_BANKS-1:0] bank_slot_read,
    input logic     [CSL_BANKS-1:0] bank_wb_write,
    input logic     [CSL_BANKS-1:0] bank_en,
    input logic     [CSL_BANKS-1:0] bank_write,
    input logic     [CSL_BANKS-1:0] bank_setup_en,
    input logic     [CSL_BANKS-1:0] bank_setup_write,
    input logic                     start_write,
    input logic                     readback_read,
    input logic                     start_want_bank,
    input logic                     readback_bank,
    // Only the tap fields of the start context are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_ctx_t                 start_ctx
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A start opens its first interval with the tap sums, flags and PARTIAL clear
  start_clears_taps :
  assert property (@(posedge clk) disable iff (!rst_n) start_write |->
      (start_ctx.tap_acc == '0) && (start_ctx.tap_saturated == '0) && !start_ctx.tap_partial);

  for (genvar bank = 0; bank < CSL_BANKS; bank++) begin : g_bank
    logic start_here;
    logic readback_here;
    assign start_here    = start_write && (start_want_bank == 1'(bank));
    assign readback_here = readback_read && (readback_bank == 1'(bank));

    // One user of each bank per cycle
    one_access_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_slot_read[bank], bank_wb_write[bank], start_here, readback_here}
    ));

    no_read_and_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(bank_slot_read[bank] && (bank_write[bank] || bank_setup_write[bank])));

    setup_follows_context :
    assert property (@(posedge clk) disable iff (!rst_n) bank_setup_en[bank] |-> bank_en[bank]);
  end

endmodule

bind csl_ctx_store csl_ctx_store_chk u_ctx_store_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_slot_read  (bank_slot_read),
    .bank_wb_write   (bank_wb_write),
    .bank_en         (bank_en),
    .bank_write      (bank_write),
    .bank_setup_en   (bank_setup_en),
    .bank_setup_write(bank_setup_write),
    .start_write     (start_write),
    .readback_read   (readback_read),
    .start_want_bank (start_want_channel[0]),
    .readback_bank   (readback_channel[0]),
    .start_ctx       (start_ctx)
);
