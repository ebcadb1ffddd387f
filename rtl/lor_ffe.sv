// Feedforward equalizers of the four pairs
module lor_ffe
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    // Only REF_PAIR, a backward realignment and the alignment moves matter to
    // the equalizers
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t cfg_i,
    input realign_t ted_ffe_realign_i,
    // The block and the carry belong to the slicer and the LMS engine
    input align_move_t align_ffe_move_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0][FfeInW-1:0] rxf_ffe_x_s6_i,
    output logic [NumPairs-1:0][SoftW-1:0] ffe_all_soft_s8_o,
    output logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_o,
    output logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] lms_ffe_coef_i,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0] lms_ffe_wen_i,
    output logic [NumPairs-1:0][FfeW-1:0] ffe_align_pre_o,
    output logic [NumPairs-1:0][FfeW-1:0] ffe_align_post_o
);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    lor_ffe_pair u_pair (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .tb_i(tb_i),
        .cfg_ffe_ref_pair_i(cfg_i.ref_pair == PairIdxW'(p)),
        .ted_ffe_backward_i(ted_ffe_realign_i.valid && !ted_ffe_realign_i.forward),
        .align_ffe_apply_i(align_ffe_move_i.apply[p]),
        .align_ffe_later_i(align_ffe_move_i.later[p]),
        .align_ffe_undo_i(align_ffe_move_i.undo[p]),
        .rxf_ffe_x_s6_i(rxf_ffe_x_s6_i[p]),
        .ffe_all_soft_s8_o(ffe_all_soft_s8_o[p]),
        .ffe_lms_xline_s6_o(ffe_lms_xline_s6_o[p]),
        .ffe_lms_coef_o(ffe_lms_coef_o[p]),
        .lms_ffe_coef_i(lms_ffe_coef_i[p]),
        .lms_ffe_wen_i(lms_ffe_wen_i[p]),
        .ffe_align_pre_o(ffe_align_pre_o[p]),
        .ffe_align_post_o(ffe_align_post_o[p])
    );
  end

endmodule
