// Kogge-Stone adder of the LMS update stages
module lor_lms_adder #(
    parameter int unsigned Width = 27
) (
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i,
    input logic carry_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(Width);

  // The levels are kept as separate nets because the area pass of synthesis
  // otherwise folds the prefix tree back into a ripple chain, which misses
  // the 600 MHz clock in the update stages.
  // The carry out and the last propagate level are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *) logic [Levels:0][Width-1:0] carry_gen;
  (* keep *) logic [Levels:0][Width-1:0] carry_prop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Width-1:0] half_sum;

  assign half_sum = a_i ^ b_i;
  assign carry_gen[0] = (a_i & b_i) | {{(Width - 1) {1'b0}}, half_sum[0] & carry_i};
  assign carry_prop[0] = half_sum;

  // Prefix levels
  // Bits below the span keep their group terms, the shifted-in ones of the
  // propagate term make that so.
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;
    localparam logic [Width-1:0] LowOnes = (Width'(1) << Span) - 1'b1;

    assign carry_gen[level+1] = carry_gen[level] | (carry_prop[level] & (carry_gen[level] << Span));
    assign carry_prop[level+1] = carry_prop[level] & ((carry_prop[level] << Span) | LowOnes);
  end

  assign sum_o = half_sum ^ {carry_gen[Levels][Width-2:0], carry_i};

endmodule
