// Code buffer reader. It streams code entries from any start entry,
// wrapping at the period, and shows each entry for two advances because the
// search takes two snapshot samples per entry. Two buffer words are held, so
// a period end that leaves a word with a single entry still never starves
// the tap register.
module csl_acq_code_read
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       ctrl_read_start,
    input logic [CSL_ACQ_ENTRY_W-1:0] ctrl_read_entry,
    input logic [  CSL_ACQ_LEN_W-1:0] ctrl_read_entries,

    input  logic read_advance,
    output logic read_ready,
    output logic read_bit,

    // Code buffer read port
    output logic                           read_code_en,
    output logic [CSL_ACQ_CODE_ADDR_W-1:0] read_code_addr,
    input  logic [CSL_ACQ_CODE_WORD_W-1:0] code_read_rdata
);

  logic [CSL_ACQ_CODE_WORD_W-1:0] word       [2];
  logic [      CSL_ACQ_BIT_W-1:0] word_end   [2];
  logic [                    1:0] held;
  logic                           in_flight;
  logic [      CSL_ACQ_BIT_W-1:0] flight_end;
  logic [CSL_ACQ_CODE_ADDR_W-1:0] fetch_addr;
  logic [CSL_ACQ_CODE_ADDR_W-1:0] last_addr;
  logic [      CSL_ACQ_BIT_W-1:0] last_bit;
  logic [    CSL_ACQ_ENTRY_W-1:0] last_entry;
  logic [      CSL_ACQ_BIT_W-1:0] bit_index;
  logic                           half;
  logic                           issue;
  logic                           push;
  logic                           pop;

  // Period end
  assign last_entry = CSL_ACQ_ENTRY_W'(ctrl_read_entries - CSL_ACQ_LEN_W'(1));
  assign last_addr = last_entry[CSL_ACQ_ENTRY_W-1:CSL_ACQ_BIT_W];
  assign last_bit = last_entry[CSL_ACQ_BIT_W-1:0];

  // Fetch while fewer than two words are held or coming
  assign issue = !ctrl_read_start && (2'(held) + 2'(in_flight)) < 2'd2;
  assign push = in_flight && !ctrl_read_start;
  assign pop = read_advance && half && bit_index == word_end[0];

  assign read_code_en = issue;
  assign read_code_addr = fetch_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= '0;
      in_flight  <= 1'b0;
      fetch_addr <= '0;
      bit_index  <= '0;
      half       <= 1'b0;
      read_ready <= 1'b0;
    end else if (ctrl_read_start) begin
      held       <= '0;
      in_flight  <= 1'b0;
      fetch_addr <= ctrl_read_entry[CSL_ACQ_ENTRY_W-1:CSL_ACQ_BIT_W];
      bit_index  <= ctrl_read_entry[CSL_ACQ_BIT_W-1:0];
      half       <= 1'b0;
      read_ready <= 1'b0;
    end else begin
      in_flight <= issue;
      if (issue) begin
        fetch_addr <= fetch_addr == last_addr ? '0 : fetch_addr + CSL_ACQ_CODE_ADDR_W'(1);
      end
      held <= held + 2'(push) - 2'(pop);
      if (push && held == 2'd1) read_ready <= 1'b1;

      if (read_advance) begin
        half <= !half;
        if (half) bit_index <= pop ? '0 : bit_index + CSL_ACQ_BIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) flight_end <= fetch_addr == last_addr ? last_bit : '1;
  end

  // Word slots
  always_ff @(posedge clk) begin
    if (pop) begin
      word[0]     <= word[1];
      word_end[0] <= word_end[1];
    end
    if (push) begin
      if (held == 2'd0 || (held == 2'd1 && pop)) begin
        word[0]     <= code_read_rdata;
        word_end[0] <= flight_end;
      end else begin
        word[1]     <= code_read_rdata;
        word_end[1] <= flight_end;
      end
    end
  end

  assign read_bit = word[0][bit_index];

endmodule
