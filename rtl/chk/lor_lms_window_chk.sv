// Bound checker of the request pipeline inside lor_lms_window
module lor_lms_window_chk
  import lor_pkg::*;
  import lor_lms_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic busy_q,
    input logic raw_valid_q,
    input logic decoded_q,
    input logic pending_q,
    input logic read_s1_q,
    input logic write_s1_q,
    input logic write_s2_q,
    input logic done_q,
    input logic [RoundW-1:0] round_q
);

`ifndef FORMAL
  logic in_reset;

  assign in_reset = !rst_ni;
`endif

  // A busy window has exactly one stage in flight, so it always ends
  logic [6:0] stages;
  logic one_stage;
  logic round_valid;

  assign stages = {raw_valid_q, decoded_q, pending_q, read_s1_q, write_s1_q, write_s2_q, done_q};
  assign one_stage = busy_q ? stages != '0 && (stages & (stages - 1'b1)) == '0 : stages == '0;
  assign round_valid = !pending_q || 32'(round_q) < TapsPerLmsLane;

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (one_stage);
      assert (round_valid);
    end
  end
`else
  // verilog_format: off
  a_one_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) one_stage)
  else $error("window stages %b with busy %b", stages, busy_q);

  a_round_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) round_valid)
  else $error("window waits for round cycle %0d", round_q);
  // verilog_format: on
`endif

endmodule
