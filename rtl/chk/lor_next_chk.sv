// NEXT canceller checker, bound into lor_next

// The assertions sample the reset through disable iff, which Verilator counts
// as a synchronous use of an asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module lor_next_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // run is not needed, every cycle is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_nx_txline_s0_i,
    input logic [NumNext-1:0][EstW-1:0] nx_rxf_est_s4_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_i
);

  // Widths that hold every slot sum and every window sum exactly
  function automatic int unsigned signed_width(longint unsigned bound);
    int unsigned width = 1;
    while ((longint'(1) << (width - 1)) - 1 < bound) width++;
    return width;
  endfunction

  localparam longint unsigned ProdMax = longint'(1) << (NextW + TxW - 2);
  localparam int unsigned SlotSumW = signed_width(longint'(NextLanes) * ProdMax);

  function automatic longint wrap_signed(longint value, int unsigned width);
    longint low;
    low = value & ((longint'(1) << width) - 1);
    return low[width-1] ? low - (longint'(1) << width) : low;
  endfunction

  function automatic longint sat_est(longint value);
    value = value <<< NextShift;
    if (value > smax(EstW)) return smax(EstW);
    if (value < smin(EstW)) return smin(EstW);
    return value;
  endfunction

  // Cycles since reset, so unreset pipeline registers are checked once filled.
  // The accumulator is exact from its first restart on filled data, which is
  // at most seven cycles after reset.
  logic [2:0] age_q;
  logic [2:0] age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != 3'd7) begin
      age_q <= age_q + 3'd1;
    end
  end

  // Simulation starts from random state and Verilator may see a clock edge
  // at time 0, before any reset edge, so nothing counts as aged until a reset
  // has been seen. The initial value is simulation-only, like this module.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) seen_reset_q <= 1'b1;
  end

  assign age = seen_reset_q ? age_q : 3'd0;

  for (genvar c = 0; c < NumNext; c++) begin : gen_canc_chk
    localparam int unsigned Victim = c / (NumPairs - 1);
    localparam int unsigned Rank = c % (NumPairs - 1);
    localparam int unsigned Aggressor = (Rank < Victim) ? Rank : Rank + 1;

    longint full_reg [NextLanes] [SlotsPerSym];
    longint lane_term[NextLanes];

    for (genvar lane = 0; lane < NextLanes; lane++) begin : gen_lane_chk
      localparam int unsigned LmsLane = lane / SymsPerRound;

      for (genvar s = 0; s < SlotsPerSym; s++) begin : gen_slot_chk
        localparam int unsigned Tap = SlotsPerSym * lane + s;
        if (Tap < NextTaps) begin : gen_tap_chk
          localparam int unsigned RegW = NextRegW;
          logic [RegW-1:0] coef;
          logic hit;

          assign coef = gen_canc[c].u_core.gen_lane[lane].u_lane.gen_tap[s].gen_present.coef_q;
          assign full_reg[lane][s] = longint'($signed(coef));
          assign hit = lms_nx_wen_i[c][LmsLane] && (tb_i.slot == SlotW'(s)) &&
              (tb_i.phase == PhaseW'((lane + 1) % SymsPerRound));

          // Coefficients change only through the update port. The previous
          // cycle is held in explicit registers because Verilator 5.052
          // misfires on |=> with $past inside generate loops.
          logic hit_q;
          logic [RegW-1:0] wdata_q;
          logic [RegW-1:0] coef_prev_q;

          always_ff @(posedge clk_i) begin
            hit_q <= hit;
            wdata_q <= lms_nx_coef_i[c][LmsLane][RegW-1:0];
            coef_prev_q <= coef;
          end

          a_coef_write :
          assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
              age >= 3'd1 && hit_q |-> coef == wdata_q)
          else
            $error(
                "canceller %0d tap %0d: register %0h after an update port write of %0h",
                c,
                Tap,
                coef,
                wdata_q
            );

          a_coef_hold :
          assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
              age >= 3'd1 && !hit_q |-> coef == coef_prev_q)
          else $error("canceller %0d tap %0d: changed without an update port write", c, Tap);
        end else begin : gen_no_tap
          assign full_reg[lane][s] = 0;
        end
      end

      // Exact product of the current slot
      always_comb begin
        int unsigned tap;
        tap = SlotsPerSym * lane + 32'(tb_i.slot);
        lane_term[lane] = 0;
        if (tb_i.slot < SlotW'(SlotsPerSym)) begin
          lane_term[lane] = (full_reg[lane][tb_i.slot] >>> GuardW) *
              longint'($signed(afe_nx_txline_s0_i[Aggressor][tap]));
        end
      end

      // The two product rows add up to the exact product
      longint prod_q;
      longint row_value;

      always_ff @(posedge clk_i) prod_q <= lane_term[lane];

      assign row_value = longint'($signed(
          gen_canc[c].u_core.gen_lane[lane].prod_high
      )) + longint'(gen_canc[c].u_core.gen_lane[lane].prod_low);

      a_lane_rows :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q) age >= 3'd1 |-> row_value == prod_q)
      else
        $error("canceller %0d lane %0d: product rows %0d, exact %0d", c, lane, row_value, prod_q);
    end

    // Exact slot and window sums
    longint slot_exact;
    longint window_exact;
    longint running_q;
    longint slot_delay_q  [1:4];
    longint window_delay_q[1:5];

    always_comb begin
      slot_exact = 0;
      for (int lane = 0; lane < NextLanes; lane++) slot_exact += lane_term[lane];
      window_exact = (tb_i.slot == '0) ? slot_exact : running_q + slot_exact;
    end

    always_ff @(posedge clk_i) begin
      running_q <= window_exact;
      slot_delay_q[1] <= slot_exact;
      window_delay_q[1] <= window_exact;
      for (int i = 2; i <= 4; i++) slot_delay_q[i] <= slot_delay_q[i-1];
      for (int i = 2; i <= 5; i++) window_delay_q[i] <= window_delay_q[i-1];
    end

    // Tree stages, final add and accumulator against the exact sums
    longint mid_value;
    longint last_value;
    longint cpa_value;
    longint acc_value;

    always_comb begin
      mid_value  = 0;
      last_value = 0;
      foreach (gen_canc[c].u_core.u_tree.mid_rows_q[r]) begin
        mid_value += longint'(gen_canc[c].u_core.u_tree.mid_rows_q[r]);
      end
      foreach (gen_canc[c].u_core.u_tree.last_rows_q[r]) begin
        last_value += longint'(gen_canc[c].u_core.u_tree.last_rows_q[r]);
      end
      mid_value  = wrap_signed(mid_value, SlotSumW);
      last_value = wrap_signed(last_value, SlotSumW);
      cpa_value  = longint'($signed(gen_canc[c].u_core.slot_sum));
      acc_value  = longint'($signed(gen_canc[c].u_core.u_acc.acc_q));
    end

    a_slot_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q) slot_exact >= smin(
        SlotSumW
    ) && slot_exact <= smax(
        SlotSumW
    ))
    else $error("canceller %0d: slot sum %0d outside %0d bits", c, slot_exact, SlotSumW);

    a_tree_mid :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
        age >= 3'd2 |-> mid_value == slot_delay_q[2])
    else $error("canceller %0d: tree middle stage %0d, exact %0d", c, mid_value, slot_delay_q[2]);

    a_tree_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
        age >= 3'd3 |-> last_value == slot_delay_q[3])
    else $error("canceller %0d: tree last stage %0d, exact %0d", c, last_value, slot_delay_q[3]);

    a_tree_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
        age >= 3'd4 |-> cpa_value == slot_delay_q[4])
    else $error("canceller %0d: slot sum %0d, exact %0d", c, cpa_value, slot_delay_q[4]);

    a_acc :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q)
        age == 3'd7 |-> acc_value == window_delay_q[5])
    else $error("canceller %0d: accumulator %0d, exact %0d", c, acc_value, window_delay_q[5]);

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
    assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q) longint'($signed(
        nx_rxf_est_s4_o[c]
    )) == sat_est(
        window_q[LatEst]
    ))
    else
      $error(
          "canceller %0d: estimate %0d, expected sat of 4 x %0d",
          c,
          $signed(
              nx_rxf_est_s4_o[c]
          ),
          window_q[LatEst]
      );

    // Update port reads show the tap of lane 4l + phase in the current slot
    for (genvar lms_lane = 0; lms_lane < LmsLanesPerNext; lms_lane++) begin : gen_read_chk
      logic [CoefW-1:0] expected;

      always_comb begin
        int unsigned lane;
        lane = SymsPerRound * lms_lane + 32'(tb_i.phase);
        expected = '0;
        if (lane < NextLanes && tb_i.slot < SlotW'(SlotsPerSym)) begin
          expected = CoefW'(full_reg[lane][tb_i.slot]);
        end
      end

      a_read :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !seen_reset_q) nx_lms_coef_o[c][lms_lane] == expected)
      else $error("pair %0d lms lane %0d: read port mismatch", c, lms_lane);
    end
  end

endmodule
