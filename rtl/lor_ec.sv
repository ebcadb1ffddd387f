// Echo cancellers of the four pairs
module lor_ec
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_ec_txline_s0_i,
    output logic [NumPairs-1:0][EstW-1:0] ec_rxf_est_s4_o,
    output logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef_o,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] lms_ec_coef_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0] lms_ec_wen_i
);

  for (genvar p = 0; p < NumPairs; p++) begin : gen_pair
    lor_canc_core #(
        .NumTaps(EcTaps),
        .HeadTaps(EcHeadTaps),
        .HeadStatedW(EcHeadW),
        .TailStatedW(EcTailW),
        .TailShift(EcTailShift),
        .OutShift(0),
        .NumLmsLanes(EcLmsLanes)
    ) u_core (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .tb_i(tb_i),
        .txline_s0_i(afe_ec_txline_s0_i[p][EcTaps-1:0]),
        .est_s4_o(ec_rxf_est_s4_o[p]),
        .lms_coef_o(ec_lms_coef_o[p]),
        .lms_coef_i(lms_ec_coef_i[p]),
        .lms_wen_i(lms_ec_wen_i[p])
    );
  end

endmodule
