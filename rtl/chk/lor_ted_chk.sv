// Timing loop checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_ted_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_ted_loop_i,
    input seq_state_e seq_ted_state_i,
    input logic seq_ted_restart_i,
    input logic mon_ted_diag_busy_i,
    input logic [NumPairs-1:0][31:0] mon_ted_mse_i,
    input slicer_out_t [NumPairs-1:0] slc_ted_out_s9_i,
    input logic [NumPairs-1:0] slc_ted_qualify_i,
    input logic [PhaseCodeW-1:0] ted_afe_phase_o,
    input realign_t ted_all_realign_o,
    input logic signed [LineOffW-1:0] ted_afe_line_target_o,
    input logic ted_seq_line_block_o,
    input logic ted_csr_line_block_o,
    input logic ted_csr_freq_locked_o,
    input logic [TedGearW-1:0] ted_csr_gear_o,
    input irq_events_t ted_csr_irq_o,
    input logic ted_csr_phase_acquired_o,
    input logic signed [TedW-1:0] ted,
    input logic signed [TedIntW-1:0] integ_floor_q,
    input logic integ_round_q,
    input logic [PhaseAccW-1:0] phase_next,
    input logic signed [TedIntW-1:0] integ_q,
    input logic [PhaseAccW-1:0] phase_q,
    input logic [FollowW-1:0] follow_pos_q,
    input logic last_up_q,
    input logic last_down_q,
    input logic loop_take
);

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic reset_seen_q;
  logic checks_off;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign checks_off = !rst_ni || !reset_seen_q;

  logic window_load;

  assign window_load = tb_i.win_edge & tb_i.run;

  // rs(value, shift), halves away from zero
  function automatic longint round_shift(longint value, int unsigned shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1)) - (value < 0 ? 1 : 0)) >>> shift;
  endfunction

  // Previous two errors of every pair, kept apart from the design
  longint err_prev_q  [NumPairs];
  longint err_before_q[NumPairs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPairs; p++) begin
        err_prev_q[p]   <= 0;
        err_before_q[p] <= 0;
      end
    end else if (window_load) begin
      for (int p = 0; p < NumPairs; p++) begin
        err_prev_q[p]   <= longint'($signed(slc_ted_out_s9_i[p].err));
        err_before_q[p] <= err_prev_q[p];
      end
    end
  end

  // Gear index and count of running windows, kept apart from the design
  int unsigned gear_model_q;
  int unsigned gear_count_model_q;
  logic gear_on;
  int unsigned kp_gear;
  int unsigned ki_gear;

  function automatic logic gear_is_last(int unsigned gear, csr_cfg_t cfg);
    return cfg.ted_gear_step == 0 || gear == 15 ||
        (int'(cfg.ted_gear_kp_acq) + gear >= int'(cfg.ted_kp_shift) &&
        int'(cfg.ted_gear_ki_acq) + 2 * gear >= int'(cfg.ted_ki_shift));
  endfunction

  assign gear_on = !cfg_i.role_master && cfg_i.ted_gear_step != 0;

  always_comb begin
    kp_gear = int'(cfg_i.ted_kp_shift);
    ki_gear = int'(cfg_i.ted_ki_shift);
    if (gear_on) begin
      if (int'(cfg_i.ted_gear_kp_acq) + gear_model_q < kp_gear) begin
        kp_gear = int'(cfg_i.ted_gear_kp_acq) + gear_model_q;
      end
      if (int'(cfg_i.ted_gear_ki_acq) + 2 * gear_model_q < ki_gear) begin
        ki_gear = int'(cfg_i.ted_gear_ki_acq) + 2 * gear_model_q;
      end
    end
  end

  // Expected detector and loop state in plain integer arithmetic. The loop
  // state is a flop of its own, compared with the unit in every cycle.
  longint ted_expected;
  longint residual;
  longint residual_prev;
  logic acquiring;
  longint flywheel;
  longint integ_step;
  longint integ_wide;
  longint integ_next;
  longint phase_expected;
  longint limit_diff;
  longint limit;
  longint integ_model_q;
  longint phase_model_q;
  int unsigned ref_pair;
  logic loop_update;
  logic limit_high;
  logic limit_low;

  always_comb begin
    ref_pair = int'(cfg_i.ref_pair);
    residual = longint'($signed(slc_ted_out_s9_i[ref_pair].err)) -
        round_shift(err_prev_q[ref_pair], 1);
    residual_prev = err_prev_q[ref_pair] - round_shift(err_before_q[ref_pair], 1);
    if (acquiring) begin
      ted_expected = ((residual >= 0 ? residual_prev : -residual_prev) -
                      (residual_prev >= 0 ? residual : -residual)) * 512;
    end else if (slc_ted_out_s9_i[ref_pair].dec[0]) begin
      // The slicer sets the lowest decision bit in data mode only
      ted_expected = longint'(cfg_i.ted_target) * 128 - round_shift(
          3 * longint'($signed(slc_ted_out_s9_i[ref_pair].unreduced)) * err_prev_q[ref_pair], 2);
    end else begin
      ted_expected = longint'(cfg_i.ted_target) * 128 -
          (slc_ted_out_s9_i[ref_pair].sign ? -512 : 512) * err_prev_q[ref_pair];
    end
    integ_step = round_shift(ted_expected, ki_gear);
    integ_wide = integ_model_q + integ_step;
    integ_next = (integ_wide > smax(TedIntW)) ?
        smax(TedIntW) : (integ_wide < smin(TedIntW)) ? smin(TedIntW) : integ_wide;
    phase_expected = (phase_model_q + round_shift(ted_expected, kp_gear) +
                      round_shift(integ_model_q, TedFreqShift)) & ((longint'(1) <<< PhaseAccW) - 1);
    flywheel = (phase_model_q + round_shift(integ_model_q, TedFreqShift)) &
        ((longint'(1) <<< PhaseAccW) - 1);
    limit = longint'(cfg_i.ted_deadband) + longint'(CrossHysteresis) + 1;
    limit_diff = ((phase_expected >>> PhaseCodeLsb) - longint'(follow_pos_q)) &
        ((longint'(1) <<< FollowW) - 1);
    if (limit_diff >= (longint'(1) <<< (FollowW - 1))) limit_diff -= longint'(1) <<< FollowW;
    limit_high = cfg_i.role_master && limit_diff > limit;
    limit_low  = cfg_i.role_master && limit_diff < -limit;
  end

  // Loop hold, with its own release bit and step counter
  logic   hold_release_q;
  longint hold_count_q;
  longint mse_ref;
  logic   held;
  logic   hold_below_step;
  logic   hold_step;

  assign mse_ref = longint'(mon_ted_mse_i[ref_pair]);
  assign held = cfg_i.ted_hold_level != 0 && !hold_release_q;
  assign acquiring = seq_ted_loop_i.freq && !cfg_i.role_master && !hold_release_q;
  assign hold_below_step = mse_ref < (longint'(1) <<< (cfg_i.ted_hold_level + 1));
  assign hold_step = window_load && seq_ted_loop_i.ted && held && !hold_below_step &&
      cfg_i.ted_hold_step != 0 && hold_count_q + 1 >= longint'(cfg_i.ted_hold_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_release_q <= 1'b0;
      hold_count_q   <= 0;
    end else if (window_load && seq_ted_restart_i) begin
      hold_release_q <= 1'b0;
      hold_count_q   <= 0;
    end else if (window_load && seq_ted_loop_i.ted) begin
      if (mse_ref < (longint'(1) <<< cfg_i.ted_hold_level)) hold_release_q <= 1'b1;
      if (held) begin
        hold_count_q <= (hold_below_step || hold_step) ? 0 :
            (hold_count_q < 65535) ? hold_count_q + 1 : 65535;
      end
    end
  end

  assign loop_update = window_load && slc_ted_qualify_i[ref_pair] &&
      ((seq_ted_loop_i.ted && !held) || acquiring);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_model_q <= 0;
      phase_model_q <= 0;
    end else if (window_load && seq_ted_restart_i) begin
      integ_model_q <= 0;
      phase_model_q <= 0;
    end else if (loop_update && (limit_high || limit_low)) begin
      phase_model_q <= ((longint'(follow_pos_q) + (limit_high ? limit : -limit)) &
          ((longint'(1) <<< FollowW) - 1)) <<< PhaseCodeLsb;
    end else if (loop_update) begin
      if (!ted_csr_phase_acquired_o && !ted_seq_line_block_o) integ_model_q <= integ_next;
      phase_model_q <= hold_step ? phase_expected ^ (longint'(1) <<< 23) : phase_expected;
    end else if (hold_step) begin
      phase_model_q <= (cfg_i.role_master ? phase_model_q : flywheel) ^ (longint'(1) <<< 23);
    end else if (window_load && !cfg_i.role_master) begin
      phase_model_q <= flywheel;
    end
  end

  // Gear moves
  int unsigned gear_next;

  always_comb begin
    gear_next = gear_model_q;
    if (seq_ted_restart_i) begin
      gear_next = 0;
    end else if (gear_on && loop_update && !gear_is_last(
            gear_model_q, cfg_i
        ) && gear_count_model_q + 1 >= int'(cfg_i.ted_gear_step)) begin
      gear_next = gear_model_q + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_model_q <= 0;
      gear_count_model_q <= 0;
    end else if (window_load) begin
      gear_model_q <= gear_next;
      if (seq_ted_restart_i || gear_next != gear_model_q) begin
        gear_count_model_q <= 0;
      end else if (gear_on && loop_update && !gear_is_last(gear_model_q, cfg_i)) begin
        gear_count_model_q <= gear_count_model_q + 1;
      end
    end
  end

  a_gear :
  assert property (@(posedge clk_i) disable iff (checks_off) int'(ted_csr_gear_o) == gear_model_q);

  // Locked once released in the last gear, slave role only
  a_freq_locked :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ted_csr_freq_locked_o == (!cfg_i.role_master && !held &&
      gear_is_last(
      gear_model_q, cfg_i
  )));

  a_detector :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && tb_i.slot == 2'd1) |-> longint'(ted) == ted_expected);

  a_loop_steps :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && tb_i.slot == 2'd2) |->
      (longint'(integ_floor_q) + longint'(integ_round_q) == integ_step &&
      longint'(phase_next) == phase_expected));

  a_loop_state :
  assert property (@(posedge clk_i) disable iff (checks_off)
      longint'(integ_q) == integ_model_q && longint'(phase_q) == phase_model_q);

  a_phase_code :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ted_afe_phase_o == (cfg_i.role_master ?
      follow_pos_q[PhaseCodeW-1:0] : phase_q[PhaseCodeLsb+:PhaseCodeW]));

  a_phase_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) !tb_i.win_edge |=> ($stable(
      ted_afe_phase_o
  ) || $changed(
      cfg_i.role_master
  )));

  // Follower moves, seen one window after the edge that made them
  localparam int unsigned GapMax = 1023;

  logic [FollowW-1:0] pos_prev_q;
  logic restart_prev_q;
  int unsigned slew_prev_q;
  logic [FollowW-1:0] pos_delta;
  logic pos_moved;
  logic pos_crossed;
  int unsigned step_gap_q;
  int unsigned realign_gap_q;
  int unsigned hold_left_q;
  logic follow_enabled;
  int unsigned settle_q;
  logic block_prev_q;
  longint limit_prev_q;
  logic master_prev_q;
  logic loop_prev_q;
  logic signed [FollowW-1:0] lead_short;
  longint lead;

  assign pos_delta = follow_pos_q - pos_prev_q;
  assign follow_enabled = cfg_i.role_master && seq_ted_loop_i.ted && !seq_ted_restart_i;
  assign pos_moved = (follow_pos_q != pos_prev_q) && !restart_prev_q;
  assign pos_crossed = pos_moved &&
      (follow_pos_q[FollowW-1:PhaseCodeW] != pos_prev_q[FollowW-1:PhaseCodeW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_prev_q <= '0;
      restart_prev_q <= 1'b0;
      slew_prev_q <= 1;
      step_gap_q <= 0;
      realign_gap_q <= GapMax;
      hold_left_q <= 0;
      settle_q <= 0;
      block_prev_q <= 1'b0;
      limit_prev_q <= 0;
      master_prev_q <= 1'b0;
      loop_prev_q <= 1'b0;
    end else if (window_load) begin
      pos_prev_q <= follow_pos_q;
      restart_prev_q <= seq_ted_restart_i;
      slew_prev_q <= (!ted_csr_phase_acquired_o || cfg_i.ted_slew == '0) ? 1 : int'(cfg_i.ted_slew);
      settle_q <= (seq_ted_state_i == SeqExport) ? 64 : (settle_q != 0) ? settle_q - 1 : 0;
      block_prev_q <= seq_ted_state_i == SeqExport || settle_q != 0 || mon_ted_diag_busy_i ||
          cfg_i.group[GrpEcHead].freeze || cfg_i.group[GrpEcTail].freeze ||
          cfg_i.group[GrpNext].freeze;
      limit_prev_q <= longint'(cfg_i.ted_deadband) + longint'(CrossHysteresis) + 1;
      master_prev_q <= cfg_i.role_master;
      loop_prev_q <= loop_update;
      if (pos_moved) begin
        step_gap_q <= 1;
      end else if (step_gap_q < GapMax) begin
        step_gap_q <= step_gap_q + 1;
      end
      if (ted_all_realign_o.valid) begin
        realign_gap_q <= 1;
        hold_left_q   <= CrossHold;
      end else begin
        if (realign_gap_q < GapMax) realign_gap_q <= realign_gap_q + 1;
        if (hold_left_q != 0) hold_left_q <= hold_left_q - 1;
      end
      if (seq_ted_restart_i) hold_left_q <= CrossHold;
    end
  end

  assign lead_short = phase_q[PhaseCodeLsb+:FollowW] - pos_prev_q;
  assign lead = longint'(lead_short);

  a_step_size :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && pos_moved) |-> (pos_delta == FollowW'(1) || pos_delta == '1));

  a_step_slew :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && pos_moved) |-> step_gap_q >= slew_prev_q);

  a_realign_on_crossing :
  assert property (@(posedge clk_i) disable iff (checks_off)
      tb_i.run |-> (ted_all_realign_o.valid == pos_crossed));

  a_realign_direction :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && ted_all_realign_o.valid) |->
      ted_all_realign_o.forward == (pos_delta == FollowW'(1)));

  a_realign_not_blocked :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && ted_all_realign_o.valid) |-> !block_prev_q);

  a_loop_limit :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && master_prev_q && loop_prev_q && !restart_prev_q) |->
      (lead <= limit_prev_q && lead >= -limit_prev_q));

  a_realign_one_window :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && ted_all_realign_o.valid) |=> !ted_all_realign_o.valid);

  a_realign_one_pending :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && ted_all_realign_o.valid) |->
      (realign_gap_q > RealignShiftDelay + 1 && realign_gap_q > CrossHold));

  a_code_held_after_crossing :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && hold_left_q != 0 && !restart_prev_q) |-> !pos_moved);

  // Line range. The whole-symbol part stays within +/-LineOffsetMax, goes
  // out as the line target, and a crossing at either end is blocked in every
  // enabled master-role window that would take it.
  localparam int unsigned CodeMax = (1 << PhaseCodeW) - 1;

  logic signed [FollowW-PhaseCodeW-1:0] whole;
  logic signed [FollowW-1:0] follow_diff;
  int unsigned enabled_hold_q;
  logic block_due_up;
  logic block_due_down;
  logic block_prev_window_q;

  assign whole = follow_pos_q[FollowW-1:PhaseCodeW];
  assign follow_diff = phase_q[PhaseCodeLsb+:FollowW] - follow_pos_q;
  // Only a crossing back against the last one needs the hysteresis
  assign block_due_up = int'(follow_pos_q[PhaseCodeW-1:0]) == CodeMax &&
      int'(whole) == LineOffsetMax &&
      int'(follow_diff) > int'(cfg_i.ted_deadband) + (last_down_q ? int'(CrossHysteresis) : 0);
  assign block_due_down = follow_pos_q[PhaseCodeW-1:0] == '0 &&
      int'(whole) == -int'(LineOffsetMax) &&
      int'(follow_diff) < -(int'(cfg_i.ted_deadband) + (last_up_q ? int'(CrossHysteresis) : 0));

  // Crossing hold in enabled windows, as the follower counts it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_hold_q <= 0;
      block_prev_window_q <= 1'b0;
    end else if (window_load) begin
      block_prev_window_q <= ted_seq_line_block_o;
      // A crossing loads the hold at the edge before its window C, so in
      // window C it still reads CrossHold
      if (seq_ted_restart_i) begin
        enabled_hold_q <= CrossHold;
      end else if (ted_all_realign_o.valid) begin
        enabled_hold_q <= follow_enabled ? CrossHold - 1 : CrossHold;
      end else if (follow_enabled && enabled_hold_q != 0) begin
        enabled_hold_q <= enabled_hold_q - 1;
      end
    end
  end

  a_line_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      int'(whole) <= int'(LineOffsetMax) && int'(whole) >= -int'(LineOffsetMax));

  a_line_target :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ted_afe_line_target_o == whole[LineOffW-1:0]);

  a_line_block_cause :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && ted_seq_line_block_o) |->
      (cfg_i.role_master && follow_enabled && (block_due_up || block_due_down)));

  a_line_block_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && cfg_i.role_master && follow_enabled && enabled_hold_q == 0 &&
      !ted_csr_phase_acquired_o && (block_due_up || block_due_down)) |-> ted_seq_line_block_o);

  a_line_block_holds_follower :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && ted_seq_line_block_o) |=> $stable(
      follow_pos_q
  ));

  a_line_block_status :
  assert property (@(posedge clk_i) disable iff (checks_off)
      tb_i.run |-> ted_csr_line_block_o == block_prev_window_q);

  a_line_block_irq :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ted_csr_irq_o == irq_events_t'(0) || ted_csr_irq_o == irq_events_t
'{line_block: 1'b1, default: 1'b0}
  );

  a_line_block_irq_edge :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load |=> ted_csr_irq_o.line_block == (ted_csr_line_block_o && !$past(
      ted_csr_line_block_o
  )));

  a_line_block_irq_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !window_load |=> !ted_csr_irq_o.line_block);

  // The slave-role code wraps through whole symbols at a frequency offset,
  // and nothing downstream may take that for a line move
  a_slave_line_target :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (!cfg_i.role_master && !(window_load && seq_ted_restart_i)) |=> $stable(
      ted_afe_line_target_o
  ));

  a_loop_take :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load |-> loop_take == loop_update);

  a_slave_no_realign :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && !cfg_i.role_master) |->
      (!ted_all_realign_o.valid && !ted_csr_phase_acquired_o));

endmodule
