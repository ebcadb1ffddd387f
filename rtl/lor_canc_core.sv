// One echo or NEXT canceller: multiply lanes, compressor tree and accumulator.
//
// Tap j sits in lane j / 3, slot j % 3, and in every cycle each lane multiplies
// its current slot's tap by that tap's transmit word. The product rows of all
// lanes go through one pipelined tree, the accumulator adds the three slot
// sums of a window, and the saturated estimate is held four windows later.
// The LMS engine reads and writes the tap registers through its update ports.
// A realignment moves the transmit line and never a coefficient.
module lor_canc_core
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
    // Every cycle is computed the same way, so run is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumTaps-1:0][TxW-1:0] txline_s0_i,
    output logic [EstW-1:0] est_s4_o,
    output logic [NumLmsLanes-1:0][CoefW-1:0] lms_coef_o,
    input logic [NumLmsLanes-1:0][CoefW-1:0] lms_coef_i,
    input logic [NumLmsLanes-1:0] lms_wen_i
);

  localparam int unsigned NumLanes = (NumTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned HeadLanes = (HeadTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned TailLanes = NumLanes - HeadLanes;
  localparam int unsigned TailTaps = NumTaps - HeadTaps;
  localparam int unsigned HeadProdW = HeadStatedW + TxW;
  localparam int unsigned TailProdW = TailStatedW + TxW;

  // Largest product magnitudes in head LSBs
  localparam longint unsigned HeadProdMax = longint'(1) << (HeadProdW - 2);
  localparam longint unsigned TailProdMax = longint'(1) << (TailProdW - 2 + TailShift);

  function automatic int unsigned signed_width(longint unsigned bound);
    int unsigned width = 1;
    while ((longint'(1) << (width - 1)) - 1 < bound) width++;
    return width;
  endfunction

  localparam int unsigned SlotSumW = signed_width(
      longint'(HeadLanes) * HeadProdMax + longint'(TailLanes) * TailProdMax
  );
  localparam int unsigned AccW = signed_width(
      longint'(HeadTaps) * HeadProdMax + longint'(TailTaps) * TailProdMax
  );
  localparam int unsigned NumRows = 2 * NumLanes + 1;

  // The three tree stages. The estimate is held in the same windows for any
  // depth from two to four, because the total waits for the window edge.
  localparam int unsigned PipeDepth = 3;
  localparam int unsigned FirstSlot = PipeDepth % SlotsPerSym;

  function automatic int unsigned lane_taps(int unsigned lane);
    return (NumTaps > SlotsPerSym * lane + SlotsPerSym) ? SlotsPerSym :
        NumTaps - SlotsPerSym * lane;
  endfunction

  function automatic int unsigned lane_head_slots(int unsigned lane);
    if (HeadTaps >= SlotsPerSym * lane + SlotsPerSym) return SlotsPerSym;
    if (HeadTaps <= SlotsPerSym * lane) return 0;
    return HeadTaps - SlotsPerSym * lane;
  endfunction

  // Each lane's high row is signed. We flip its sign bit to read it as
  // unsigned and fold the removed weights into one constant row.
  function automatic longint row_constant();
    longint constant_sum = 0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_head_slots(lane) > 0) begin
        constant_sum -= longint'(1) << (HeadProdW - 1);
      end else begin
        constant_sum -= longint'(1) << (TailProdW - 1 + TailShift);
      end
    end
    return constant_sum;
  endfunction

  logic [NumLanes-1:0][CoefW-1:0] lane_coef;
  logic [NumRows-1:0][SlotSumW-1:0] rows;

  // Slot copies. The slot counter cannot drive the selects of every lane in
  // one cycle, so each group of lanes and the accumulator take a one-hot slot
  // from a register of their own. It is loaded from the next slot and resets
  // to slot 0 like the counter, so it follows tb_i.slot cycle for cycle. keep
  // stops synthesis from merging the copies back into one.
  localparam int unsigned CopyLanes = 4;
  localparam int unsigned NumCopies = (NumLanes + CopyLanes - 1) / CopyLanes;
  localparam logic [SlotsPerSym-1:0] SlotZeroOnehot = SlotsPerSym'(1);

  logic [SlotW-1:0] slot_next;
  logic [SlotsPerSym-1:0] slot_onehot_next;
  logic [NumCopies-1:0][SlotsPerSym-1:0] lane_slot_q;
  logic [SlotsPerSym-1:0] acc_slot_q;

  assign slot_next = (tb_i.slot == SlotW'(SlotsPerSym - 1)) ? '0 : tb_i.slot + 1'b1;

  always_comb begin
    for (int s = 0; s < SlotsPerSym; s++) begin
      slot_onehot_next[s] = slot_next == SlotW'(s);
    end
  end

  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_slot_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_slot_q[copy] <= SlotZeroOnehot;
      end else begin
        lane_slot_q[copy] <= slot_onehot_next;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_slot_q <= SlotZeroOnehot;
    end else begin
      acc_slot_q <= slot_onehot_next;
    end
  end

  assign rows[NumRows-1] = SlotSumW'(row_constant());

  // Multiply lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    localparam int unsigned Taps = lane_taps(lane);
    localparam int unsigned HeadSlots = lane_head_slots(lane);
    localparam int unsigned ProdW = (HeadSlots > 0) ? HeadProdW : TailProdW;
    localparam int unsigned Offset = (HeadSlots > 0) ? 0 : TailShift;
    localparam int unsigned LmsLane = lane / SymsPerRound;

    logic [SlotsPerSym-1:0][TxW-1:0] lane_tx;
    logic lane_wen;
    logic [ProdW-1:0] prod_high;
    logic [ProdW-4:0] prod_low;

    for (genvar s = 0; s < SlotsPerSym; s++) begin : gen_tx
      if (s < Taps) begin : gen_word
        assign lane_tx[s] = txline_s0_i[SlotsPerSym*lane+s];
      end else begin : gen_none
        assign lane_tx[s] = '0;
      end
    end

    // The engine writes back the tap it read three cycles before, which is
    // the lane one round phase behind the current one.
    assign lane_wen = lms_wen_i[LmsLane] && (tb_i.phase == PhaseW'((lane + 1) % SymsPerRound));

    lor_canc_lane #(
        .NumTaps(Taps),
        .HeadSlots(HeadSlots),
        .HeadStatedW(HeadStatedW),
        .TailStatedW(TailStatedW),
        .TailShift(TailShift)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slot_onehot_i(lane_slot_q[lane/CopyLanes]),
        .tx_i(lane_tx),
        .wen_i(lane_wen),
        .wdata_i(lms_coef_i[LmsLane]),
        .coef_o(lane_coef[lane]),
        .prod_high_o(prod_high),
        .prod_low_o(prod_low)
    );

    assign rows[2*lane]   = SlotSumW'({~prod_high[ProdW-1], prod_high[ProdW-2:0]}) << Offset;
    assign rows[2*lane+1] = SlotSumW'(prod_low) << Offset;
  end

  // Update port reads
  for (genvar lms_lane = 0; lms_lane < NumLmsLanes; lms_lane++) begin : gen_lms
    logic [SymsPerRound-1:0][CoefW-1:0] candidates;

    for (genvar phase = 0; phase < SymsPerRound; phase++) begin : gen_phase
      if (SymsPerRound * lms_lane + phase < NumLanes) begin : gen_lane_coef
        assign candidates[phase] = lane_coef[SymsPerRound*lms_lane+phase];
      end else begin : gen_empty
        assign candidates[phase] = '0;
      end
    end

    assign lms_coef_o[lms_lane] = candidates[tb_i.phase];
  end

  // The tree and accumulator registers have no reset, so the total is
  // not taken until they hold values computed after reset.
  logic [PipeDepth-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PipeDepth-2:0], 1'b1};
    end
  end

  // Tree and accumulator
  logic [SlotSumW-1:0] slot_sum;

  lor_canc_tree #(
      .NumRows(NumRows),
      .W(SlotSumW)
  ) u_tree (
      .clk_i (clk_i),
      .rows_i(rows),
      .sum_o (slot_sum)
  );

  lor_canc_acc #(
      .InW(SlotSumW),
      .AccW(AccW),
      .OutShift(OutShift),
      .FirstSlot(FirstSlot)
  ) u_acc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_onehot_i(acc_slot_q),
      .win_edge_i(tb_i.win_edge),
      .valid_i(valid_q[PipeDepth-1]),
      .sum_i(slot_sum),
      .est_s4_o(est_s4_o)
  );

endmodule
