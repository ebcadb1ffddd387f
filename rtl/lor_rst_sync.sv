// Reset synchronizer wrapper with a synchronous reset request
module lor_rst_sync (
    input  logic clk_i,
    input  logic arst_ni,
    input  logic srst_i,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  // The request clears both stages synchronously, so an assertion takes one
  // cycle and a release takes two, the same as for the asynchronous input.
  always_ff @(posedge clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else if (srst_i) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

endmodule
