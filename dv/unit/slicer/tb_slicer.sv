// Slicer bench top with flat ports for cocotb
module tb_slicer
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] tb_slot_i,
    input logic [PhaseW-1:0] tb_phase_i,
    input logic tb_win_edge_i,
    input logic tb_run_i,
    input logic [NumPairs-1:0][SkewW-1:0] cfg_skew_i,
    input logic [ErrW-1:0] cfg_impulse_threshold_i,
    input logic [3:0] seq_state_i,
    input logic seq_hold_i,
    input logic realign_valid_i,
    input logic [NumPairs-1:0][AlignW-1:0] align_pair_i,
    input logic [NumPairs-1:0] align_block_i,
    input logic [NumPairs-1:0] align_apply_i,
    input logic [NumPairs-1:0] align_later_i,
    input logic [NumPairs-1:0] align_undo_i,
    input logic [NumPairs-1:0][SoftW-1:0] soft_i,
    input logic [NumPairs-1:0] clip_block_i,
    output logic [NumPairs-1:0][SoftW-1:0] out_soft_o,
    output logic [NumPairs-1:0][SoftW-1:0] out_unreduced_o,
    output logic [NumPairs-1:0][SoftW-1:0] out_rebuilt_o,
    output logic [NumPairs-1:0][ErrW-1:0] out_err_o,
    output logic [NumPairs-1:0][DecW-1:0] out_dec_o,
    output logic [NumPairs-1:0] out_sign_o,
    output logic [NumPairs-1:0] out_impulse_o,
    output logic [NumPairs-1:0] out_erasure_o,
    output logic [NumPairs-1:0] out_qualify_o,
    output logic [NumPairs-1:0] out_valid_o,
    output logic [NumPairs-1:0] qualify_o,
    output logic realign_block_o,
    output logic [NumPairs-1:0] align_block_o,
    output logic [NumPairs-1:0][DfeTaps-1:0] dec_hist_o,
    output logic [DfeLmsLanes-1:0][CoefW-1:0] coef_o,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] coef_i,
    input logic [DfeLmsLanes-1:0] wen_i
);

  timebase_t tb;
  csr_cfg_t cfg;
  loop_ctrl_t loop;
  realign_t realign;
  align_move_t move;
  align_status_t status;
  slicer_out_t [NumPairs-1:0] out;

  always_comb begin
    tb = '0;
    tb.run = tb_run_i;
    tb.win_edge = tb_win_edge_i;
    tb.slot = tb_slot_i;
    tb.phase = tb_phase_i;
    cfg = '0;
    cfg.skew = cfg_skew_i;
    cfg.impulse_threshold = cfg_impulse_threshold_i;
    loop = '0;
    loop.hold = seq_hold_i;
    realign = '0;
    realign.valid = realign_valid_i;
    move = '0;
    move.block = align_block_i;
    move.apply = align_apply_i;
    move.later = align_later_i;
    move.undo = align_undo_i;
    status = '0;
    status.pair = align_pair_i;
  end

  lor_slicer u_slicer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb),
      .cfg_i(cfg),
      .seq_slc_state_i(seq_state_e'(seq_state_i)),
      .seq_slc_loop_i(loop),
      .ted_slc_realign_i(realign),
      .align_slc_move_i(move),
      .align_slc_status_i(status),
      .align_slc_follow_i('0),
      .ffe_slc_soft_s8_i(soft_i),
      .rxf_slc_clip_block_i(clip_block_i),
      .rxf_slc_gain_i('0),
      .slc_all_out_s9_o(out),
      .slc_all_qualify_o(qualify_o),
      .slc_mon_realign_block_o(realign_block_o),
      .slc_mon_align_block_o(align_block_o),
      .slc_lms_dec_hist_s9_o(dec_hist_o),
      .slc_align_tap_o(),
      .slc_lms_coef_o(coef_o),
      .lms_slc_coef_i(coef_i),
      .lms_slc_wen_i(wen_i),
      .lms_slc_owned_i('0)
  );

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      out_soft_o[p] = out[p].soft_value;
      out_unreduced_o[p] = out[p].unreduced;
      out_rebuilt_o[p] = out[p].rebuilt;
      out_err_o[p] = out[p].err;
      out_dec_o[p] = out[p].dec;
      out_sign_o[p] = out[p].sign;
      out_impulse_o[p] = out[p].impulse;
      out_erasure_o[p] = out[p].erasure;
      out_qualify_o[p] = out[p].qualify;
      out_valid_o[p] = out[p].valid;
    end
  end

endmodule
