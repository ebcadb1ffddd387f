// Canceller checker, bound into every lor_canc_core
//
// The checker keeps its own copy of every coefficient, changed only by the
// update port writes, and compares the registers, the product rows, the tree
// stages, the accumulator and the estimate with exact sums of that copy over
// the words that the transmit line holds, wherever the line has moved.
module lor_canc_chk
  import lor_pkg::*;
#(
    parameter int unsigned NumTaps = EcTaps,
    parameter int unsigned HeadTaps = EcHeadTaps,
    parameter int unsigned HeadStatedW = EcHeadW,
    parameter int unsigned TailStatedW = EcTailW,
    parameter int unsigned TailShift = EcTailShift,
    parameter int unsigned OutShift = 0,
    parameter int unsigned NumLmsLanes = EcLmsLanes
) (
    input logic clk_i,
    input logic rst_ni,
    // run is not needed, every cycle is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumTaps-1:0][TxW-1:0] txline_s0_i,
    input logic [EstW-1:0] est_s4_o,
    input logic [NumLmsLanes-1:0][CoefW-1:0] lms_coef_o,
    input logic [NumLmsLanes-1:0][CoefW-1:0] lms_coef_i,
    input logic [NumLmsLanes-1:0] lms_wen_i
);

  // Widths that hold every slot sum exactly
  function automatic int unsigned signed_width(longint unsigned bound);
    int unsigned width = 1;
    while ((longint'(1) << (width - 1)) - 1 < bound) width++;
    return width;
  endfunction

  localparam int unsigned NumLanes = (NumTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned HeadLanes = (HeadTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned TailLanes = NumLanes - HeadLanes;
  localparam int unsigned HeadRegW = HeadStatedW + GuardW;
  localparam int unsigned TailRegW = TailStatedW + GuardW;
  localparam longint unsigned HeadProdMax = longint'(1) << (HeadStatedW + TxW - 2);
  localparam longint unsigned TailProdMax = longint'(1) << (TailStatedW + TxW - 2 + TailShift);
  localparam int unsigned SlotSumW = signed_width(
      longint'(HeadLanes) * HeadProdMax + longint'(TailLanes) * TailProdMax
  );

  function automatic longint wrap_signed(longint value, int unsigned width);
    longint low;
    low = value & ((longint'(1) << width) - 1);
    return low[width-1] ? low - (longint'(1) << width) : low;
  endfunction

  function automatic longint sat_width(longint value, int unsigned width);
    if (value > smax(width)) return smax(width);
    if (value < smin(width)) return smin(width);
    return value;
  endfunction

  function automatic longint sat_est(longint value);
    return sat_width(value, EstW);
  endfunction

  // Cycles since reset, so unreset pipeline registers are checked once filled.
  // The accumulator is exact after its first restart on filled data, which is
  // at most six cycles after reset.
  logic [2:0] age_q;
  logic [2:0] age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != 3'd7) begin
      age_q <= age_q + 3'd1;
    end
  end

  logic in_reset;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(in_reset)
  );

  assign age = in_reset ? 3'd0 : age_q;

  // Reference coefficients, replaced by the update port writes
  longint ref_q[NumTaps];
  logic [NumTaps-1:0] tap_hit;
  longint tap_wdata[NumTaps];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < NumTaps; tap++) ref_q[tap] <= 0;
    end else begin
      for (int tap = 0; tap < NumTaps; tap++) begin
        if (tap_hit[tap]) ref_q[tap] <= tap_wdata[tap];
      end
    end
  end

  // Slot decode, which the one-hot slot copies of the lanes and the
  // accumulator must equal in every cycle
  logic [SlotsPerSym-1:0] slot_onehot;

  always_comb begin
    for (int s = 0; s < SlotsPerSym; s++) slot_onehot[s] = tb_i.slot == SlotW'(s);
  end

  a_acc_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) u_acc.slot_onehot_i == slot_onehot)
  else $error("%m: accumulator slot %b, slot %0d", u_acc.slot_onehot_i, tb_i.slot);

  // Tap registers and lane products
  longint full_reg [NumLanes] [SlotsPerSym];
  longint lane_prod[NumLanes];
  longint lane_term[NumLanes];

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_chk
    localparam int unsigned LmsLane = lane / SymsPerRound;

    for (genvar s = 0; s < SlotsPerSym; s++) begin : gen_slot_chk
      localparam int unsigned Tap = SlotsPerSym * lane + s;
      if (Tap < NumTaps) begin : gen_tap_chk
        localparam int unsigned RegW = (Tap < HeadTaps) ? HeadRegW : TailRegW;
        logic [RegW-1:0] coef;

        assign coef = gen_lane[lane].u_lane.gen_tap[s].gen_present.coef_q;
        assign full_reg[lane][s] = ref_q[Tap];
        assign tap_hit[Tap] = lms_wen_i[LmsLane] && (tb_i.slot == SlotW'(s)) &&
            (tb_i.phase == PhaseW'((lane + 1) % SymsPerRound));
        assign tap_wdata[Tap] = wrap_signed(longint'(lms_coef_i[LmsLane]), RegW);

        a_coef :
        assert property (@(posedge clk_i) disable iff (in_reset) longint'($signed(
            coef
        )) == ref_q[Tap])
        else $error("%m: register %0d, reference %0d", $signed(coef), ref_q[Tap]);
      end else begin : gen_no_tap
        assign full_reg[lane][s] = 0;
      end
    end

    a_lane_slot :
    assert property (@(posedge clk_i) disable iff (in_reset)
        gen_lane[lane].u_lane.slot_onehot_i == slot_onehot)
    else $error("%m: lane slot %b, slot %0d", gen_lane[lane].u_lane.slot_onehot_i, tb_i.slot);

    // Exact product of the current slot, in lane units and in head LSBs
    always_comb begin
      int unsigned tap;
      longint stated;
      longint word;
      tap = SlotsPerSym * lane + 32'(tb_i.slot);
      stated = 0;
      word = 0;
      lane_prod[lane] = 0;
      lane_term[lane] = 0;
      if (tap < NumTaps && tb_i.slot < SlotW'(SlotsPerSym)) begin
        stated = full_reg[lane][tb_i.slot] >>> GuardW;
        word   = longint'($signed(txline_s0_i[tap]));
        if (tap < HeadTaps) begin
          lane_term[lane] = stated * word;
          lane_prod[lane] = lane_term[lane];
        end else begin
          lane_term[lane] = (stated * word) <<< TailShift;
          lane_prod[lane] = (lane < HeadLanes) ? lane_term[lane] : stated * word;
        end
      end
    end

    // The two product rows add up to the exact product
    longint row_value;

    assign row_value = longint'($signed(
        gen_lane[lane].prod_high
    )) + longint'(gen_lane[lane].prod_low);

    a_lane_rows :
    assert property (@(posedge clk_i) disable iff (in_reset) row_value == lane_prod[lane])
    else $error("%m: product rows %0d, exact %0d", row_value, lane_prod[lane]);
  end

  // Exact slot and window sums
  longint slot_exact;
  longint window_exact;
  longint running_q;
  longint slot_delay_q  [1:3];
  longint window_delay_q[1:4];

  always_comb begin
    slot_exact = 0;
    for (int lane = 0; lane < NumLanes; lane++) slot_exact += lane_term[lane];
    window_exact = (tb_i.slot == '0) ? slot_exact : running_q + slot_exact;
  end

  always_ff @(posedge clk_i) begin
    running_q <= window_exact;
    slot_delay_q[1] <= slot_exact;
    window_delay_q[1] <= window_exact;
    for (int i = 2; i <= 3; i++) slot_delay_q[i] <= slot_delay_q[i-1];
    for (int i = 2; i <= 4; i++) window_delay_q[i] <= window_delay_q[i-1];
  end

  // Tree stages, final add and accumulator against the exact sums
  longint mid_value;
  longint last_value;
  longint cpa_value;
  longint acc_value;

  always_comb begin
    mid_value  = 0;
    last_value = 0;
    foreach (u_tree.mid_rows_q[r]) begin
      mid_value += longint'(u_tree.mid_rows_q[r]);
    end
    foreach (u_tree.last_rows_q[r]) begin
      last_value += longint'(u_tree.last_rows_q[r]);
    end
    mid_value  = wrap_signed(mid_value, SlotSumW);
    last_value = wrap_signed(last_value, SlotSumW);
    cpa_value  = longint'($signed(u_tree.sum_o));
    acc_value  = longint'($signed(u_acc.acc_q));
  end

  a_slot_range :
  assert property (@(posedge clk_i) disable iff (in_reset) slot_exact >= smin(
      SlotSumW
  ) && slot_exact <= smax(
      SlotSumW
  ))
  else $error("%m: slot sum %0d outside %0d bits", slot_exact, SlotSumW);

  a_tree_mid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      age >= 3'd1 |-> mid_value == slot_delay_q[1])
  else $error("%m: tree middle stage %0d, exact %0d", mid_value, slot_delay_q[1]);

  a_tree_last :
  assert property (@(posedge clk_i) disable iff (in_reset)
      age >= 3'd2 |-> last_value == slot_delay_q[2])
  else $error("%m: tree last stage %0d, exact %0d", last_value, slot_delay_q[2]);

  a_tree_sum :
  assert property (@(posedge clk_i) disable iff (in_reset)
      age >= 3'd3 |-> cpa_value == slot_delay_q[3])
  else $error("%m: slot sum %0d, exact %0d", cpa_value, slot_delay_q[3]);

  a_acc :
  assert property (@(posedge clk_i) disable iff (in_reset)
      age >= 3'd6 |-> acc_value == window_delay_q[4])
  else $error("%m: accumulator %0d, exact %0d", acc_value, window_delay_q[4]);

  // Estimate of window n, compared in window n + 4
  longint window_q[1:LatEst];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i <= LatEst; i++) window_q[i] <= 0;
    end else if (tb_i.win_edge) begin
      window_q[1] <= window_exact;
      for (int i = 2; i <= LatEst; i++) window_q[i] <= window_q[i-1];
    end
  end

  a_estimate :
  assert property (@(posedge clk_i) disable iff (in_reset) longint'($signed(
      est_s4_o
  )) == sat_est(
      window_q[LatEst] <<< OutShift
  ))
  else
    $error(
        "%m: estimate %0d, expected sat of %0d << %0d",
        $signed(
            est_s4_o
        ),
        window_q[LatEst],
        OutShift
    );

  // Update port reads show the tap of lane 4l + phase in the current slot
  for (genvar lms_lane = 0; lms_lane < NumLmsLanes; lms_lane++) begin : gen_read_chk
    logic [CoefW-1:0] expected;

    always_comb begin
      int unsigned lane;
      lane = SymsPerRound * lms_lane + 32'(tb_i.phase);
      expected = '0;
      if (lane < NumLanes && tb_i.slot < SlotW'(SlotsPerSym)) begin
        expected = CoefW'(full_reg[lane][tb_i.slot]);
      end
    end

    a_read :
    assert property (@(posedge clk_i) disable iff (in_reset) lms_coef_o[lms_lane] == expected)
    else $error("%m: read port mismatch");
  end

endmodule
