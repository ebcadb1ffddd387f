// Reset-done flag of a synchronized reset domain
//
// The flag rises one cycle after the domain's reset is released and falls with
// the reset. Other domains read the flag instead of the reset net, so the reset
// tree only ever drives reset pins and never sits on a data path.
module lor_rst_done (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b1;
    end
  end

  assign done_o = done_q;

endmodule
