// Transmit lines of lor_afe_if with the receive side tied off
module lor_txline_unit_front
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPairs-1:0][TxW-1:0] pcs_tx_i,
    input logic signed [LineOffW-1:0] ted_afe_line_target_i,
    output timebase_t afe_all_tb_o,
    output logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_all_txline_s0_o,
    output logic signed [LineOffW-1:0] afe_all_line_offset_o
);

  lor_afe_if u_afe_if (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .afe_strobe_o(),
      .afe_adc_i('0),
      .pcs_tx_i(pcs_tx_i),
      .pcs_lpi_i(1'b0),
      .pcs_data_start_i(1'b0),
      .ted_afe_realign_i('0),
      .ted_afe_line_target_i(ted_afe_line_target_i),
      .align_all_status_i('0),
      .cfg_i('0),
      .afe_all_tb_o(afe_all_tb_o),
      .afe_rxf_adc_s0_o(),
      .afe_all_txline_s0_o(afe_all_txline_s0_o),
      .afe_all_line_offset_o(afe_all_line_offset_o),
      .afe_seq_lpi_s0_o(),
      .afe_seq_data_start_s0_o(),
      .slc_afe_out_s9_i('0),
      .pcs_rx_soft_o(),
      .pcs_rx_dec_o(),
      .pcs_rx_erasure_o(),
      .pcs_rx_valid_o()
  );

endmodule
