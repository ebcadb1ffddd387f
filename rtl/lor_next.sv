// NEXT cancellers, three per receive pair
module lor_next
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_nx_txline_s0_i,
    output logic [NumNext-1:0][EstW-1:0] nx_rxf_est_s4_o,
    output logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_i
);

  // Canceller 3p + i of victim p hears the i-th other pair in ascending order
  for (genvar c = 0; c < NumNext; c++) begin : gen_canc
    localparam int unsigned Victim = c / (NumPairs - 1);
    localparam int unsigned Rank = c % (NumPairs - 1);
    localparam int unsigned Aggressor = (Rank < Victim) ? Rank : Rank + 1;

    lor_canc_core #(
        .NumTaps(NextTaps),
        .HeadTaps(NextTaps),
        .HeadStatedW(NextW),
        .TailStatedW(NextW),
        .TailShift(0),
        .OutShift(NextShift),
        .NumLmsLanes(LmsLanesPerNext)
    ) u_core (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .tb_i(tb_i),
        .txline_s0_i(afe_nx_txline_s0_i[Aggressor][NextTaps-1:0]),
        .est_s4_o(nx_rxf_est_s4_o[c]),
        .lms_coef_o(nx_lms_coef_o[c]),
        .lms_coef_i(lms_nx_coef_i[c]),
        .lms_wen_i(lms_nx_wen_i[c])
    );
  end

endmodule
