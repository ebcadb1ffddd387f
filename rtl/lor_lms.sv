// Shared LMS engine
//
// Every lane serves twelve taps per round, one per cycle, and the slot table
// fixes which tap that is from the lane index and the round position. In the
// read cycle we pick the tap's regressor, error and update decision and take
// the coefficient from its owner, and the lane hands back the write word and
// enable three cycles later, in the same slot of the next window.
module lor_lms
  import lor_pkg::*;
  import lor_lms_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only run, slot and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    // Only the reference pair is used
    input csr_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input group_ctrl_t [NumGroups-1:0] seq_lms_group_i,
    // Ages below the first regressor age are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_lms_txline_s0_i,
    input logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_i,
    // Only the error is used
    input slicer_out_t [NumPairs-1:0] slc_lms_out_s9_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0] slc_lms_qualify_i,
    input logic [NumPairs-1:0][DfeTaps-1:0] slc_lms_dec_hist_s9_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef_i,
    output logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] lms_ec_coef_o,
    output logic [NumPairs-1:0][EcLmsLanes-1:0] lms_ec_wen_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_i,
    output logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef_o,
    output logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef_i,
    output logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] lms_ffe_coef_o,
    output logic [NumPairs-1:0][FfeLmsLanes-1:0] lms_ffe_wen_o,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef_i,
    output logic [DfeLmsLanes-1:0][CoefW-1:0] lms_slc_coef_o,
    output logic [DfeLmsLanes-1:0] lms_slc_wen_o
);

  // The FFE and transmit lines share one regressor mux per lane
  if (FfeInW != TxW) begin : g_regressor_width
    $error("lor_lms expects FFE input and transmit words of one width");
  end

  // Round position
  logic [RoundW-1:0] round_pos;
  logic [3:1][RoundW-1:0] round_pos_q;

  assign round_pos = RoundW'(SlotsPerSym * tb_i.phase + tb_i.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_pos_q <= '0;
    end else begin
      round_pos_q <= {round_pos_q[2:1], round_pos};
    end
  end

  // Lane read side, also watched by the bound checker
  logic [LmsMulLanes-1:0][TxW-1:0] lane_regressor;
  logic [LmsMulLanes-1:0][CoefW-1:0] lane_coef;
  logic [LmsMulLanes-1:0][ErrW-1:0] lane_err;
  coef_group_e [LmsMulLanes-1:0] lane_group;
  logic [LmsMulLanes-1:0] lane_update;
  logic [DfeLmsLanes-1:0] dfe_sign;
  logic [DfeLmsLanes-1:0][CoefW-1:0] dfe_coef;
  logic [DfeLmsLanes-1:0][ErrW-1:0] dfe_err;
  logic [DfeLmsLanes-1:0] dfe_update;

  // Lane write side
  logic [LmsMulLanes-1:0][CoefW-1:0] lane_coef_out;
  logic [LmsMulLanes-1:0] lane_wen;
  logic [LmsMulLanes-1:0] lane_ffe_out;

  // Multiply lanes
  for (genvar lane = 0; lane < LmsMulLanes; lane++) begin : g_lane
    localparam bit IsPair = lane < PairLmsLanes;
    localparam int unsigned Pair = lane / LmsLanesPerPair;
    localparam int unsigned PairLane = lane % LmsLanesPerPair;
    localparam int unsigned Canceller = IsPair ? 0 : (lane - PairLmsLanes) / LmsLanesPerNext;
    localparam int unsigned NextLane = IsPair ? 0 : (lane - PairLmsLanes) % LmsLanesPerNext;
    localparam int unsigned ErrPair = IsPair ? Pair : Canceller / (NumPairs - 1);
    localparam lane_table_t Table = mul_lane_table(lane);

    logic read_main_tap;
    logic read_pre_tap;
    logic negate_s2;
    coef_group_e group_s2;
    coef_group_e group_s3;
    logic [MuW-1:0] mu_s2;
    logic [LeakW-1:0] leak_s2;

    assign read_main_tap = Table[round_pos].main_tap;
    assign read_pre_tap = Table[round_pos].pre_tap;
    assign lane_group[lane] = Table[round_pos].group;
    assign lane_ffe_out[lane] = Table[round_pos_q[3]].ffe;

    // Stage 2 and 3 controls
    // Every lane keeps its own copy. Synthesis would otherwise merge the equal
    // copies into one register that drives thousands of unbuffered loads.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        negate_s2 <= Table[0].ffe;
        group_s2 <= Table[0].group;
        group_s3 <= Table[0].group;
        mu_s2 <= '0;
        leak_s2 <= '0;
      end else begin
        negate_s2 <= Table[round_pos].ffe;
        group_s2 <= lane_group[lane];
        group_s3 <= group_s2;
        mu_s2 <= seq_lms_group_i[lane_group[lane]].mu;
        leak_s2 <= seq_lms_group_i[lane_group[lane]].leak;
      end
    end

    // Regressor candidates
    logic [TapsPerLmsLane-1:0][TxW-1:0] candidate;

    for (genvar r = 0; r < TapsPerLmsLane; r++) begin : g_candidate
      localparam int unsigned SourcePair = 32'(Table[r].pair);
      localparam int unsigned Age = 32'(Table[r].age);
      if (Table[r].ffe) begin : g_ffe
        assign candidate[r] = ffe_lms_xline_s6_i[SourcePair][Age];
      end else begin : g_tx
        assign candidate[r] = afe_lms_txline_s0_i[SourcePair][Age];
      end
    end

    assign lane_regressor[lane] = candidate[round_pos];

    // Coefficient from its owner
    if (!IsPair) begin : g_next_coef
      assign lane_coef[lane] = nx_lms_coef_i[Canceller][NextLane];
    end else if (PairLane < FfeLmsBase) begin : g_ec_coef
      assign lane_coef[lane] = ec_lms_coef_i[Pair][PairLane];
    end else if (PairLane >= EcLmsLanes) begin : g_ffe_coef
      assign lane_coef[lane] = ffe_lms_coef_i[Pair][PairLane-FfeLmsBase];
    end else begin : g_mixed_coef
      assign lane_coef[lane] = Table[round_pos].ffe ? ffe_lms_coef_i[Pair][PairLane-FfeLmsBase] :
          ec_lms_coef_i[Pair][PairLane];
    end

    // Update decision
    logic fixed_tap;

    assign fixed_tap = read_main_tap | (read_pre_tap & (cfg_i.ref_pair == PairIdxW'(Pair)));
    assign lane_err[lane] = slc_lms_out_s9_i[ErrPair].err;
    assign lane_update[lane] = tb_i.run & seq_lms_group_i[lane_group[lane]].enable &
        slc_lms_qualify_i[ErrPair] & ~fixed_tap;

    lor_lms_lane u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .err_i(lane_err[lane]),
        .regressor_i(lane_regressor[lane]),
        .coef_i(lane_coef[lane]),
        .update_i(lane_update[lane]),
        .negate_i(negate_s2),
        .mu_i(mu_s2),
        .leak_i(leak_s2),
        .group_i(group_s3),
        .coef_o(lane_coef_out[lane]),
        .wen_o(lane_wen[lane])
    );
  end

  // DFE lanes
  for (genvar lane = 0; lane < DfeLmsLanes; lane++) begin : g_dfe_lane
    localparam lane_table_t Table = dfe_table(lane);

    logic [PairIdxW-1:0] read_pair;
    logic [TapsPerLmsLane-1:0] candidate;
    logic [MuW-1:0] mu_s2;
    logic [LeakW-1:0] leak_s2;

    assign read_pair = Table[round_pos].pair;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mu_s2   <= '0;
        leak_s2 <= '0;
      end else begin
        mu_s2   <= seq_lms_group_i[GrpDfe].mu;
        leak_s2 <= seq_lms_group_i[GrpDfe].leak;
      end
    end

    for (genvar r = 0; r < TapsPerLmsLane; r++) begin : g_candidate
      localparam int unsigned SourcePair = 32'(Table[r].pair);
      localparam int unsigned Tap = 32'(Table[r].age);
      assign candidate[r] = slc_lms_dec_hist_s9_i[SourcePair][Tap];
    end

    assign dfe_sign[lane] = candidate[round_pos];
    assign dfe_coef[lane] = slc_lms_coef_i[lane];
    assign dfe_err[lane] = slc_lms_out_s9_i[read_pair].err;
    assign dfe_update[lane] = tb_i.run & seq_lms_group_i[GrpDfe].enable &
        slc_lms_qualify_i[read_pair];

    lor_lms_dfe_lane u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .err_i(dfe_err[lane]),
        .sign_i(dfe_sign[lane]),
        .coef_i(dfe_coef[lane]),
        .update_i(dfe_update[lane]),
        .mu_i(mu_s2),
        .leak_i(leak_s2),
        .coef_o(lms_slc_coef_o[lane]),
        .wen_o(lms_slc_wen_o[lane])
    );
  end

  // Write ports
  // A mixed lane drives both of its ports, and the enable goes to the port it
  // read three cycles before.
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair_port
    for (genvar lane = 0; lane < EcLmsLanes; lane++) begin : g_ec
      localparam int unsigned Index = pair * LmsLanesPerPair + lane;
      assign lms_ec_coef_o[pair][lane] = lane_coef_out[Index];
      assign lms_ec_wen_o[pair][lane]  = lane_wen[Index] & ~lane_ffe_out[Index];
    end
    for (genvar lane = 0; lane < FfeLmsLanes; lane++) begin : g_ffe
      localparam int unsigned Index = pair * LmsLanesPerPair + FfeLmsBase + lane;
      assign lms_ffe_coef_o[pair][lane] = lane_coef_out[Index];
      assign lms_ffe_wen_o[pair][lane]  = lane_wen[Index] & lane_ffe_out[Index];
    end
  end

  for (genvar canceller = 0; canceller < NumNext; canceller++) begin : g_next_port
    for (genvar lane = 0; lane < LmsLanesPerNext; lane++) begin : g_lane
      localparam int unsigned Index = PairLmsLanes + canceller * LmsLanesPerNext + lane;
      assign lms_nx_coef_o[canceller][lane] = lane_coef_out[Index];
      assign lms_nx_wen_o[canceller][lane]  = lane_wen[Index];
    end
  end

endmodule
