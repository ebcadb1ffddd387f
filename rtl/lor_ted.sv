// Timing loop
//
// We run the detector on the reference pair only. It correlates the previous
// slicer error with the sign of the current training symbol, or in data mode
// with three quarters of the unreduced decision, against a programmable
// first-precursor target, so the postcursor ISI that the DFE removes never
// enters it. A proportional and integral loop feeds a 28-bit phase accumulator
// whose bits 23 to 14 go to the AFE in the slave role, where the integrator
// keeps turning the phase in every window and the gains shift in gears. In the
// master role a slew-limited follower with a deadband drives the code instead,
// a step across a whole symbol is sent out as a realignment, and a step that
// would take the transmit lines out of their range is blocked. In the slave
// role the loop first acquires the frequency in the echo state, on a
// sign-decision Mueller-Muller detector of the residual errors.
module lor_ted
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The round phase, most configuration fields and most slicer fields are not used here
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_ted_loop_i,
    input slicer_out_t [NumPairs-1:0] slc_ted_out_s9_i,
    // verilator lint_on UNUSEDSIGNAL
    input seq_state_e seq_ted_state_i,
    input logic seq_ted_restart_i,
    input logic mon_ted_diag_busy_i,
    input logic [NumPairs-1:0][31:0] mon_ted_mse_i,
    input logic [NumPairs-1:0] slc_ted_qualify_i,
    output logic [PhaseCodeW-1:0] ted_afe_phase_o,
    output realign_t ted_all_realign_o,
    output logic signed [LineOffW-1:0] ted_afe_line_target_o,
    output logic ted_seq_line_block_o,
    output logic ted_csr_line_block_o,
    output logic ted_csr_freq_locked_o,
    output logic [TedGearW-1:0] ted_csr_gear_o,
    output irq_events_t ted_csr_irq_o,
    output logic ted_csr_phase_acquired_o
);

  // Target weight and error weight of the detector
  localparam int unsigned TargetShift = 7;
  localparam int unsigned ErrShift = 9;

  localparam int unsigned SlewW = 8;
  localparam int unsigned AcquireW = 16;
  localparam int unsigned CodeMax = (1 << PhaseCodeW) - 1;
  // The loop phase may lead the follower by the deadband plus this margin,
  // just enough for a crossing
  localparam int unsigned LimitMargin = CrossHysteresis + 1;
  // Windows after the data announcement without a crossing
  localparam int unsigned DataSettle = 64;
  localparam int unsigned DataSettleW = 7;
  // Hold of the loop until the reference pair has trained
  localparam int unsigned MseW = 32;
  localparam int unsigned HoldLevelW = 5;
  localparam int unsigned HoldCountW = 16;
  // The step level 2^(LEVEL + 1) reaches 2^32 at LEVEL 31, above every MSE
  localparam int unsigned HoldCompareW = MseW + 1;
  localparam int unsigned HoldStepMargin = 1;
  // Detector width for the rounding carry, wide enough for every loop shift
  localparam int unsigned LoopShiftW = 5;
  localparam int unsigned RoundW = 1 << LoopShiftW;

  // Carry of rs(value, shift) over the floor shift. It is set when the half
  // bit is set and the value is positive or has a set bit below the half bit.
  function automatic logic round_carry(logic signed [RoundW-1:0] value,
                                       logic [LoopShiftW-1:0] shift);
    logic [RoundW-1:0] half_mask;
    if (shift == '0) return 1'b0;
    half_mask = RoundW'(1) << (shift - 1'b1);
    return ((value & half_mask) != '0) &&
        (!value[RoundW-1] || ((value & (half_mask - 1'b1)) != '0));
  endfunction

  logic window_load;
  logic detect_load;
  logic step_load;

  assign window_load = tb_i.win_edge & tb_i.run;
  assign detect_load = tb_i.run & (tb_i.slot == 2'd0);
  assign step_load   = tb_i.run & (tb_i.slot == 2'd1);

  // Reference pair, and the previous error and its triple for every pair. All
  // four are kept so that a change of REF_PAIR pairs the new symbol with the
  // new pair's error. The triple is formed a window ahead, off the data path.
  localparam int unsigned TripleW = ErrW + 2;
  localparam int unsigned DetectW = TripleW + SoftW;
  localparam int unsigned DataShift = 2;
  localparam int unsigned TrainShift = ErrShift + DataShift;
  localparam logic [DetectW-1:0] TrainLow = (DetectW'(1) << TrainShift) - 1'b1;

  // The acquisition detector works on z(n) = e(n) - rs(e(n - 1), 1). Half
  // the error and the previous z are kept for the next window.
  localparam int unsigned ResidualW = ErrW + 1;

  logic [PairIdxW-1:0] ref_pair;
  logic [NumPairs-1:0][ErrW-1:0] err_prev_q;
  logic [NumPairs-1:0][TripleW-1:0] err_triple_q;
  logic [NumPairs-1:0][ErrW-1:0] err_half_q;
  logic [NumPairs-1:0][ResidualW-1:0] residual_prev_q;
  logic [NumPairs-1:0][ErrW-1:0] err_half;
  logic [NumPairs-1:0][ResidualW-1:0] residual;

  assign ref_pair = cfg_i.ref_pair;

  // rs(value, 1), halves away from zero
  function automatic logic [ErrW-1:0] half_round(logic [ErrW-1:0] value);
    logic signed [ErrW-1:0] floor_half;
    floor_half = signed'(value) >>> 1;
    return floor_half + ErrW'(value[0] & !value[ErrW-1]);
  endfunction

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      err_half[p] = half_round(slc_ted_out_s9_i[p].err);
      residual[p] = ResidualW'(signed'(slc_ted_out_s9_i[p].err)) -
          ResidualW'(signed'(err_half_q[p]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_prev_q <= '0;
      err_triple_q <= '0;
      err_half_q <= '0;
      residual_prev_q <= '0;
    end else if (window_load) begin
      for (int p = 0; p < NumPairs; p++) begin
        err_prev_q[p] <= slc_ted_out_s9_i[p].err;
        err_triple_q[p] <= TripleW'(signed'(slc_ted_out_s9_i[p].err)) +
            (TripleW'(signed'(slc_ted_out_s9_i[p].err)) <<< 1);
        err_half_q[p] <= err_half[p];
        residual_prev_q[p] <= residual[p];
      end
    end
  end

  // Detector, slot 0. We form x = 4 ted + (0 to 3) in carry-save form, so
  // that ted is bits 29 to 2 of the sum. In data mode
  // x = 2^9 TARGET - 3 v e + 1 + [3 v e < 0], where -floor(y / 4) is taken
  // as floor((3 - y) / 4) and -(s + c) as ~s + ~c + 2. In the other modes
  // x = 2^9 TARGET -+ 2^11 e, with -2^11 e as (~e << 11) + 2^11. While the
  // slave role acquires, x = 2^11 (sg(z) z' - sg(z') z) without the target,
  // with z' the previous window's z and both negations taken the same way.
  logic signed [ErrW-1:0] err_prev;
  logic signed [SoftW-1:0] unreduced;
  logic data_mode;
  logic symbol_negative;
  logic product_negative;
  logic [DetectW-1:0] target_row;
  logic [DetectW-1:0] product_sum;
  logic [DetectW-1:0] product_carry;
  logic [DetectW-1:0] err_row;
  logic acquiring;
  logic residual_negative;
  logic residual_prev_positive;
  logic [DetectW-1:0] residual_row;
  logic [DetectW-1:0] residual_prev_row;
  logic [1:0] residual_fix;

  assign residual_negative = residual[ref_pair][ResidualW-1];
  assign residual_prev_positive = !residual_prev_q[ref_pair][ResidualW-1];
  assign residual_row = DetectW'(signed'(residual[ref_pair])) << TrainShift;
  assign residual_prev_row = DetectW'(signed'(residual_prev_q[ref_pair])) << TrainShift;
  assign residual_fix = 2'(residual_negative) + 2'(residual_prev_positive);

  assign err_prev = err_prev_q[ref_pair];
  assign unreduced = slc_ted_out_s9_i[ref_pair].unreduced;
  assign data_mode = slc_ted_out_s9_i[ref_pair].dec[0];
  assign symbol_negative = slc_ted_out_s9_i[ref_pair].sign;
  assign product_negative = (unreduced[SoftW-1] ^ err_prev[ErrW-1]) & (unreduced != '0) &
      (err_prev != '0);
  assign target_row = DetectW'({cfg_i.ted_target, (TargetShift + DataShift)'(0)});
  assign err_row = DetectW'(signed'(err_prev)) << TrainShift;

  lor_booth_mul #(
      .AW(TripleW),
      .BW(SoftW)
  ) u_product (
      .a_i(err_triple_q[ref_pair]),
      .b_i(unreduced),
      .sum_o(product_sum),
      .carry_o(product_carry)
  );

  logic [DetectW-1:0] row_a;
  logic [DetectW-1:0] row_b;
  logic [DetectW-1:0] row_c;
  logic [DetectW-1:0] detect_sum_q;
  logic [DetectW-1:0] detect_carry_q;

  always_comb begin
    if (acquiring) begin
      row_a = residual_negative ? ~residual_prev_row & ~TrainLow : residual_prev_row;
      row_b = residual_prev_positive ? ~residual_row & ~TrainLow : residual_row;
      row_c = DetectW'(residual_fix) << TrainShift;
    end else if (data_mode) begin
      row_a = target_row | DetectW'(3 + product_negative);
      row_b = ~product_sum;
      row_c = ~product_carry;
    end else if (symbol_negative) begin
      row_a = target_row;
      row_b = err_row;
      row_c = '0;
    end else begin
      row_a = target_row;
      row_b = ~err_row & ~((DetectW'(1) << TrainShift) - 1'b1);
      row_c = DetectW'(1) << TrainShift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_sum_q   <= '0;
      detect_carry_q <= '0;
    end else if (detect_load) begin
      detect_sum_q   <= row_a ^ row_b ^ row_c;
      detect_carry_q <= ((row_a & row_b) | (row_a & row_c) | (row_b & row_c)) << 1;
    end
  end

  // The two bits below ted only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DetectW-1:0] detect;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TedW-1:0] ted;

  assign detect = detect_sum_q + detect_carry_q;
  assign ted = detect[DataShift+:TedW];

  // Loop hold. While held the loop does not run, and a reference pair that
  // stays far above the release level is moved by half a symbol every STEP
  // windows, since a phase that puts much of the cursor into the pinned
  // precursor never trains. The step flips bit 23 rather than adding to it,
  // so the search never changes the whole-symbol part and cannot walk the
  // transmit lines to the end of their range. The MSE compares sit in slot 1.
  localparam logic [PhaseAccW-1:0] HalfSymbol = PhaseAccW'(1) << (PhaseCodeLsb + PhaseCodeW - 1);

  logic hold_release_q;
  logic [HoldCountW-1:0] hold_count_q;
  logic [MseW-1:0] mse_ref_q;
  logic hold_active;
  logic [HoldCompareW-1:0] mse_wide;
  logic [HoldCountW:0] hold_count_inc;
  logic [HoldLevelW:0] hold_step_shift;

  assign hold_active = (cfg_i.ted_hold_level != '0) & !hold_release_q;
  assign acquiring = seq_ted_loop_i.freq & !cfg_i.role_master & !hold_release_q;
  assign mse_wide = HoldCompareW'(mse_ref_q);
  assign hold_count_inc = {1'b0, hold_count_q} + 1'b1;
  assign hold_step_shift = {1'b0, cfg_i.ted_hold_level} + (HoldLevelW + 1)'(HoldStepMargin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mse_ref_q <= '0;
    end else if (detect_load) begin
      mse_ref_q <= mon_ted_mse_i[ref_pair];
    end
  end

  logic below_release_q;
  logic below_step_q;
  logic step_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_release_q <= 1'b0;
      below_step_q <= 1'b0;
      step_due_q <= 1'b0;
    end else if (step_load) begin
      below_release_q <= (mse_ref_q >> cfg_i.ted_hold_level) == '0;
      below_step_q <= (mse_wide >> hold_step_shift) == '0;
      step_due_q <= (cfg_i.ted_hold_step != '0) &&
          (hold_count_inc >= (HoldCountW + 1)'(cfg_i.ted_hold_step));
    end
  end

  logic hold_step;

  assign hold_step = seq_ted_loop_i.ted & hold_active & !below_step_q & step_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_release_q <= 1'b0;
      hold_count_q   <= '0;
    end else if (window_load) begin
      if (seq_ted_restart_i) begin
        hold_release_q <= 1'b0;
        hold_count_q   <= '0;
      end else begin
        if (seq_ted_loop_i.ted && below_release_q) hold_release_q <= 1'b1;
        if (seq_ted_loop_i.ted && hold_active) begin
          if (below_step_q || step_due_q) begin
            hold_count_q <= '0;
          end else if (hold_count_q != '1) begin
            hold_count_q <= hold_count_inc[HoldCountW-1:0];
          end
        end
      end
    end
  end

  // Follower state, declared here because the loop limit needs it
  logic [FollowW-1:0] follow_pos_q;
  logic [SlewW-1:0] slew_timer_q;
  logic [CrossHoldW-1:0] cross_hold_q;
  logic [AcquireW-1:0] acquire_count_q;
  logic acquired_q;

  // Loop steps. The detector sum and the gain shifts sit in slot 1, and the
  // phase sum, the integrator and the loop limit at the window edge. The
  // rounding carries of the shifts go in there as adder carries.
  logic signed [TedIntW-1:0] integ_q;
  logic [PhaseAccW-1:0] phase_q;

  // Every loop shift rounds halves away from zero. A floor would take half an
  // LSB from the integrator in every window and walk the phase early for good.
  logic signed [PhaseAccW-1:0] freq_floor;
  logic freq_carry;
  logic signed [PhaseAccW-1:0] freq_step_q;

  assign freq_floor = PhaseAccW'(integ_q >>> TedFreqShift);
  assign freq_carry = integ_q[TedFreqShift-1] &
      (!integ_q[TedIntW-1] | (|integ_q[TedFreqShift-2:0]));

  // The integrator holds through the window, so its share of the phase step
  // is ready after slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_step_q <= '0;
    end else if (detect_load) begin
      freq_step_q <= freq_floor + PhaseAccW'(freq_carry);
    end
  end

  // Gear shift, slave role only. Gear g uses KP_ACQ + g and KI_ACQ + 2 g,
  // each limited to its LOOP_GAIN value, and moves up by one every STEP
  // running windows until both limits are met or g is 15. The shifts are
  // taken in slot 0, off the path of the detector sum.
  logic [TedGearW-1:0] gear_q;
  logic [TedGearStepW-1:0] gear_count_q;
  logic gear_on;
  logic [5:0] gear_kp;
  logic [6:0] gear_ki;
  logic [4:0] kp_shift_q;
  logic [4:0] ki_shift_q;

  assign gear_on = !cfg_i.role_master && (cfg_i.ted_gear_step != '0);
  assign gear_kp = 6'(cfg_i.ted_gear_kp_acq) + 6'(gear_q);
  assign gear_ki = 7'(cfg_i.ted_gear_ki_acq) + 7'({gear_q, 1'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_shift_q <= '0;
      ki_shift_q <= '0;
    end else if (detect_load) begin
      kp_shift_q <= (gear_on && gear_kp < 6'(cfg_i.ted_kp_shift)) ? gear_kp[4:0] :
          cfg_i.ted_kp_shift;
      ki_shift_q <= (gear_on && gear_ki < 7'(cfg_i.ted_ki_shift)) ? gear_ki[4:0] :
          cfg_i.ted_ki_shift;
    end
  end

  logic signed [RoundW-1:0] ted_wide;
  logic signed [TedIntW-1:0] integ_floor;
  logic signed [PhaseAccW-1:0] prop_floor;
  logic signed [TedIntW-1:0] integ_floor_q;
  logic signed [PhaseAccW-1:0] prop_floor_q;
  logic integ_round_q;
  logic prop_round_q;

  assign ted_wide = RoundW'(ted);
  assign integ_floor = TedIntW'(ted) >>> ki_shift_q;
  assign prop_floor = PhaseAccW'(ted >>> kp_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_floor_q <= '0;
      prop_floor_q  <= '0;
      integ_round_q <= 1'b0;
      prop_round_q  <= 1'b0;
    end else if (step_load) begin
      integ_floor_q <= integ_floor;
      prop_floor_q  <= prop_floor;
      integ_round_q <= round_carry(ted_wide, ki_shift_q);
      prop_round_q  <= round_carry(ted_wide, kp_shift_q);
    end
  end

  // Phase before the proportional step, and its lead over the follower
  // without and with the limit, all in slot 1. The lead is read in bits 27
  // to 14 as a signed position difference.
  logic signed [FollowW-1:0] limit;
  logic [PhaseAccW-1:0] phase_base_q;
  logic [PhaseAccW-1:0] lead_base_q;
  logic [PhaseAccW-1:0] lead_high_base_q;
  logic [PhaseAccW-1:0] lead_low_base_q;

  assign limit = FollowW'(cfg_i.ted_deadband) + FollowW'(LimitMargin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_base_q <= '0;
      lead_base_q <= '0;
      lead_high_base_q <= '0;
      lead_low_base_q <= '0;
    end else if (step_load) begin
      phase_base_q <= phase_q + freq_step_q;
      lead_base_q <= phase_q + freq_step_q - {follow_pos_q, PhaseCodeLsb'(0)};
      lead_high_base_q <= phase_q + freq_step_q - {follow_pos_q + limit + 1'b1, PhaseCodeLsb'(0)};
      lead_low_base_q <= phase_q + freq_step_q - {follow_pos_q - limit, PhaseCodeLsb'(0)};
    end
  end

  // The phase wraps modulo 2^28 on purpose. Its top four bits count whole
  // symbols.
  logic [PhaseAccW-1:0] phase_next;
  logic [PhaseAccW-1:0] lead;
  logic [PhaseAccW-1:0] lead_high;
  logic [PhaseAccW-1:0] lead_low;

  assign phase_next = phase_base_q + prop_floor_q + PhaseAccW'(prop_round_q);
  assign lead = lead_base_q + prop_floor_q + PhaseAccW'(prop_round_q);
  assign lead_high = lead_high_base_q + prop_floor_q + PhaseAccW'(prop_round_q);
  assign lead_low = lead_low_base_q + prop_floor_q + PhaseAccW'(prop_round_q);

  // Integrator saturation
  logic signed [  TedIntW:0] integ_sum;
  logic signed [TedIntW-1:0] integ_d;

  assign integ_sum = {integ_q[TedIntW-1], integ_q} + {integ_floor_q[TedIntW-1], integ_floor_q} +
      (TedIntW + 1)'(integ_round_q);

  always_comb begin
    if (integ_sum[TedIntW] != integ_sum[TedIntW-1]) begin
      integ_d = integ_sum[TedIntW] ? TedIntW'(smin(TedIntW)) : TedIntW'(smax(TedIntW));
    end else begin
      integ_d = integ_sum[TedIntW-1:0];
    end
  end

  // Loop limit, master role only. A loop update is clamped to the follower
  // position plus or minus the limit, and a clamped window keeps the
  // integrator so that it cannot wind up while the follower catches up. A
  // lead of either sign cannot wrap once the limit is taken off, so the sign
  // bits of the three sums decide.
  logic loop_take;
  logic limit_high;
  logic limit_low;

  assign loop_take = ((seq_ted_loop_i.ted & !hold_active) | acquiring) &
      slc_ted_qualify_i[ref_pair];
  assign limit_high = cfg_i.role_master & !lead[PhaseAccW-1] & !lead_high[PhaseAccW-1];
  assign limit_low = cfg_i.role_master & lead[PhaseAccW-1] & lead_low[PhaseAccW-1];

  // Loop filter. Once the master-role phase is acquired the integrator
  // holds, because the partner is loop-timed to us and has no frequency
  // offset to track. It also holds in a window whose crossing is blocked at
  // the edge of the line range. In the slave role the phase advances by the
  // integrator in every window, so a hold of the loop keeps the acquired
  // frequency. A search step falls in a running window only when the loop
  // acquires with LOOP_START.TED at the echo state, and it then flips the
  // updated phase.
  logic line_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      phase_q <= '0;
    end else if (window_load) begin
      if (seq_ted_restart_i) begin
        integ_q <= '0;
        phase_q <= '0;
      end else if (loop_take) begin
        if (limit_high) begin
          phase_q <= {follow_pos_q + limit, PhaseCodeLsb'(0)};
        end else if (limit_low) begin
          phase_q <= {follow_pos_q - limit, PhaseCodeLsb'(0)};
        end else begin
          if (!acquired_q && !line_block_q) integ_q <= integ_d;
          phase_q <= hold_step ? phase_next ^ HalfSymbol : phase_next;
        end
      end else if (hold_step) begin
        phase_q <= (cfg_i.role_master ? phase_q : phase_base_q) ^ HalfSymbol;
      end else if (!cfg_i.role_master) begin
        phase_q <= phase_base_q;
      end
    end
  end

  // Gear state. The last-gear test of the advance is taken in slot 1.
  // FREQ_LOCKED is the same test on the values held in the window, without a
  // flop, because a flop would show the previous window's fields.
  logic [TedGearW-1:0] gear_inc;
  logic [TedGearStepW:0] gear_count_inc;
  logic gear_last_q;
  logic gear_due_q;
  logic gear_move;
  logic gear_last;

  assign gear_inc = gear_q + 1'b1;
  assign gear_count_inc = {1'b0, gear_count_q} + 1'b1;
  assign gear_last = (cfg_i.ted_gear_step == '0) || (gear_q == '1) ||
      ((gear_kp >= 6'(cfg_i.ted_kp_shift)) && (gear_ki >= 7'(cfg_i.ted_ki_shift)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_last_q <= 1'b0;
      gear_due_q  <= 1'b0;
    end else if (step_load) begin
      gear_last_q <= gear_last;
      gear_due_q  <= gear_count_inc >= (TedGearStepW + 1)'(cfg_i.ted_gear_step);
    end
  end

  assign gear_move = gear_on && loop_take && !gear_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q <= '0;
      gear_count_q <= '0;
    end else if (window_load) begin
      if (seq_ted_restart_i) begin
        gear_q <= '0;
        gear_count_q <= '0;
      end else if (gear_move && gear_due_q) begin
        gear_q <= gear_inc;
        gear_count_q <= '0;
      end else if (gear_move) begin
        gear_count_q <= gear_count_inc[TedGearStepW-1:0];
      end
    end
  end

  // Output follower, master role only. The difference to the loop phase is
  // taken in slot 0, the step is decided in slot 1 and taken at the window
  // edge, since the position moves only there.
  logic signed [FollowW-1:0] follow_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_diff_q <= '0;
    end else if (detect_load) begin
      follow_diff_q <= phase_q[PhaseCodeLsb+:FollowW] - follow_pos_q;
    end
  end

  // Windows without a crossing: export, the start of data after the
  // announcement, a diagnostics search and a frozen canceller
  logic [DataSettleW-1:0] data_settle_q;
  logic cross_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_settle_q <= '0;
    end else if (window_load) begin
      if (seq_ted_state_i == SeqExport) begin
        data_settle_q <= DataSettleW'(DataSettle);
      end else if (data_settle_q != '0) begin
        data_settle_q <= data_settle_q - 1'b1;
      end
    end
  end

  assign cross_block = (seq_ted_state_i == SeqExport) || (data_settle_q != '0) ||
      mon_ted_diag_busy_i || cfg_i.group[GrpEcHead].freeze || cfg_i.group[GrpEcTail].freeze ||
      cfg_i.group[GrpNext].freeze;

  // Step decision. The slew limit applies once the phase is acquired.
  localparam logic signed [FollowW-PhaseCodeW-1:0] WholeMax =
      (FollowW - PhaseCodeW)'(LineOffsetMax);

  logic signed [FollowW-1:0] deadband;
  logic signed [FollowW-1:0] cross_band;
  logic signed [FollowW-1:0] up_band;
  logic signed [FollowW-1:0] down_band;
  logic last_up_q;
  logic last_down_q;
  logic clear_of_edge;
  logic [SlewW-1:0] slew_min;
  logic step_allowed;
  logic at_code_top;
  logic at_code_bottom;
  logic want_up;
  logic want_down;
  logic cross_up;
  logic cross_down;
  logic cross_due_up;
  logic cross_due_down;
  logic signed [FollowW-PhaseCodeW-1:0] whole;
  logic signed [FollowW-PhaseCodeW-1:0] whole_up;
  logic signed [FollowW-PhaseCodeW-1:0] whole_down;
  logic range_up;
  logic range_down;
  logic near;
  logic [AcquireW:0] acquire_inc;
  logic acquire_full;

  assign deadband = FollowW'(cfg_i.ted_deadband);
  assign cross_band = deadband + FollowW'(CrossHysteresis);
  assign slew_min = (cfg_i.ted_slew == '0) ? SlewW'(1) : cfg_i.ted_slew;
  assign step_allowed = (cross_hold_q == '0) && (!acquired_q || slew_timer_q >= slew_min);
  assign at_code_top = follow_pos_q[PhaseCodeW-1:0] == PhaseCodeW'(CodeMax);
  assign at_code_bottom = follow_pos_q[PhaseCodeW-1:0] == '0;

  // Line range. A crossing that would take the whole-symbol part outside
  // +/-LineOffsetMax is blocked whatever the other inhibits say.
  assign whole = follow_pos_q[FollowW-1:PhaseCodeW];
  assign whole_up = whole + 1'b1;
  assign whole_down = whole - 1'b1;
  assign range_up = (whole_up > WholeMax) || (whole_up < -WholeMax);
  assign range_down = (whole_down > WholeMax) || (whole_down < -WholeMax);
  // Only a crossing back against the last one needs the hysteresis, so a
  // slow drift runs on through the boundary without waiting at the edge. The
  // last crossing is forgotten once the code is the hysteresis away from the
  // boundary.
  assign clear_of_edge = (follow_pos_q[PhaseCodeW-1:0] >= PhaseCodeW'(CrossHysteresis)) &&
      (follow_pos_q[PhaseCodeW-1:0] <= PhaseCodeW'(CodeMax - CrossHysteresis));
  assign up_band = last_down_q ? cross_band : deadband;
  assign down_band = last_up_q ? cross_band : deadband;
  assign cross_due_up = at_code_top && (follow_diff_q > up_band);
  assign cross_due_down = at_code_bottom && (follow_diff_q < -down_band);
  assign cross_up = cross_due_up && !cross_block && !range_up;
  assign cross_down = cross_due_down && !cross_block && !range_down;
  assign want_up = at_code_top ? cross_up : (follow_diff_q > deadband);
  assign want_down = at_code_bottom ? cross_down : (follow_diff_q < -deadband);
  assign near = (follow_diff_q <= deadband) && (follow_diff_q >= -deadband);
  assign acquire_inc = {1'b0, acquire_count_q} + 1'b1;
  assign acquire_full = acquire_inc >= (AcquireW + 1)'(cfg_i.ted_acquire);

  logic step_up_q;
  logic step_down_q;
  logic step_cross_q;
  logic [AcquireW-1:0] acquire_next_q;
  logic acquire_reach_q;
  logic acquire_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_up_q <= 1'b0;
      step_down_q <= 1'b0;
      step_cross_q <= 1'b0;
      line_block_q <= 1'b0;
      acquire_next_q <= '0;
      acquire_reach_q <= 1'b0;
      acquire_kept_q <= 1'b0;
    end else if (step_load) begin
      step_up_q <= step_allowed & want_up;
      step_down_q <= step_allowed & want_down;
      step_cross_q <= step_allowed & (cross_up | cross_down);
      line_block_q <= cfg_i.role_master & seq_ted_loop_i.ted & !seq_ted_restart_i & step_allowed &
          ((cross_due_up & range_up) | (cross_due_down & range_down));
      if (!near) begin
        acquire_next_q <= '0;
      end else if (acquire_full) begin
        acquire_next_q <= cfg_i.ted_acquire;
      end else begin
        acquire_next_q <= acquire_inc[AcquireW-1:0];
      end
      acquire_reach_q <= near & acquire_full & (cfg_i.ted_acquire != '0);
      acquire_kept_q  <= (acquire_count_q == cfg_i.ted_acquire) & (cfg_i.ted_acquire != '0);
    end
  end

  // Follower state. It runs in every enabled master-role window and keeps
  // its value otherwise. A restart loads the hold, so that no crossing can
  // reach the coefficient clear that follows it.
  logic follow_run;

  assign follow_run = window_load & cfg_i.role_master & seq_ted_loop_i.ted & !seq_ted_restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_pos_q <= '0;
      slew_timer_q <= '0;
      cross_hold_q <= '0;
      last_up_q <= 1'b0;
      last_down_q <= 1'b0;
    end else if (window_load && seq_ted_restart_i) begin
      follow_pos_q <= '0;
      slew_timer_q <= '0;
      cross_hold_q <= CrossHoldW'(CrossHold);
      last_up_q <= 1'b0;
      last_down_q <= 1'b0;
    end else if (follow_run) begin
      if (step_up_q) begin
        follow_pos_q <= follow_pos_q + 1'b1;
      end else if (step_down_q) begin
        follow_pos_q <= follow_pos_q - 1'b1;
      end
      if (step_up_q || step_down_q) begin
        slew_timer_q <= SlewW'(1);
      end else if (slew_timer_q != '1) begin
        slew_timer_q <= slew_timer_q + 1'b1;
      end
      if (step_cross_q) begin
        last_up_q   <= step_up_q;
        last_down_q <= step_down_q;
      end else if (clear_of_edge) begin
        last_up_q   <= 1'b0;
        last_down_q <= 1'b0;
      end
      if (step_cross_q) begin
        cross_hold_q <= CrossHoldW'(CrossHold);
      end else if (cross_hold_q != '0) begin
        cross_hold_q <= cross_hold_q - 1'b1;
      end
    end
  end

  // Acquisition. Only windows in which the loop runs count, because a held
  // loop sits at d = 0 by construction and would look acquired before its
  // release. A search step clears the count. The bit clears in the windows in
  // which the follower does not run. An enabled window in which the loop does
  // not run keeps the count, and a full count sets the bit there as well, so
  // that a loop enabled again after refresh is acquired even while Q_r is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_count_q <= '0;
      acquired_q <= 1'b0;
    end else if (window_load && seq_ted_restart_i) begin
      acquire_count_q <= '0;
      acquired_q <= 1'b0;
    end else if (follow_run) begin
      if (loop_take) begin
        acquire_count_q <= acquire_next_q;
        acquired_q <= acquired_q | acquire_reach_q;
      end else if (hold_step) begin
        acquire_count_q <= '0;
      end else begin
        acquired_q <= acquired_q | acquire_kept_q;
      end
    end else if (window_load) begin
      acquired_q <= 1'b0;
    end
  end

  // Realignment, held in the one window that first carries the new code
  realign_t realign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      realign_q <= '0;
    end else if (window_load) begin
      realign_q <= '0;
      if (follow_run && step_cross_q) begin
        realign_q.valid   <= 1'b1;
        realign_q.forward <= step_up_q;
      end
    end
  end

  // Line block status and interrupt. The block of window T is held in
  // window T + 1, and the event pulses in the slot-0 cycle after the edge
  // that starts a run of blocked windows.
  logic line_status_q;
  irq_events_t irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_status_q <= 1'b0;
    end else if (window_load) begin
      line_status_q <= line_block_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= '0;
      irq_q.line_block <= window_load & line_block_q & !line_status_q;
    end
  end

  assign ted_all_realign_o = realign_q;
  assign ted_afe_line_target_o = follow_pos_q[PhaseCodeW+:LineOffW];
  assign ted_seq_line_block_o = line_block_q;
  assign ted_csr_line_block_o = line_status_q;
  assign ted_csr_freq_locked_o = !cfg_i.role_master && !hold_active && gear_last;
  assign ted_csr_gear_o = gear_q;
  assign ted_csr_irq_o = irq_q;
  assign ted_csr_phase_acquired_o = acquired_q;
  assign ted_afe_phase_o = cfg_i.role_master ? follow_pos_q[PhaseCodeW-1:0] :
      phase_q[PhaseCodeLsb+:PhaseCodeW];

endmodule
