// Alignment unit invariants
module lor_align_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input seq_state_e seq_align_state_i,
    input logic seq_align_restart_i,
    input logic [NumPairs-1:0][FfeW-1:0] ffe_align_pre_i,
    input logic [NumPairs-1:0][FfeW-1:0] ffe_align_post_i,
    input logic [NumPairs-1:0][31:0] mon_align_mse_i,
    input logic [NumPairs-1:0][DfeW-1:0] slc_align_tap_i,
    input logic [NumPairs-1:0] decide,
    input logic [NumPairs-1:0] later,
    input logic [NumPairs-1:0] fail,
    input logic [NumPairs-1:0][AlignReturnsW-1:0] returns_q,
    input align_status_t align_all_status_o,
    input align_move_t align_all_move_o,
    input logic [NumPairs-1:0] align_slc_follow_o,
    input logic align_seq_quiet_o
);

  logic checks_off;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(checks_off)
  );

  logic window_load;
  logic restart_edge;

  assign window_load  = tb_i.run && tb_i.win_edge;
  assign restart_edge = window_load && seq_align_restart_i;

  // Taps as the lanes read them, each in its own slot
  localparam int unsigned LevelW = FfeW + 1;
  localparam int unsigned PostTap = FfeMainTap + 1;
  localparam logic [SlotW-1:0] PreSlot = SlotW'((FfePreTap < FfeClass0Taps) ? 0 :
      (FfePreTap < FfeClass0Taps + FfeClass1Taps) ? 1 : 2);
  localparam logic [SlotW-1:0] PostSlot = SlotW'((PostTap < FfeClass0Taps) ? 0 :
      (PostTap < FfeClass0Taps + FfeClass1Taps) ? 1 : 2);

  logic [NumPairs-1:0][FfeW-1:0] pre_read_q;
  logic [NumPairs-1:0][FfeW-1:0] post_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_read_q  <= '0;
      post_read_q <= '0;
    end else if (tb_i.run) begin
      if (tb_i.slot == PreSlot) begin
        pre_read_q <= ffe_align_pre_i;
      end
      if (tb_i.slot == PostSlot) begin
        post_read_q <= ffe_align_post_i;
      end
    end
  end

  logic signed [LevelW-1:0] minus_level;
  logic signed [LevelW-1:0] plus_level;

  assign minus_level = -$signed(LevelW'({cfg_i.align.minus, AlignLevelShift'(0)}));
  assign plus_level  = $signed(LevelW'({cfg_i.align.plus, AlignLevelShift'(0)}));

  // Status and moves change at window edges only
  a_status_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !window_load |=> $stable(
      align_all_status_o
  ) && $stable(
      align_all_move_o
  ) && $stable(
      align_slc_follow_o
  ));

  a_done_kept :
  assert property (@(posedge clk_i) disable iff (checks_off)
      align_all_status_o.done && !restart_edge |=> align_all_status_o.done);

  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (checks_off)
      restart_edge |=> align_all_status_o == '0);

  // The check stops once the choice is final
  a_no_decision_done :
  assert property (@(posedge clk_i) disable iff (checks_off)
      align_all_status_o.done |-> decide == '0 && fail == '0);

  // No move or return outside the training states
  a_decision_training_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(seq_align_state_i inside {SeqFfe, SeqNext, SeqDfe}) |-> decide == '0 && fail == '0);

  // Quiet, from our own history of decisions. A restart does not stop a
  // decision in flight, as for the carry.
  logic [1:0] decided_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_age_q <= '0;
    end else if (window_load) begin
      decided_age_q <= {decided_age_q[0], (decide | fail) != '0};
    end
  end

  logic quiet_due;
  logic [NumPairs-1:0] retry_wait;

  assign quiet_due = (decide == '0) && (fail == '0) && (decided_age_q == '0) &&
      (align_slc_follow_o == '0);

  a_quiet_rule :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load |-> align_seq_quiet_o == quiet_due);

  // ALIGN_DONE rises exactly as the final choice rule says
  logic done_due;

  assign done_due = (seq_align_state_i inside {[SeqDfe : SeqRefresh]}) && quiet_due &&
      ((seq_align_state_i != SeqDfe) || (retry_wait == '0));

  a_done_rule :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load && !restart_edge && !align_all_status_o.done |=>
      align_all_status_o.done == $past(
      done_due
  ));

  // In the DFE state a pair waiting for its retry keeps the choice open
  a_done_waits_retry :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load && !align_all_status_o.done && (seq_align_state_i == SeqDfe) &&
      (retry_wait != '0) |=> !align_all_status_o.done);

  // In the DFE state the choice waits for the gain following of every pair
  a_done_waits_follow :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load && !align_all_status_o.done && (seq_align_state_i == SeqDfe) &&
      (align_slc_follow_o != '0) |=> !align_all_status_o.done);

  // A return decided in a window keeps the choice open past its edge
  a_done_waits_return :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load && !align_all_status_o.done && !restart_edge && (fail != '0) |=>
      !align_all_status_o.done);

  // DFE tap 1 as the slicers read it, in slot 0
  localparam int signed TrainingTap = Pam2Level * 4;
  localparam int signed TapSlideLevel = TrainingTap - TrainingTap / 8;

  logic [NumPairs-1:0][DfeW-1:0] tap_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_read_q <= '0;
    end else if (tb_i.run && (tb_i.slot == SlotW'(0))) begin
      tap_read_q <= slc_align_tap_i;
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic signed [AlignW-1:0] align;

    assign align = $signed(align_all_status_o.pair[p]);

    a_range :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_status_o.pair[p] != AlignW'(2));

    // Every move of a pair falls inside its own block
    a_apply_blocked :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_move_o.apply[p] |-> align_all_move_o.block[p]);

    a_never_reference :
    assert property (@(posedge clk_i) disable iff (checks_off)
        decide[p] |-> cfg_i.ref_pair != PairIdxW'(p));

    // A move in the DFE state, or after a return, is the retry
    a_dfe_retry_only :
    assert property (@(posedge clk_i) disable iff (checks_off)
        decide[p] && (seq_align_state_i == SeqDfe) |-> returns_q[p] == AlignReturnsW'(1) && align == 2'sd0);

    a_retry_level :
    assert property (@(posedge clk_i) disable iff (checks_off)
        decide[p] && (returns_q[p] != '0) |->
        returns_q[p] == AlignReturnsW'(1) && align == 2'sd0 &&
        (64'(mon_align_mse_i[p]) < (64'(1) << AlignRetryMseShift)));

    // Every decision rests on the taps held in its window. A tap read in the
    // last slot is still on the input at the window edge.
    logic [FfeW-1:0] pre_read;
    logic [FfeW-1:0] post_read;
    logic signed [LevelW-1:0] pre;
    logic signed [LevelW-1:0] post;

    assign pre_read = (PreSlot == SlotW'(2)) ? ffe_align_pre_i[p] : pre_read_q[p];
    assign post_read = (PostSlot == SlotW'(2)) ? ffe_align_post_i[p] : post_read_q[p];
    assign pre = $signed({pre_read[FfeW-1], pre_read});
    assign post = $signed({post_read[FfeW-1], post_read});

    a_minus_past_levels :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && decide[p] && !later[p] |->
        (cfg_i.align.minus != '0) && (pre <= minus_level) && (pre - post <= minus_level));

    a_plus_past_level :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && decide[p] && later[p] |->
        (cfg_i.align.plus != '0) && (pre >= plus_level));

    // One step at the edge of an applied move, in its direction
    logic step_q;
    logic signed [AlignW-1:0] stepped_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q <= 1'b0;
        stepped_q <= '0;
      end else begin
        step_q <= window_load && !seq_align_restart_i && align_all_move_o.apply[p];
        stepped_q <= align_all_move_o.later[p] ? align + 2'sd1 : align - 2'sd1;
      end
    end

    a_step :
    assert property (@(posedge clk_i) disable iff (checks_off) step_q |-> align == stepped_q);

    a_hold :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && !seq_align_restart_i && !align_all_move_o.apply[p] |=>
        $stable(
        align_all_status_o.pair[p]
    ));

    // Gain following, 4095 windows from the edge of a move by -1
    logic [11:0] follow_left_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        follow_left_q <= '0;
      end else if (window_load) begin
        if (seq_align_restart_i || fail[p]) begin
          follow_left_q <= '0;
        end else if (align_all_move_o.apply[p] && !align_all_move_o.later[p]) begin
          follow_left_q <= 12'd4095;
        end else if (follow_left_q != '0) begin
          follow_left_q <= follow_left_q - 12'd1;
        end
      end
    end

    a_follow_windows :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_slc_follow_o[p] == (follow_left_q != '0));

    // A pair moved by -1 returns exactly when its tap 1 reads under the level
    // or it stalls after the grace, outside its block, while the choice can
    // still change
    logic signed [DfeW-1:0] tap_read;
    logic stall_due;
    logic return_due;

    assign tap_read = tap_read_q[p];
    assign stall_due = (follow_left_q != '0) &&
        (32'(follow_left_q) <= 4095 - AlignStallWindows) &&
        (64'(mon_align_mse_i[p]) >= (64'(1) << AlignStallMseShift));
    assign return_due = (align == -2'sd1) && !align_all_move_o.block[p] &&
        !align_all_status_o.done && (seq_align_state_i inside {SeqFfe, SeqNext, SeqDfe}) &&
        ((int'(tap_read) < TapSlideLevel) || stall_due);

    a_return_rule :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load |-> fail[p] == return_due);

    a_return_no_move :
    assert property (@(posedge clk_i) disable iff (checks_off)
        fail[p] |-> !decide[p] && !align_all_move_o.apply[p] && !align_all_move_o.block[p]);

    a_return_clears :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && fail[p] && !seq_align_restart_i |=>
        align_all_status_o.pair[p] == AlignW'(-1) && align_all_move_o.block[p] &&
        !align_slc_follow_o[p]);

    // A return acts two windows after its decision with later and undo set,
    // unless a restart drops it
    logic [1:0] fail_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fail_age_q <= '0;
      end else if (window_load) begin
        fail_age_q <= {fail_age_q[0] && !seq_align_restart_i, fail[p]};
      end
    end

    a_undo_applies :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_move_o.undo[p] |-> align_all_move_o.apply[p] && align_all_move_o.later[p] &&
        (align == -2'sd1));

    a_undo_timing :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_move_o.undo[p] == (fail_age_q[1] && !seq_align_restart_i));

    a_undo_step :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && align_all_move_o.undo[p] |=> align_all_status_o.pair[p] == '0);

    // Returns counted up to two, cleared by a restart
    int unsigned returns_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        returns_seen_q <= 0;
      end else if (restart_edge) begin
        returns_seen_q <= 0;
      end else if (window_load && fail[p] && (returns_seen_q < 2)) begin
        returns_seen_q <= returns_seen_q + 1;
      end
    end

    a_returns_count :
    assert property (@(posedge clk_i) disable iff (checks_off) 32'(returns_q[p]) == returns_seen_q);

    a_returns_range :
    assert property (@(posedge clk_i) disable iff (checks_off) returns_q[p] <= AlignReturnsW'(2));

    // After the second return the pair is not moved again until a restart
    a_final_no_move :
    assert property (@(posedge clk_i) disable iff (checks_off) returns_seen_q == 2 |-> !decide[p]);

    assign retry_wait[p] = (returns_seen_q == 1) && (align == 2'sd0);

  end

endmodule
