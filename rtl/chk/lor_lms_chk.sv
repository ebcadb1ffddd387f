// Bound checker of lor_lms
//
// Every tap is placed from its own index with the map of the specification,
// not with the engine's table, and then watched in its slot: the lane must
// read it there, decide on it, write it three cycles later, and see it again
// within four symbols.
module lor_lms_chk
  import lor_pkg::*;
  import lor_lms_slot_pkg::RegressorW;
(
    input logic clk_i,
    input logic rst_ni,
    // Only run, slot, phase and the reference pair are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input group_ctrl_t [NumGroups-1:0] seq_lms_group_i,
    input logic seq_lms_restart_i,
    // Only the valid bit and the write requests are watched here
    /* verilator lint_off UNUSEDSIGNAL */
    input realign_t ted_lms_realign_i,
    input coef_req_t csr_lms_coef_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_lms_txline_s0_i,
    input logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_i,
    input slicer_out_t [NumPairs-1:0] slc_lms_out_s9_i,
    input logic [NumPairs-1:0] slc_lms_qualify_i,
    input logic [NumPairs-1:0][DfeTaps-1:0] slc_lms_dec_hist_s9_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0] lms_ec_wen_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef_i,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0] lms_ffe_wen_o,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef_i,
    input logic [DfeLmsLanes-1:0] lms_slc_wen_o,
    input logic [LmsMulLanes-1:0][RegressorW-1:0] lane_regressor,
    input logic [LmsMulLanes-1:0][CoefW-1:0] lane_coef,
    input logic [LmsMulLanes-1:0][ErrW-1:0] lane_err,
    input coef_group_e [LmsMulLanes-1:0] lane_group,
    input logic [LmsMulLanes-1:0] lane_update,
    input logic [DfeLmsLanes-1:0] dfe_sign,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] dfe_coef,
    input logic [DfeLmsLanes-1:0][ErrW-1:0] dfe_err,
    input logic [DfeLmsLanes-1:0] dfe_update
);

`ifndef FORMAL
  logic in_reset;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(in_reset)
  );
`endif

  localparam int unsigned RoundLen = SlotsPerSym * SymsPerRound;
  localparam int unsigned RoundW = $clog2(RoundLen);
  localparam int unsigned AgeW = 4;
  localparam int unsigned LanesPerPair = LmsLanesPerPair;
  localparam int unsigned NextBase = NumPairs * LanesPerPair;

  // Placement of a tap in the round
  function automatic int unsigned round_of(int unsigned position, int unsigned slot);
    return SlotsPerSym * (position % SymsPerRound) + slot;
  endfunction

  function automatic int unsigned ffe_class(int unsigned tap);
    if (tap < FfeClass0Taps) return 0;
    if (tap < FfeClass0Taps + FfeClass1Taps) return 1;
    return 2;
  endfunction

  function automatic int unsigned ffe_position(int unsigned tap);
    int unsigned cls = ffe_class(tap);
    int unsigned first = (cls == 0) ? 0 : (cls == 1) ? FfeClass0Taps : FfeClass0Taps + FfeClass1Taps;
    return ec_class_size(cls) + tap - first;
  endfunction

  function automatic int unsigned aggressor_of(int unsigned canceller);
    int unsigned victim = canceller / (NumPairs - 1);
    int unsigned rank = canceller % (NumPairs - 1);
    return rank + ((rank >= victim) ? 1 : 0);
  endfunction

  // Rounds in which a port lane owns a write, for the stray-write check
  function automatic logic [RoundLen-1:0] ec_port_rounds(int unsigned lane);
    logic [RoundLen-1:0] rounds = '0;
    for (int unsigned tap = 0; tap < EcTaps; tap++) begin
      if ((tap / SlotsPerSym) / SymsPerRound == lane) begin
        rounds[round_of(tap/SlotsPerSym, tap%SlotsPerSym)] = 1'b1;
      end
    end
    return rounds;
  endfunction

  function automatic logic [RoundLen-1:0] ffe_port_rounds(int unsigned lane);
    logic [RoundLen-1:0] rounds = '0;
    for (int unsigned tap = 0; tap < FfeTaps; tap++) begin
      if (ffe_position(tap) / SymsPerRound == lane + FfeLmsBase) begin
        rounds[round_of(ffe_position(tap), ffe_class(tap))] = 1'b1;
      end
    end
    return rounds;
  endfunction

  logic [RoundW-1:0] round_pos;

  assign round_pos = RoundW'(SlotsPerSym * tb_i.phase + tb_i.slot);

  // Taps in one list: echo, FFE, NEXT, then DFE
  localparam int unsigned EcBase = 0;
  localparam int unsigned FfeBase = EcBase + NumPairs * EcTaps;
  localparam int unsigned NxBase = FfeBase + NumPairs * FfeTaps;
  localparam int unsigned DfeBase = NxBase + NumNext * NextTaps;
  localparam int unsigned NumTaps = DfeBase + NumPairs * DfeTaps;

  // Per tap: its slot has come, the lane reads its operands, the expected
  // decision, the lane's decision and the write enable of its port lane.
  // Operands are compared with the ports in the read cycle, so a match shows
  // that the lane picked exactly this tap.
  logic [NumTaps-1:0][RoundW-1:0] tap_round;
  logic [NumTaps-1:0] tap_slot;
  logic [NumTaps-1:0] tap_match;
  logic [NumTaps-1:0] tap_decide;
  logic [NumTaps-1:0] tap_update;
  // The formal harness leaves the write ports out
`ifdef FORMAL
  /* verilator lint_off UNUSEDSIGNAL */
`endif
  logic [NumTaps-1:0] tap_wen;
`ifdef FORMAL
  /* verilator lint_on UNUSEDSIGNAL */
`endif
  logic [NumTaps-1:0] tap_fixed;

  // Echo taps
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_ec_pair
    for (genvar tap = 0; tap < EcTaps; tap++) begin : g_tap
      localparam int unsigned Index = EcBase + pair * EcTaps + tap;
      localparam int unsigned Position = tap / SlotsPerSym;
      localparam int unsigned PortLane = Position / SymsPerRound;
      localparam int unsigned Lane = pair * LanesPerPair + PortLane;
      localparam coef_group_e Group = (tap < EcHeadTaps) ? GrpEcHead : GrpEcTail;

      logic [RegressorW-1:0] regressor;

      assign regressor = RegressorW'($signed(afe_lms_txline_s0_i[pair][tap+TxRegAge]));
      assign tap_round[Index] = RoundW'(round_of(Position, tap % SlotsPerSym));
      assign tap_match[Index] = lane_group[Lane] == Group && lane_regressor[Lane] == regressor &&
          lane_coef[Lane] == ec_lms_coef_i[pair][PortLane] &&
          lane_err[Lane] == slc_lms_out_s9_i[pair].err;
      assign tap_decide[Index] = seq_lms_group_i[Group].enable && slc_lms_qualify_i[pair];
      assign tap_update[Index] = lane_update[Lane];
      assign tap_wen[Index] = lms_ec_wen_o[pair][PortLane];
      assign tap_fixed[Index] = 1'b0;
    end
  end

  // FFE taps
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_ffe_pair
    for (genvar tap = 0; tap < FfeTaps; tap++) begin : g_tap
      localparam int unsigned Index = FfeBase + pair * FfeTaps + tap;
      localparam int unsigned Position = ffe_position(tap);
      localparam int unsigned PortLane = Position / SymsPerRound - FfeLmsBase;
      localparam int unsigned Lane = pair * LanesPerPair + Position / SymsPerRound;

      logic [RegressorW-1:0] regressor;

      assign regressor = RegressorW'($signed(ffe_lms_xline_s6_i[pair][tap+FfeRegAge]));
      assign tap_round[Index] = RoundW'(round_of(Position, ffe_class(tap)));
      assign tap_match[Index] = lane_group[Lane] == GrpFfe && lane_regressor[Lane] == regressor &&
          lane_coef[Lane] == ffe_lms_coef_i[pair][PortLane] &&
          lane_err[Lane] == slc_lms_out_s9_i[pair].err;
      assign tap_fixed[Index] = tap == FfeMainTap ||
          (tap == FfePreTap && cfg_i.ref_pair == PairIdxW'(pair));
      assign tap_decide[Index] = seq_lms_group_i[GrpFfe].enable && slc_lms_qualify_i[pair] &&
          !tap_fixed[Index];
      assign tap_update[Index] = lane_update[Lane];
      assign tap_wen[Index] = lms_ffe_wen_o[pair][PortLane];
    end
  end

  // NEXT taps
  for (genvar canceller = 0; canceller < NumNext; canceller++) begin : g_next
    for (genvar tap = 0; tap < NextTaps; tap++) begin : g_tap
      localparam int unsigned Index = NxBase + canceller * NextTaps + tap;
      localparam int unsigned Position = tap / SlotsPerSym;
      localparam int unsigned PortLane = Position / SymsPerRound;
      localparam int unsigned Lane = NextBase + canceller * LmsLanesPerNext + PortLane;
      localparam int unsigned Victim = canceller / (NumPairs - 1);
      localparam int unsigned Aggressor = aggressor_of(canceller);

      logic [RegressorW-1:0] regressor;

      assign regressor = RegressorW'($signed(afe_lms_txline_s0_i[Aggressor][tap+TxRegAge]));
      assign tap_round[Index] = RoundW'(round_of(Position, tap % SlotsPerSym));
      assign tap_match[Index] = lane_group[Lane] == GrpNext && lane_regressor[Lane] == regressor &&
          lane_coef[Lane] == nx_lms_coef_i[canceller][PortLane] &&
          lane_err[Lane] == slc_lms_out_s9_i[Victim].err;
      assign tap_decide[Index] = seq_lms_group_i[GrpNext].enable && slc_lms_qualify_i[Victim];
      assign tap_update[Index] = lane_update[Lane];
      assign tap_wen[Index] = lms_nx_wen_o[canceller][PortLane];
      assign tap_fixed[Index] = 1'b0;
    end
  end

  // DFE taps, numbered 1 to 24
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_dfe_pair
    for (genvar tap = 1; tap <= DfeTaps; tap++) begin : g_tap
      localparam int unsigned Order = pair * DfeTaps + tap - 1;
      localparam int unsigned Index = DfeBase + Order;
      localparam int unsigned Lane = Order / RoundLen;

      assign tap_round[Index] = RoundW'(Order % RoundLen);
      assign tap_match[Index] = dfe_sign[Lane] == slc_lms_dec_hist_s9_i[pair][tap-1] &&
          dfe_coef[Lane] == slc_lms_coef_i[Lane] && dfe_err[Lane] == slc_lms_out_s9_i[pair].err;
      assign tap_decide[Index] = seq_lms_group_i[GrpDfe].enable && slc_lms_qualify_i[pair];
      assign tap_update[Index] = dfe_update[Lane];
      assign tap_wen[Index] = lms_slc_wen_o[Lane];
      assign tap_fixed[Index] = 1'b0;
    end
  end

  // Visit age
  logic [NumTaps-1:0] tap_visit;
  logic [NumTaps-1:0][AgeW-1:0] tap_age_q;

  for (genvar index = 0; index < NumTaps; index++) begin : g_slot
    assign tap_slot[index] = round_pos == tap_round[index];
  end

  assign tap_visit = tb_i.run ? tap_slot & tap_match : '0;

  // Realignment, held in window C + k in bit k
  logic [RealignShiftDelay:1] realign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      realign_q <= '0;
    end else if (tb_i.run && tb_i.win_edge) begin
      realign_q <= (realign_q << 1) | RealignShiftDelay'(ted_lms_realign_i.valid);
    end
  end

  // Restart clear
  // The round that starts with the first phase-0 window after window W + 3 of
  // the restart writes 0 to every tap that is not fixed. For that window R the
  // start bit set at the edge that ends W is R - W - 2 = 5 - ((W + 3) mod 4).
  // Every restart sets its own bit, because a second restart can come before
  // the clear round of the first one.
  localparam int unsigned ClearStartW = SymsPerRound + 2;
  localparam int unsigned ClearMargin = 3;

  logic [ClearStartW-1:0] clear_start_q;
  logic [ClearStartW-1:0] clear_start_mark;
  logic [2:0] clear_left_q;
  logic clear_now;

  always_comb begin
    clear_start_mark = '0;
    if (seq_lms_restart_i) begin
      clear_start_mark[SymsPerRound+1-int'(PhaseW'(tb_i.phase+PhaseW'(ClearMargin)))] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_start_q <= '0;
      clear_left_q  <= '0;
    end else if (tb_i.run && tb_i.win_edge) begin
      clear_start_q <= (clear_start_q >> 1) | clear_start_mark;
      if (clear_start_q[0]) begin
        clear_left_q <= 3'(SymsPerRound);
      end else if (clear_left_q != '0) begin
        clear_left_q <= clear_left_q - 1'b1;
      end
    end
  end

  assign clear_now = tb_i.run && clear_left_q != '0;

`ifdef FORMAL
  // Proof helpers
  // The first window is round position 0, so the age of every tap follows
  // from the round position alone. Stating that makes the visit bound
  // inductive over a few cycles instead of a whole round.
  logic first_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_round_q <= 1'b1;
    end else if (tb_i.run && round_pos == RoundW'(RoundLen - 1)) begin
      first_round_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (tb_i.run || first_round_q);
    end
  end
`endif

  for (genvar index = 0; index < NumTaps; index++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_age_q[index] <= '0;
      end else if (tap_visit[index]) begin
        tap_age_q[index] <= '0;
      end else if (tb_i.run && tap_age_q[index] != '1) begin
        tap_age_q[index] <= tap_age_q[index] + 1'b1;
      end
    end

`ifdef FORMAL
    logic [RoundW:0] age_wrap;
    logic [AgeW-1:0] age_expected;

    always_comb begin
      age_wrap = {1'b0, round_pos} + (RoundW + 1)'(RoundLen - 1) - {1'b0, tap_round[index]};
      if (!tb_i.run) begin
        age_expected = '0;
      end else if (first_round_q && round_pos <= tap_round[index]) begin
        age_expected = AgeW'(round_pos);
      end else if (age_wrap >= (RoundW + 1)'(RoundLen)) begin
        age_expected = AgeW'(age_wrap - (RoundW + 1)'(RoundLen));
      end else begin
        age_expected = AgeW'(age_wrap);
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        assert (tap_age_q[index] == age_expected);
      end
      if (rst_ni && tb_i.run) begin
        assert (tap_age_q[index] < AgeW'(RoundLen));
        assert (!tap_slot[index] || tap_match[index]);
        assert (!tap_slot[index] || tap_update[index] == tap_decide[index]);
      end
    end
`else
    // verilog_format: off
    a_visit_within_round :
    assert property (@(posedge clk_i) disable iff (in_reset)
        tb_i.run |-> tap_age_q[index] < AgeW'(RoundLen))
    else $error("tap %0d not visited for %0d cycles", index, tap_age_q[index]);

    a_read_in_slot :
    assert property (@(posedge clk_i) disable iff (in_reset)
        tb_i.run && tap_slot[index] |-> tap_match[index])
    else $error("tap %0d: its lane reads other operands in its slot", index);

    a_decision :
    assert property (@(posedge clk_i) disable iff (in_reset)
        tb_i.run && tap_slot[index] |-> tap_update[index] == tap_decide[index])
    else $error("tap %0d: update decision %0b, expected %0b", index, tap_update[index],
                tap_decide[index]);

    // A window write may add a write-back, which its own checker places
    a_write_three_later :
    assert property (@(posedge clk_i) disable iff (in_reset)
        tb_i.run && tap_slot[index] |-> ##3
        tap_wen[index] == $past(tap_update[index] || (clear_now && !tap_fixed[index]), 3) ||
        tap_wen[index] && $past(csr_lms_coef_req_i.req && csr_lms_coef_req_i.write, 3))
    else $error("tap %0d: write enable is not the decision of three cycles before", index);

    a_fixed_never_written :
    assert property (@(posedge clk_i) disable iff (in_reset)
        tb_i.run && tap_slot[index] && tap_fixed[index] |-> ##3 !tap_wen[index])
    else $error("fixed tap %0d written", index);
    // verilog_format: on
`endif
  end

`ifndef FORMAL
  // Stray writes
  // A port lane that shares its engine lane with another port must stay quiet
  // in the rounds that belong to the other port.
  // verilog_format: off
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_stray_pair
    for (genvar lane = 0; lane < EcLmsLanes; lane++) begin : g_ec
      localparam logic [RoundLen-1:0] Rounds = ec_port_rounds(lane);
      logic owned;

      assign owned = tb_i.run && Rounds[round_pos];

      a_ec_write_owned :
      assert property (@(posedge clk_i) disable iff (in_reset)
          lms_ec_wen_o[pair][lane] |-> $past(owned, 3) && $past(tb_i.slot, 3) == tb_i.slot)
      else $error("stray echo write on pair %0d lane %0d", pair, lane);
    end

    for (genvar lane = 0; lane < FfeLmsLanes; lane++) begin : g_ffe
      localparam logic [RoundLen-1:0] Rounds = ffe_port_rounds(lane);
      logic owned;

      assign owned = tb_i.run && Rounds[round_pos];

      a_ffe_write_owned :
      assert property (@(posedge clk_i) disable iff (in_reset)
          lms_ffe_wen_o[pair][lane] |-> $past(owned, 3) && $past(tb_i.slot, 3) == tb_i.slot)
      else $error("stray FFE write on pair %0d lane %0d", pair, lane);
    end
  end

  for (genvar lane = 0; lane < NumNext * LmsLanesPerNext; lane++) begin : g_stray_next
    a_next_write_read :
    assert property (@(posedge clk_i) disable iff (in_reset)
        lms_nx_wen_o[lane/LmsLanesPerNext][lane%LmsLanesPerNext]
        |-> $past(tb_i.run, 3) && $past(tb_i.slot, 3) == tb_i.slot)
    else $error("NEXT write without a read on lane %0d", lane);
  end

  for (genvar lane = 0; lane < DfeLmsLanes; lane++) begin : g_stray_dfe
    a_dfe_write_read :
    assert property (@(posedge clk_i) disable iff (in_reset)
        lms_slc_wen_o[lane] |-> $past(tb_i.run, 3) && $past(tb_i.slot, 3) == tb_i.slot)
    else $error("DFE write without a read on lane %0d", lane);
  end
  // verilog_format: on

  // No canceller write-back lands in windows C + 3 and C + 4, next to the
  // line move at the edge that ends C + 3. FFE and DFE window writes may.
  logic line_move_near;
  logic canceller_wen;

  assign line_move_near = realign_q[RealignShiftDelay-1] || realign_q[RealignShiftDelay];
  assign canceller_wen = (|lms_ec_wen_o) || (|lms_nx_wen_o);

  // verilog_format: off
  a_no_write_at_line_move :
  assert property (@(posedge clk_i) disable iff (in_reset) line_move_near |-> !canceller_wen)
  else $error("canceller write-back next to a line move");
  // verilog_format: on
`endif

endmodule
