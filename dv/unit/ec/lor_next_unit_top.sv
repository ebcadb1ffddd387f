// NEXT cancellers behind the transmit lines of lor_afe_if
module lor_next_unit_top
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPairs-1:0][TxW-1:0] pcs_tx_i,
    input logic signed [LineOffW-1:0] ted_afe_line_target_i,
    output timebase_t afe_all_tb_o,
    output logic signed [LineOffW-1:0] afe_all_line_offset_o,
    output logic [NumNext-1:0][EstW-1:0] nx_rxf_est_s4_o,
    output logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_i
);

  logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_all_txline_s0;

  lor_txline_unit_front u_front (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pcs_tx_i(pcs_tx_i),
      .ted_afe_line_target_i(ted_afe_line_target_i),
      .afe_all_tb_o(afe_all_tb_o),
      .afe_all_txline_s0_o(afe_all_txline_s0),
      .afe_all_line_offset_o(afe_all_line_offset_o)
  );

  lor_next u_next (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(afe_all_tb_o),
      .afe_nx_txline_s0_i(afe_all_txline_s0),
      .nx_rxf_est_s4_o(nx_rxf_est_s4_o),
      .nx_lms_coef_o(nx_lms_coef_o),
      .lms_nx_coef_i(lms_nx_coef_i),
      .lms_nx_wen_i(lms_nx_wen_i)
  );

endmodule
