// Behavioural register-file macro with random start contents
module csl_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    output logic [        WIDTH-1:0] rdata_out
);

  localparam int unsigned CHUNKS = (WIDTH + 63) / 64;

  logic [WIDTH-1:0] mem[DEPTH];
  longint unsigned state;

  function automatic logic [WIDTH-1:0] random_word();
    // The last chunk is cut to the word width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CHUNKS*64-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      state = state + csl_macro_pkg::STEP;
      word[chunk*64+:64] = csl_macro_pkg::mix(state);
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    state = csl_macro_pkg::start_state($sformatf("%m"));
    for (int address = 0; address < DEPTH; address++) begin
      mem[address] = random_word();
    end
    rdata_out = random_word();
  end

  // Both ports sample at the same edge, so a read of the word being
  // written returns the old word.
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
