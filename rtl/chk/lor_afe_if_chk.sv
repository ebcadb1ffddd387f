// Checker for lor_afe_if
module lor_afe_if_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic [PhaseW-1:0] phase_i,
    input logic strobe_i,
    input logic edge_copies_match_i,
    input logic run_i,
    input logic [NumPairs-1:0][AdcW-1:0] adc_s0_i,
    input logic [NumPairs-1:0][TxW-1:0] tx_i,
    input logic signed [LineOffW-1:0] line_target_i,
    input logic signed [LineOffW-1:0] line_offset_i,
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] txline_i,
    input logic [NumPairs-1:0][SkewW-1:0] skew_i,
    input align_status_t align_i,
    input logic [NumPairs-1:0] deskew_valid_i,
    input logic deskew_drop_i,
    input logic deskew_insert_i,
    input logic [NumPairs-1:0][DeskewDepthW-1:0] deskew_depth_i,
    input logic deskew_align_i,
    input logic [NumPairs-1:0] deskew_ready_i,
    input logic deskew_read_i,
    input logic deskew_read_second_i,
    input logic [NumPairs-1:0][DeskewCountW-1:0] deskew_fill_i,
    input logic [NumPairs-1:0][DeskewCountW-1:0] deskew_count_i,
    input logic [NumPairs-1:0][DeskewCountW:0] deskew_count_next_i,
    input logic [NumPairs-1:0][SoftW-1:0] rx_soft_i,
    input logic [NumPairs-1:0][DecW-1:0] rx_dec_i,
    input logic [NumPairs-1:0] rx_erasure_i,
    input logic rx_valid_i
);

  localparam int unsigned Entries = DeskewEntries;
  localparam int unsigned CountW = DeskewCountW;

  // Checks start with the first reset, because the state and the reset
  // synchronizer hold random values before it
  logic in_reset;
  logic active;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(in_reset)
  );

  assign active = !in_reset;

  // Time base
  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!active) slot_i < SlotW'(SlotsPerSym));

  a_slot_step :
  assert property (@(posedge clk_i) disable iff (!active)
      slot_i != SlotW'(SlotsPerSym - 1) |=> slot_i == $past(
      slot_i
  ) + 1'b1);

  a_slot_wrap :
  assert property (@(posedge clk_i) disable iff (!active)
      slot_i == SlotW'(SlotsPerSym - 1) |=> slot_i == '0);

  a_edge_copies :
  assert property (@(posedge clk_i) disable iff (!active) edge_copies_match_i);

  a_strobe_slot :
  assert property (@(posedge clk_i) disable iff (!active)
      strobe_i == (slot_i == SlotW'(SlotsPerSym - 1)));

  a_phase_step :
  assert property (@(posedge clk_i) disable iff (!active) strobe_i |=> phase_i == $past(
      phase_i
  ) + 1'b1);

  a_phase_hold :
  assert property (@(posedge clk_i) disable iff (!active) !strobe_i |=> $stable(phase_i));

  a_run_sticky :
  assert property (@(posedge clk_i) disable iff (!active) run_i |=> run_i);

  a_run_start :
  assert property (@(posedge clk_i) disable iff (!active) strobe_i |=> run_i);

  // Captures only at the window edge
  a_adc_hold :
  assert property (@(posedge clk_i) disable iff (!active) !strobe_i |=> $stable(adc_s0_i));

  // Transmit lines. We keep the words of every window edge and step our own
  // offset toward the follower position of RealignShiftDelay - 1 windows
  // before, then compare every age of every line with the word that the
  // offset puts there.
  localparam int unsigned HistoryDepth = TxLineDepth + LineAhead + LineOffsetMax;
  localparam int unsigned TargetStages = RealignShiftDelay - 1;

  logic [NumPairs-1:0][HistoryDepth-1:0][TxW-1:0] history_q;
  int target_q[TargetStages];
  int offset_q;
  int offset_step;
  logic [NumPairs-1:0] line_match;

  assign offset_step = (target_q[TargetStages-1] > offset_q) ? 1 :
      (target_q[TargetStages-1] < offset_q) ? -1 : 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      for (int i = 0; i < TargetStages; i++) target_q[i] <= 0;
      offset_q <= 0;
    end else if (strobe_i) begin
      for (int p = 0; p < NumPairs; p++) begin
        history_q[p] <= {history_q[p][HistoryDepth-2:0], tx_i[p]};
      end
      target_q[0] <= int'(line_target_i);
      for (int i = 1; i < TargetStages; i++) target_q[i] <= target_q[i-1];
      offset_q <= offset_q + offset_step;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      line_match[p] = 1'b1;
      for (int a = 0; a < TxLineDepth; a++) begin
        int k;
        k = int'(LineAhead) + offset_q + a;
        if (k < 0 || k >= int'(HistoryDepth) || txline_i[p][a] != history_q[p][k]) begin
          line_match[p] = 1'b0;
        end
      end
    end
  end

  a_line_target_range :
  assert property (@(posedge clk_i) disable iff (!active)
      int'(line_target_i) >= -int'(LineOffsetMax) && int'(line_target_i) <= int'(LineOffsetMax))
  else $error("%m: follower position %0d outside the line range", line_target_i);

  a_line_offset :
  assert property (@(posedge clk_i) disable iff (!active) int'(line_offset_i) == offset_q)
  else $error("%m: line offset %0d, expected %0d", line_offset_i, offset_q);

  for (genvar p = 0; p < NumPairs; p++) begin : g_line
    a_line_words :
    assert property (@(posedge clk_i) disable iff (!active) line_match[p])
    else $error("%m: pair %0d line does not hold the words of offset %0d", p, offset_q);
  end

  // Deskew FIFOs
  a_read_all_ready :
  assert property (@(posedge clk_i) disable iff (!active)
      strobe_i && deskew_read_i |-> &deskew_ready_i);

  a_realign_one_way :
  assert property (@(posedge clk_i) disable iff (!active) !(deskew_drop_i && deskew_insert_i));

  // The second read follows exactly the edges with a read after which every
  // pair holds at least depth + 2 entries
  logic [NumPairs-1:0] surplus;

  for (genvar p = 0; p < NumPairs; p++) begin : g_surplus
    assign surplus[p] = deskew_count_next_i[p] >=
        (CountW + 1)'(deskew_depth_i[p]) + (CountW + 1)'(2);
  end

  a_second_after_read :
  assert property (@(posedge clk_i) disable iff (!active)
      deskew_read_second_i |-> slot_i == '0 && rx_valid_i);

  a_second_read :
  assert property (@(posedge clk_i) disable iff (!active)
      strobe_i |=> deskew_read_second_i == $past(
      deskew_read_i && &surplus
  ));

  a_second_slot :
  assert property (@(posedge clk_i) disable iff (!active) slot_i != '0 |-> !deskew_read_second_i);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    int depth_expected;

    // Depth SKEW (clamped) + 1 - alignment
    assign depth_expected = ((int'(skew_i[p]) > int'(SkewMax)) ? int'(SkewMax) : int'(skew_i[p])) +
        1 - int'($signed(align_i.pair[p]));

    a_align_code :
    assert property (@(posedge clk_i) disable iff (!active) align_i.pair[p] != 2'b10)
    else $error("%m: pair %0d alignment code -2", p);

    a_depth_rule :
    assert property (@(posedge clk_i) disable iff (!active)
        int'(deskew_depth_i[p]) == depth_expected)
    else $error("%m: pair %0d depth %0d, expected %0d", p, deskew_depth_i[p], depth_expected);

    a_depth_range :
    assert property (@(posedge clk_i) disable iff (!active)
        deskew_depth_i[p] <= DeskewDepthW'(DeskewDepthMax));

    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!active)
        strobe_i && deskew_read_i |-> deskew_count_i[p] > CountW'(deskew_depth_i[p]));

    // Readiness is sampled in slot 1 and must still hold at the window edge
    a_ready_current :
    assert property (@(posedge clk_i) disable iff (!active)
        strobe_i |-> deskew_ready_i[p] == (deskew_count_i[p] > CountW'(deskew_depth_i[p])));

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!active)
        strobe_i |-> deskew_count_next_i[p] <= (CountW + 1)'(Entries));

    // A backward realignment adds at most one entry above the depth, and the
    // spare entry takes it
    a_one_surplus :
    assert property (@(posedge clk_i) disable iff (!active)
        deskew_count_i[p] <= CountW'(deskew_depth_i[p]) + CountW'(2));

    // Nothing is read that was never written
    a_count_within_fill :
    assert property (@(posedge clk_i) disable iff (!active) deskew_count_i[p] <= deskew_fill_i[p]);

    a_fill_range :
    assert property (@(posedge clk_i) disable iff (!active) deskew_fill_i[p] <= CountW'(Entries));

    a_fill_step :
    assert property (@(posedge clk_i) disable iff (!active)
        strobe_i && deskew_valid_i[p] && deskew_fill_i[p] < CountW'(Entries)
        |=> deskew_fill_i[p] == $past(
        deskew_fill_i[p]
    ) + 1'b1);

    a_fill_hold :
    assert property (@(posedge clk_i) disable iff (!active)
        !(strobe_i && deskew_valid_i[p]) |=> $stable(
        deskew_fill_i[p]
    ));

    // Aligned pairs hold exactly their depth plus the entry being read
    a_aligned_count :
    assert property (@(posedge clk_i) disable iff (!active)
        strobe_i && deskew_align_i && deskew_ready_i[p]
        |-> deskew_count_i[p] == CountW'(deskew_depth_i[p]) + 1'b1);
  end

  // PCS outputs
  a_valid_slot :
  assert property (@(posedge clk_i) disable iff (!active)
      rx_valid_i |-> slot_i == '0 || (slot_i == SlotW'(1) && $past(
      rx_valid_i
  ) && $past(
      deskew_read_second_i
  )));

  a_valid_from_read :
  assert property (@(posedge clk_i) disable iff (!active) strobe_i |=> rx_valid_i == $past(
      deskew_read_i
  ));

  a_valid_from_second :
  assert property (@(posedge clk_i) disable iff (!active) slot_i == '0 |=> rx_valid_i == $past(
      deskew_read_second_i
  ));

  // An erasure is only ever the placeholder of a backward realignment, which
  // leaves the FIFOs within DeskewDepthMax + 2 windows
  localparam int unsigned PlaceholderLife = DeskewDepthMax + 2;
  localparam int unsigned AgeW = $clog2(PlaceholderLife + 2);

  logic [AgeW-1:0] insert_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_age_q <= AgeW'(PlaceholderLife + 1);
    end else if (strobe_i) begin
      if (deskew_insert_i) begin
        insert_age_q <= '0;
      end else if (insert_age_q <= AgeW'(PlaceholderLife)) begin
        insert_age_q <= insert_age_q + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NumPairs; i++) begin : g_lane
    a_erasure_zero :
    assert property (@(posedge clk_i) disable iff (!active)
        rx_erasure_i[i] |-> rx_soft_i[i] == '0 && rx_dec_i[i] == '0);

    a_erasure_placeholder :
    assert property (@(posedge clk_i) disable iff (!active)
        rx_valid_i && rx_erasure_i[i] |-> insert_age_q <= AgeW'(PlaceholderLife));
  end

  a_outputs_held :
  assert property (@(posedge clk_i) disable iff (!active)
      !(strobe_i && deskew_read_i) && !deskew_read_second_i |=> $stable(
      rx_soft_i
  ) && $stable(
      rx_dec_i
  ) && $stable(
      rx_erasure_i
  ));

endmodule
