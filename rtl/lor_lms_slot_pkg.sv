// LMS slot table, evaluated at elaboration from the lor_pkg sizes
package lor_lms_slot_pkg;
  import lor_pkg::*;

  localparam int unsigned RoundW = $clog2(TapsPerLmsLane);
  localparam int unsigned PairLmsLanes = NumPairs * LmsLanesPerPair;
  localparam int unsigned LmsLanes = LmsMulLanes + DfeLmsLanes;
  // The FFE input and transmit words share one regressor mux per lane
  localparam int unsigned RegressorW = (FfeInW > TxW) ? FfeInW : TxW;
  localparam int unsigned LineAgeW = $clog2(TxLineDepth);

  // What one lane does in one cycle of the round. age is the regressor's line
  // age, or the decision history bit for a DFE lane.
  typedef struct packed {
    coef_group_e group;
    logic ffe;
    logic pre_tap;
    logic main_tap;
    logic [PairIdxW-1:0] pair;
    logic [LineAgeW-1:0] age;
  } slot_entry_t;

  typedef slot_entry_t [TapsPerLmsLane-1:0] lane_table_t;

  function automatic int unsigned ffe_class_base(int unsigned slot);
    case (slot)
      0: return 0;
      1: return FfeClass0Taps;
      default: return FfeClass0Taps + FfeClass1Taps;
    endcase
  endfunction

  function automatic int unsigned aggressor(int unsigned canceller);
    int unsigned victim = canceller / (NumPairs - 1);
    int unsigned rank = canceller % (NumPairs - 1);
    return (rank < victim) ? rank : rank + 1;
  endfunction

  // Pair lane: echo taps of the slot class first, then the FFE taps
  // Only the low bits of the pair index are stored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_table_t pair_table(int unsigned pair, int unsigned lane);
    lane_table_t table_out;
    for (int unsigned r = 0; r < TapsPerLmsLane; r++) begin
      int unsigned slot = r % SlotsPerSym;
      int unsigned pos = SymsPerRound * lane + r / SlotsPerSym;
      int unsigned echo_size = ec_class_size(slot);
      table_out[r] = '0;
      table_out[r].pair = PairIdxW'(pair);
      if (pos < echo_size) begin
        int unsigned tap = SlotsPerSym * pos + slot;
        table_out[r].group = (tap < EcHeadTaps) ? GrpEcHead : GrpEcTail;
        table_out[r].age   = LineAgeW'(tap + TxRegAge);
      end else begin
        int unsigned tap = ffe_class_base(slot) + pos - echo_size;
        table_out[r].group = GrpFfe;
        table_out[r].ffe = 1'b1;
        table_out[r].pre_tap = tap == FfePreTap;
        table_out[r].main_tap = tap == FfeMainTap;
        table_out[r].age = LineAgeW'(tap + FfeRegAge);
      end
    end
    return table_out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // NEXT lane: regressor from the aggressor, error from the victim
  function automatic lane_table_t next_table(int unsigned canceller, int unsigned lane);
    lane_table_t table_out;
    for (int unsigned r = 0; r < TapsPerLmsLane; r++) begin
      table_out[r] = '0;
      table_out[r].group = GrpNext;
      table_out[r].pair = PairIdxW'(aggressor(canceller));
      table_out[r].age = LineAgeW'(TapsPerLmsLane * lane + r + TxRegAge);
    end
    return table_out;
  endfunction

  // Engine lane: pair lanes first, then NEXT lanes
  function automatic lane_table_t mul_lane_table(int unsigned lane);
    if (lane < PairLmsLanes) begin
      return pair_table(lane / LmsLanesPerPair, lane % LmsLanesPerPair);
    end
    return next_table(
        (lane - PairLmsLanes) / LmsLanesPerNext, (lane - PairLmsLanes) % LmsLanesPerNext
    );
  endfunction

  // DFE lane: twelve consecutive taps of one pair
  function automatic lane_table_t dfe_table(int unsigned lane);
    lane_table_t table_out;
    for (int unsigned r = 0; r < TapsPerLmsLane; r++) begin
      int unsigned index = TapsPerLmsLane * lane + r;
      table_out[r] = '0;
      table_out[r].group = GrpDfe;
      table_out[r].pair = PairIdxW'(index / DfeTaps);
      table_out[r].age = LineAgeW'(index % DfeTaps);
    end
    return table_out;
  endfunction

endpackage
