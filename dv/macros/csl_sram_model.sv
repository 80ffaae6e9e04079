// Behavioural single-port RAM macro with random start contents
module csl_sram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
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
    rd_out = random_word();
  end

  // The output after a write is undefined in the real macro, so the model
  // shows noise there to catch a design that reads it.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= random_word();
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
