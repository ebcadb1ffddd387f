// First-reset guard of the bound checkers
module lor_chk_reset_seen (
    input  logic clk_i,
    input  logic rst_ni,
    output logic in_reset_o
);

  // Assertions are disabled through this copy of the reset, because Verilator
  // reports rst_ni as a synchronous net when disable iff names it directly.
  // They also wait for the first reset, because the state holds random values
  // before it.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign in_reset_o = !rst_ni || !reset_seen;

endmodule
