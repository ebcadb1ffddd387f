// Slicer, DFE and symbol rebuild of one pair
//
// In training we slice PAM-2 against s - rnd(P, 2), with P in quarter soft
// units. The part of P from taps 2 to 24 (Q) is summed in the window before
// the slice, and tap 1 is resolved by picking Q + b_1 or Q - b_1 with the
// previous decision. In data mode the soft value is reduced modulo 2048 and
// sliced to PAM-16, and the channel-input symbol is rebuilt from the frozen
// taps. All results of index n are loaded at the edge that ends window n + 8.
module lor_slc_pair
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] tb_slot_i,
    input logic tb_win_edge_i,
    input slicer_mode_e seq_slc_mode_i,
    input logic seq_slc_echo_i,
    input logic seq_slc_switch_i,
    input logic seq_slc_valid_i,
    input logic [ErrW-1:0] cfg_slc_impulse_threshold_i,
    input logic [DfeTaps-1:0][DfeW-1:0] dfe_slc_tap_i,
    input logic [SoftW-1:0] ffe_slc_soft_s8_i,
    output slicer_out_t slc_all_out_s9_o,
    output logic [DfeTaps-1:0] slc_lms_dec_hist_s9_o
);

  localparam int unsigned RebuildSumW = 32;
  localparam int unsigned LookRows = 2 * (DfeTaps - 1) + 1;
  localparam int unsigned ZW = DfeSumW - DfeFracW;
  localparam int unsigned RebuildW = RebuildSumW - RebuildShift;
  localparam int unsigned RebuildDiffW = RebuildW + 1;
  localparam int signed Pam2Dec = Pam2Level / Pam16Step;
  localparam int unsigned ModStepW = $clog2(2 * Pam16Step);

  function automatic logic [SoftW-1:0] sat_soft(logic signed [31:0] value);
    if (value > 32'(smax(SoftW))) begin
      return SoftW'(smax(SoftW));
    end else if (value < 32'(smin(SoftW))) begin
      return SoftW'(smin(SoftW));
    end
    return SoftW'(value);
  endfunction

  // Decision and symbol histories
  logic [DfeTaps:0] sign_hist_q;
  logic [DfeTaps-2:0][SoftW-1:0] x_hist_q;
  slicer_out_t out_d;
  slicer_out_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_hist_q <= '0;
    end else if (tb_win_edge_i && (seq_slc_mode_i != SlcData)) begin
      sign_hist_q <= (seq_slc_mode_i == SlcTraining) ? {sign_hist_q[DfeTaps-1:0], out_d.sign} : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_hist_q <= '0;
    end else if (tb_win_edge_i) begin
      x_hist_q <= {x_hist_q[DfeTaps-3:0], out_d.rebuilt};
    end
  end

  // The regressor is the history the index was sliced with. A data-mode index
  // shifts nothing in, so its regressor starts at bit 0.
  logic out_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q <= 1'b0;
    end else if (tb_win_edge_i) begin
      out_held_q <= seq_slc_mode_i == SlcData;
    end
  end

  assign slc_lms_dec_hist_s9_o = out_held_q ? sign_hist_q[DfeTaps-1:0] : sign_hist_q[DfeTaps:1];

  // Taps 2 to 24 against a(n-2) .. a(n-24), one cycle ahead of the slice.
  // A negated tap is its complement plus one, and the ones enter as rows of
  // their own. Each tap row is kept at the tap width with its sign bit
  // inverted, which adds 2^13, and the last row takes those offsets off again
  // together with the rounding half of rnd(P, 2) that both candidates share.
  localparam longint TapOffset = longint'(1) <<< (DfeW - 1);
  localparam longint LookOffsets = longint'(DfeTaps) * TapOffset - TapOffset;
  localparam logic [DfeSumW-1:0] LookBias = DfeSumW'((longint'(1) <<< (DfeFracW - 1)) - LookOffsets);

  logic [DfeTaps-2:0] look_hist;
  logic [LookRows-1:0][DfeSumW-1:0] look_rows;
  logic [DfeSumW-1:0] look_sum;
  logic [DfeSumW-1:0] look_carry;
  logic [DfeSumW-1:0] look_sum_q;
  logic [DfeSumW-1:0] look_carry_q;
  logic [DfeW-1:0] first_tap_q;

  // Entries 2 to 24 of the next index. The edge that ends this window shifts
  // only in training, so in a data-mode window entry j is still bit j - 1,
  // and a residual-mode window leaves every entry at +1.
  always_comb begin
    unique case (seq_slc_mode_i)
      SlcData: look_hist = sign_hist_q[DfeTaps-1:1];
      SlcTraining: look_hist = sign_hist_q[DfeTaps-2:0];
      default: look_hist = '0;
    endcase
  end

  always_comb begin
    logic [DfeW-1:0] biased_tap;
    for (int unsigned k = 2; k <= DfeTaps; k++) begin
      biased_tap = dfe_slc_tap_i[k-1] ^ {DfeW{look_hist[k-2]}} ^ DfeW'(TapOffset);
      look_rows[2*(k-2)] = DfeSumW'(biased_tap);
      look_rows[2*(k-2)+1] = DfeSumW'(look_hist[k-2]);
    end
    look_rows[LookRows-1] = LookBias;
  end

  lor_ffe_csa #(
      .Rows (LookRows),
      .Width(DfeSumW)
  ) u_look (
      .rows_i (look_rows),
      .sum_o  (look_sum),
      .carry_o(look_carry)
  );

  // Every tap is read in slot 0, ahead of any update write in the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_sum_q   <= '0;
      look_carry_q <= '0;
      first_tap_q  <= '0;
    end else if (tb_slot_i == SlotW'(0)) begin
      look_sum_q   <= look_sum;
      look_carry_q <= look_carry;
      first_tap_q  <= dfe_slc_tap_i[0];
    end
  end

  // Both candidates of rnd(P, 2), held through the slicing window
  logic [DfeSumW-1:0] plus_sum;
  logic [DfeSumW-1:0] plus_carry;
  logic [DfeSumW-1:0] minus_sum;
  // Bit 0 of a carry row is always clear and is replaced below, and the
  // rounding drops the two low bits of each total
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DfeSumW-1:0] minus_carry;
  logic [DfeSumW-1:0] plus_total;
  logic [DfeSumW-1:0] minus_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_next;
  logic signed [ZW-1:0] dfe_q;

  lor_ffe_csa #(
      .Rows (3),
      .Width(DfeSumW)
  ) u_plus (
      .rows_i ({DfeSumW'(signed'(first_tap_q)), look_carry_q, look_sum_q}),
      .sum_o  (plus_sum),
      .carry_o(plus_carry)
  );

  lor_ffe_csa #(
      .Rows (3),
      .Width(DfeSumW)
  ) u_minus (
      .rows_i ({~DfeSumW'(signed'(first_tap_q)), look_carry_q, look_sum_q}),
      .sum_o  (minus_sum),
      .carry_o(minus_carry)
  );

  // The plus one of the negated tap goes into the free carry bit
  assign plus_total  = plus_sum + plus_carry;
  assign minus_total = minus_sum + {minus_carry[DfeSumW-1:1], 1'b1};

  // The candidate is picked with the decision that enters the history at
  // the same edge
  always_comb begin
    unique case (seq_slc_mode_i)
      SlcData: sign_next = sign_hist_q[0];
      SlcTraining: sign_next = out_d.sign;
      default: sign_next = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_q <= '0;
    end else if (tb_win_edge_i) begin
      dfe_q <= sign_next ? minus_total[DfeSumW-1:DfeFracW] : plus_total[DfeSumW-1:DfeFracW];
    end
  end

  // Training slice
  logic signed [ZW-1:0] soft_ext;
  logic signed [ZW-1:0] z_q;
  logic signed [ZW:0] train_err;
  logic train_sign_q;
  logic [SoftW-1:0] train_soft_q;
  logic [ErrW-1:0] train_err_q;

  assign soft_ext = ZW'(signed'(ffe_slc_soft_s8_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_q <= '0;
    end else if (tb_slot_i == SlotW'(0)) begin
      z_q <= soft_ext - dfe_q;
    end
  end

  assign train_err = z_q[ZW-1] ? (ZW + 1)'(z_q) + (ZW + 1)'(Pam2Level) :
      (ZW + 1)'(z_q) - (ZW + 1)'(Pam2Level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_sign_q <= 1'b0;
      train_soft_q <= '0;
      train_err_q  <= '0;
    end else if (tb_slot_i == SlotW'(1)) begin
      train_sign_q <= z_q[ZW-1];
      train_soft_q <= sat_soft(32'(z_q));
      train_err_q  <= sat_soft(32'(train_err));
    end
  end

  // Modulo slice, d keeps the top four bits of sr and sets the half step
  logic signed [ ModW-1:0] reduced;
  logic signed [ ErrW-1:0] data_err;
  logic signed [SoftW-1:0] data_unreduced_q;

  assign reduced  = ffe_slc_soft_s8_i[ModW-1:0];
  assign data_err = ErrW'(signed'({1'b0, reduced[ModStepW-1:0]})) - ErrW'(Pam16Step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_unreduced_q <= '0;
    end else if (tb_slot_i == SlotW'(0)) begin
      data_unreduced_q <= ffe_slc_soft_s8_i - data_err;
    end
  end

  // Rebuild, x = sat(v - rnd(sum b_k x(n-k), 11), 14)
  logic [RebuildW-1:0] rebuild_sum;
  logic signed [RebuildDiffW-1:0] rebuild_diff;
  logic [SoftW-1:0] rebuilt;

  lor_slc_rebuild #(
      .SumW(RebuildSumW)
  ) u_rebuild (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_slot_i(tb_slot_i),
      .dfe_slc_tap_i(dfe_slc_tap_i),
      .slc_rebuild_x_hist_i(x_hist_q),
      .slc_rebuild_sum_o(rebuild_sum)
  );

  assign rebuild_diff = RebuildDiffW'(data_unreduced_q) - RebuildDiffW'(signed'(rebuild_sum));
  assign rebuilt = sat_soft(32'(rebuild_diff));

  // Result by mode
  logic signed [ErrW:0] err_wide;
  logic [ErrW:0] threshold;
  logic over_threshold;

  always_comb begin
    out_d = '0;
    out_d.valid = seq_slc_valid_i;
    unique case (seq_slc_mode_i)
      SlcTraining: begin
        out_d.soft_value = train_soft_q;
        out_d.unreduced = train_sign_q ? SoftW'(-Pam2Level) : SoftW'(Pam2Level);
        out_d.rebuilt = out_d.unreduced;
        out_d.err = train_err_q;
        out_d.dec = train_sign_q ? DecW'(-Pam2Dec) : DecW'(Pam2Dec);
        out_d.sign = train_sign_q;
      end
      SlcData: begin
        out_d.soft_value = SoftW'(reduced);
        out_d.unreduced = data_unreduced_q;
        out_d.rebuilt = rebuilt;
        out_d.err = data_err;
        out_d.dec = {reduced[ModW-1:ModStepW], 1'b1};
      end
      default: begin
        out_d.soft_value = ffe_slc_soft_s8_i;
        out_d.err = ffe_slc_soft_s8_i;
      end
    endcase

    err_wide = (ErrW + 1)'(signed'(out_d.err));
    threshold = {1'b0, cfg_slc_impulse_threshold_i};
    over_threshold = (err_wide >= signed'(threshold)) || (err_wide + signed'(threshold) <= 0);
    out_d.impulse = seq_slc_valid_i && (seq_slc_mode_i != SlcResidual) && (threshold != '0) &&
        over_threshold;
    out_d.qualify = seq_slc_valid_i && ((seq_slc_mode_i != SlcResidual) || seq_slc_echo_i) &&
        !out_d.impulse && !seq_slc_switch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (tb_win_edge_i) begin
      out_q <= out_d;
    end
  end

  assign slc_all_out_s9_o = out_q;

endmodule
