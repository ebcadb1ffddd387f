// Flat-port harness around lor_ffe
module tb_ffe
  import lor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tb_run_i,
    input logic tb_win_edge_i,
    input logic [SlotW-1:0] tb_slot_i,
    input logic [PhaseW-1:0] tb_phase_i,
    input logic [PairIdxW-1:0] ref_pair_i,
    input logic realign_valid_i,
    input logic realign_forward_i,
    input logic [NumPairs-1:0] align_apply_i,
    input logic [NumPairs-1:0] align_later_i,
    input logic [NumPairs-1:0] align_undo_i,
    input logic [NumPairs-1:0][FfeInW-1:0] x_i,
    output logic [NumPairs-1:0][SoftW-1:0] soft_o,
    output logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] xline_o,
    output logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] coef_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] coef_i,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0] wen_i,
    output logic [NumPairs-1:0][FfeW-1:0] pre_o
);

  timebase_t tb;
  csr_cfg_t cfg;
  realign_t realign;
  align_move_t move;

  always_comb begin
    tb = '0;
    tb.run = tb_run_i;
    tb.win_edge = tb_win_edge_i;
    tb.slot = tb_slot_i;
    tb.phase = tb_phase_i;
    cfg = '0;
    cfg.ref_pair = ref_pair_i;
    realign = '0;
    realign.valid = realign_valid_i;
    realign.forward = realign_forward_i;
    move = '0;
    move.apply = align_apply_i;
    move.later = align_later_i;
    move.undo = align_undo_i;
  end

  lor_ffe u_ffe (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tb_i(tb),
      .cfg_i(cfg),
      .ted_ffe_realign_i(realign),
      .align_ffe_move_i(move),
      .rxf_ffe_x_s6_i(x_i),
      .ffe_all_soft_s8_o(soft_o),
      .ffe_lms_xline_s6_o(xline_o),
      .ffe_lms_coef_o(coef_o),
      .lms_ffe_coef_i(coef_i),
      .lms_ffe_wen_i(wen_i),
      .ffe_align_pre_o(pre_o)
  );

endmodule
