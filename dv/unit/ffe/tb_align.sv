// Flat-port harness around lor_align
module tb_align
  import lor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tb_run_i,
    input logic tb_win_edge_i,
    input logic [SlotW-1:0] tb_slot_i,
    input logic [PhaseW-1:0] tb_phase_i,
    input logic role_master_i,
    input logic [PairIdxW-1:0] ref_pair_i,
    input logic [31:0] align_ctrl_i,
    input logic [3:0] state_i,
    input logic loop_ted_i,
    input logic restart_i,
    input logic acquired_i,
    input logic freq_locked_i,
    input logic [NumPairs-1:0][FfeW-1:0] pre_i,
    input logic [NumPairs-1:0][FfeW-1:0] post_i,
    input logic [NumPairs-1:0][31:0] mse_i,
    input logic [NumPairs-1:0][DfeW-1:0] tap_i,
    output logic align_done_o,
    output logic [NumPairs-1:0][AlignW-1:0] align_o,
    output logic [NumPairs-1:0] block_o,
    output logic carry_o,
    output logic [NumPairs-1:0] apply_o,
    output logic [NumPairs-1:0] later_o,
    output logic [NumPairs-1:0] undo_o,
    output logic [NumPairs-1:0] follow_o,
    output logic quiet_o
);

  timebase_t tb;
  csr_cfg_t cfg;
  loop_ctrl_t loop;
  align_status_t status;
  align_move_t move;

  always_comb begin
    tb = '0;
    tb.run = tb_run_i;
    tb.win_edge = tb_win_edge_i;
    tb.slot = tb_slot_i;
    tb.phase = tb_phase_i;
    cfg = '0;
    cfg.role_master = role_master_i;
    cfg.ref_pair = ref_pair_i;
    cfg.align.enable = align_ctrl_i[0];
    cfg.align.dwell = align_ctrl_i[7:4];
    cfg.align.minus = align_ctrl_i[11:8];
    cfg.align.level = align_ctrl_i[15:12];
    cfg.align.plus = align_ctrl_i[20:16];
    cfg.align.settle = align_ctrl_i[31:24];
    loop = '0;
    loop.ted = loop_ted_i;
  end

  lor_align u_align (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tb_i(tb),
      .cfg_i(cfg),
      .seq_align_loop_i(loop),
      .seq_align_state_i(seq_state_e'(state_i)),
      .seq_align_restart_i(restart_i),
      .ted_align_acquired_i(acquired_i),
      .ted_align_freq_locked_i(freq_locked_i),
      .ffe_align_pre_i(pre_i),
      .ffe_align_post_i(post_i),
      .mon_align_mse_i(mse_i),
      .slc_align_tap_i(tap_i),
      .align_all_status_o(status),
      .align_all_move_o(move),
      .align_slc_follow_o(follow_o),
      .align_seq_quiet_o(quiet_o)
  );

  assign align_done_o = status.done;
  assign align_o = status.pair;
  assign block_o = move.block;
  assign carry_o = move.carry;
  assign apply_o = move.apply;
  assign later_o = move.later;
  assign undo_o = move.undo;

endmodule
