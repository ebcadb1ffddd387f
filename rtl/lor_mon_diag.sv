// Cable diagnostics search
//
// A search streams one echo register per cycle from the LMS update port of the
// selected pair, one LMS lane per round, so every tap passes exactly once in
// ascending order. Head and tail taps are brought to the head-tap LSB, and one
// comparator keeps the tap of largest magnitude. The distance counts from the
// nominal tap 0, so every tap also carries its index plus the line offset of
// the start window. The results and the distance product load at the window
// edge after the last compare.
module lor_mon_diag
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the diagnostics fields of the configuration are used
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_mon_coef_i,
    input logic signed [LineOffW-1:0] afe_mon_line_offset_i,
    output logic mon_csr_diag_busy_o,
    output logic [7:0] mon_csr_diag_tap_o,
    output logic [DiagAmpW-1:0] mon_csr_diag_amplitude_o,
    output logic [DiagDistW-1:0] mon_csr_diag_distance_o,
    output logic mon_csr_diag_done_o
);

  localparam int unsigned TapW = 8;
  // Tap plus line offset, 0 to 255 + LineOffsetMax once negative values are cut
  localparam int unsigned DistTapW = TapW + 1;
  localparam int unsigned LaneW = $clog2(EcLmsLanes);
  localparam int unsigned LengthW = 16;
  localparam int unsigned RoundCycles = SlotsPerSym * SymsPerRound;
  localparam int unsigned LastPhase = SymsPerRound - 1;

  logic window_load;
  logic round_end;

  assign window_load = tb_i.win_edge & tb_i.run;
  assign round_end   = window_load & (tb_i.phase == PhaseW'(LastPhase));

  // Search control
  logic busy_q;
  logic scan_q;
  logic finish_q;
  logic [LaneW-1:0] lane_q;
  logic [PairIdxW-1:0] pair_q;
  logic [TapW-1:0] first_tap_q;
  logic [LengthW-1:0] tap_length_q;
  logic signed [LineOffW-1:0] line_offset_q;
  logic start;
  logic last_lane;
  logic scan_begin;
  logic [LaneW-1:0] lane_d;
  logic [PairIdxW-1:0] pair_d;

  assign start = window_load & cfg_i.diag_start & ~busy_q;
  assign last_lane = lane_q == LaneW'(EcLmsLanes - 1);
  assign scan_begin = round_end & (start | (busy_q & ~scan_q & ~finish_q));
  assign pair_d = start ? cfg_i.diag_pair : pair_q;

  always_comb begin
    if (scan_begin || (round_end && scan_q && last_lane)) begin
      lane_d = '0;
    end else if (round_end && scan_q) begin
      lane_d = lane_q + 1'b1;
    end else begin
      lane_d = lane_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      scan_q <= 1'b0;
      finish_q <= 1'b0;
      lane_q <= '0;
      pair_q <= '0;
      first_tap_q <= '0;
      tap_length_q <= '0;
      line_offset_q <= '0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        first_tap_q <= cfg_i.diag_first_tap;
        tap_length_q <= cfg_i.diag_tap_length;
        line_offset_q <= afe_mon_line_offset_i;
      end else if (window_load && finish_q) begin
        busy_q <= 1'b0;
      end

      if (window_load) finish_q <= scan_q & round_end & last_lane;

      if (scan_begin) begin
        scan_q <= 1'b1;
      end else if (round_end && scan_q) begin
        scan_q <= ~last_lane;
      end

      lane_q <= lane_d;
      pair_q <= pair_d;
    end
  end

  // Register select, one flop per pair and lane. A binary lane and pair code
  // would drive every bit of the select tree from one flop, which misses
  // the clock by far.
  logic [NumPairs-1:0][EcLmsLanes-1:0] select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        for (int l = 0; l < EcLmsLanes; l++) begin
          select_q[p][l] <= (pair_d == PairIdxW'(p)) && (lane_d == LaneW'(l));
        end
      end
    end
  end

  // Tap read in this cycle
  logic [TapW-1:0] tap;
  logic [TapW-1:0] round_cycle;

  assign round_cycle = TapW'(SlotsPerSym) * TapW'(tb_i.phase) + TapW'(tb_i.slot);
  assign tap = TapW'(RoundCycles) * TapW'(lane_q) + round_cycle;

  // Stage 1: stated bits of the selected register
  logic [DiagAmpW-1:0] stated;
  logic [DiagAmpW-1:0] stated_s1_q;
  logic [TapW-1:0] tap_s1_q;
  logic valid_s1_q;

  always_comb begin
    stated = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int l = 0; l < EcLmsLanes; l++) begin
        stated |= ec_mon_coef_i[p][l][GuardW+:DiagAmpW] & {DiagAmpW{select_q[p][l]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stated_s1_q <= '0;
      tap_s1_q <= '0;
      valid_s1_q <= 1'b0;
    end else begin
      stated_s1_q <= stated;
      tap_s1_q <= tap;
      valid_s1_q <= scan_q && tb_i.run && (tap >= first_tap_q) && (tap < TapW'(EcTaps));
    end
  end

  // Tap plus line offset, cut at 0
  function automatic logic [DistTapW-1:0] distance_tap(logic [TapW-1:0] index,
                                                       logic signed [LineOffW-1:0] offset);
    logic signed [DistTapW:0] sum;
    sum = $signed({2'b00, index}) + (DistTapW + 1)'(offset);
    return sum[DistTapW] ? '0 : sum[DistTapW-1:0];
  endfunction

  // Stage 2: amplitude on the head-tap scale. A tail register is sign-extended
  // from its stated 12 bits, so its low 16 stated bits with two zeros appended
  // are the stated value times 4.
  logic signed [DiagAmpW-1:0] amplitude;
  logic [DiagAmpW-1:0] magnitude;
  logic signed [DiagAmpW-1:0] amplitude_s2_q;
  logic [DiagAmpW-1:0] magnitude_s2_q;
  logic [TapW-1:0] tap_s2_q;
  logic [DistTapW-1:0] dist_tap_s2_q;
  logic valid_s2_q;

  always_comb begin
    if (tap_s1_q < TapW'(EcHeadTaps)) begin
      amplitude = stated_s1_q;
    end else begin
      amplitude = {stated_s1_q[DiagAmpW-EcTailShift-1:0], EcTailShift'(0)};
    end
  end

  assign magnitude = amplitude[DiagAmpW-1] ? DiagAmpW'(-amplitude) : DiagAmpW'(amplitude);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amplitude_s2_q <= '0;
      magnitude_s2_q <= '0;
      tap_s2_q <= '0;
      dist_tap_s2_q <= '0;
      valid_s2_q <= 1'b0;
    end else begin
      amplitude_s2_q <= amplitude;
      magnitude_s2_q <= magnitude;
      tap_s2_q <= tap_s1_q;
      dist_tap_s2_q <= distance_tap(tap_s1_q, line_offset_q);
      valid_s2_q <= valid_s1_q;
    end
  end

  // Stage 3: compare with the best so far
  logic signed [DiagAmpW-1:0] best_amplitude_q;
  logic [DiagAmpW-1:0] best_magnitude_q;
  logic [TapW-1:0] best_tap_q;
  logic [DistTapW-1:0] best_dist_tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_amplitude_q <= '0;
      best_magnitude_q <= '0;
      best_tap_q <= '0;
      best_dist_tap_q <= '0;
    end else if (start) begin
      best_amplitude_q <= '0;
      best_magnitude_q <= '0;
      best_tap_q <= cfg_i.diag_first_tap;
      best_dist_tap_q <= distance_tap(cfg_i.diag_first_tap, afe_mon_line_offset_i);
    end else if (valid_s2_q && magnitude_s2_q > best_magnitude_q) begin
      best_amplitude_q <= amplitude_s2_q;
      best_magnitude_q <= magnitude_s2_q;
      best_tap_q <= tap_s2_q;
      best_dist_tap_q <= dist_tap_s2_q;
    end
  end

  // Results
  logic [TapW-1:0] result_tap_q;
  logic [DiagAmpW-1:0] result_amplitude_q;
  logic [DiagDistW-1:0] result_distance_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_tap_q <= '0;
      result_amplitude_q <= '0;
      result_distance_q <= '0;
    end else if (window_load && finish_q) begin
      result_tap_q <= best_tap_q;
      result_amplitude_q <= best_amplitude_q;
      // The product can exceed 24 bits only for FIRST_TAP above 253, and the
      // register keeps its low 24 bits
      result_distance_q <= DiagDistW'(DiagDistW'(best_dist_tap_q) * DiagDistW'(tap_length_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= window_load & finish_q;
    end
  end

  assign mon_csr_diag_busy_o = busy_q;
  assign mon_csr_diag_tap_o = result_tap_q;
  assign mon_csr_diag_amplitude_o = result_amplitude_q;
  assign mon_csr_diag_distance_o = result_distance_q;
  assign mon_csr_diag_done_o = done_q;

endmodule
