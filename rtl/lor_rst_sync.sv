// Reset synchronizer wrapper with a synchronous reset request
module lor_rst_sync (
    input  logic clk_i,
    input  logic arst_ni,
    input  logic srst_i,
    output logic rst_no
);

  logic [1:0] sync_q;

  // The request clears the chain synchronously, so an assertion takes one
  // cycle and a release takes two, the same as for the asynchronous input.
  always_ff @(posedge clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      sync_q <= '0;
    end else if (srst_i) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

endmodule
