// Bound checker of the LMS coefficient window
//
// The checker places the requested tap with the map of the specification,
// records the word its owner presents in the tap's first slot from the third
// cycle of the request on, and then holds the response to that word and
// cycle. A write must appear on the tap's own update port three cycles after
// that slot. A canceller write skips its slot in windows C + 2 and C + 3 of a
// realignment, and an FFE or DFE write in windows T_d + 1 and T_d + 2 of a
// move of its own pair.
module lor_lms_coef_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only run, slot, phase, the reference pair and the pair map are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input realign_t ted_lms_realign_i,
    input align_move_t align_lms_move_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input coef_req_t csr_lms_coef_req_i,
    input coef_rsp_t lms_csr_coef_rsp_o,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] lms_ec_coef_o,
    input logic [NumPairs-1:0][EcLmsLanes-1:0] lms_ec_wen_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef_o,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef_i,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] lms_ffe_coef_o,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0] lms_ffe_wen_o,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef_i,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] lms_slc_coef_o,
    input logic [DfeLmsLanes-1:0] lms_slc_wen_o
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
  localparam int unsigned AgeW = 5;
  localparam int unsigned FirstSlot = 3;
  localparam int unsigned ReadDone = 2;
  localparam int unsigned WriteDone = 3;
  localparam int unsigned ErrorDone = 2;
  localparam int unsigned ReadBound = 16;
  localparam int unsigned WriteBound = 17;
  localparam int unsigned CarryBound = WriteBound + RoundLen;

  typedef enum logic [2:0] {
    KindNone,
    KindEcho,
    KindNext,
    KindFfe,
    KindDfe
  } kind_e;

  // Requested tap, placed from the byte address map
  typedef struct packed {
    kind_e kind;
    logic [3:0] owner;
    logic [7:0] tap;
  } target_t;

  function automatic target_t target_of(logic [CoefIndexW-1:0] index,
                                        logic [NumPairs-1:0][PairIdxW-1:0] pair_map);
    target_t target = '0;
    logic [CoefIndexW-1:0] dfe_offset = index - CoefIndexW'('h840);
    if (index < CoefIndexW'('h400)) begin
      if (32'(index[7:0]) < EcTaps) begin
        target = '{KindEcho, 4'(index[9:8]), index[7:0]};
      end
    end else if (index < CoefIndexW'('h800)) begin
      if (32'(index[9:6]) < NumNext && 32'(index[5:0]) < NextTaps) begin
        target = '{KindNext, index[9:6], 8'(index[5:0])};
      end
    end else if (index < CoefIndexW'('h840)) begin
      target = '{KindFfe, 4'(index[5:4]), 8'(index[3:0])};
    end else if (index < CoefIndexW'('h8c0)) begin
      if (32'(dfe_offset[4:0]) < DfeTaps) begin
        target = '{KindDfe, 4'(pair_map[dfe_offset[6:5]]), 8'(dfe_offset[4:0]) + 8'd1};
      end
    end
    return target;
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

  // Placement tables, computed once from the specification's map
  typedef struct packed {
    logic [4:0] port_lane;
    logic [RoundW-1:0] round;
  } place_t;

  typedef place_t [255:0] canceller_table_t;
  typedef place_t [FfeTaps-1:0] ffe_table_t;
  typedef place_t [NumPairs*DfeTaps-1:0] dfe_table_t;

  function automatic canceller_table_t canceller_places();
    canceller_table_t places;
    for (int unsigned tap = 0; tap < 256; tap++) begin
      int unsigned position = tap / SlotsPerSym;
      places[tap].port_lane = 5'(position / SymsPerRound);
      places[tap].round = RoundW'(SlotsPerSym * (position % SymsPerRound) + tap % SlotsPerSym);
    end
    return places;
  endfunction

  function automatic ffe_table_t ffe_places();
    ffe_table_t places;
    for (int unsigned tap = 0; tap < FfeTaps; tap++) begin
      int unsigned position = ffe_position(tap);
      places[tap].port_lane = 5'(position / SymsPerRound - FfeLmsBase);
      places[tap].round = RoundW'(SlotsPerSym * (position % SymsPerRound) + ffe_class(tap));
    end
    return places;
  endfunction

  function automatic dfe_table_t dfe_places();
    dfe_table_t places;
    for (int unsigned order = 0; order < NumPairs * DfeTaps; order++) begin
      places[order].port_lane = 5'(order / RoundLen);
      places[order].round = RoundW'(order % RoundLen);
    end
    return places;
  endfunction

  localparam canceller_table_t CancellerPlace = canceller_places();
  localparam ffe_table_t FfePlace = ffe_places();
  localparam dfe_table_t DfePlace = dfe_places();

  // Request tracking
  logic accept;
  logic busy_q;
  logic write_q;
  logic refused_q;
  logic [31:0] wdata_q;
  target_t target_q;
  logic [AgeW-1:0] age_q;
  logic seen_q;
  logic [AgeW-1:0] slot_age_q;
  logic [CoefW-1:0] word_q;
  target_t request_target;

  assign accept = csr_lms_coef_req_i.req && !busy_q;
  assign request_target = target_of(csr_lms_coef_req_i.index, cfg_i.pair_map);

  // The tap's round cycle, owner word, write word and enable
  place_t place;
  int unsigned lane_index;
  logic [7:0] dfe_order;
  logic [RoundW-1:0] tap_round;
  logic [CoefW-1:0] owner_word;
  logic [CoefW-1:0] port_word;
  logic port_wen;
  logic [CoefW-1:0] written;

  assign dfe_order = 8'(DfeTaps) * 8'(target_q.owner) + target_q.tap - 8'd1;

  always_comb begin
    place = '0;
    lane_index = 0;
    owner_word = '0;
    port_word = '0;
    port_wen = 1'b0;
    written = CoefW'($signed(wdata_q[DfeRegW-1:0]));
    unique case (target_q.kind)
      KindEcho: begin
        place = CancellerPlace[target_q.tap];
        lane_index = 32'(place.port_lane);
        owner_word = ec_lms_coef_i[target_q.owner[PairIdxW-1:0]][lane_index];
        port_word = lms_ec_coef_o[target_q.owner[PairIdxW-1:0]][lane_index];
        port_wen = lms_ec_wen_o[target_q.owner[PairIdxW-1:0]][lane_index];
        written = (32'(target_q.tap) < EcHeadTaps) ? CoefW'($signed(wdata_q[EcHeadRegW-1:0])) :
            CoefW'($signed(wdata_q[EcTailRegW-1:0]));
      end
      KindNext: begin
        place = CancellerPlace[target_q.tap];
        lane_index = 32'(place.port_lane);
        owner_word = nx_lms_coef_i[target_q.owner][lane_index];
        port_word = lms_nx_coef_o[target_q.owner][lane_index];
        port_wen = lms_nx_wen_o[target_q.owner][lane_index];
        written = CoefW'($signed(wdata_q[NextRegW-1:0]));
      end
      KindFfe: begin
        place = FfePlace[target_q.tap[3:0]];
        lane_index = 32'(place.port_lane);
        owner_word = ffe_lms_coef_i[target_q.owner[PairIdxW-1:0]][lane_index];
        port_word = lms_ffe_coef_o[target_q.owner[PairIdxW-1:0]][lane_index];
        port_wen = lms_ffe_wen_o[target_q.owner[PairIdxW-1:0]][lane_index];
        written = CoefW'($signed(wdata_q[FfeRegW-1:0]));
      end
      KindDfe: begin
        place = DfePlace[dfe_order];
        lane_index = 32'(place.port_lane);
        owner_word = slc_lms_coef_i[lane_index];
        port_word = lms_slc_coef_o[lane_index];
        port_wen = lms_slc_wen_o[lane_index];
      end
      default: ;
    endcase
  end

  assign tap_round = place.round;

  // Windows C + 2 and C + 3 of a realignment, and T_d + 1 and T_d + 2 of an
  // alignment move, in which writes of the taps they concern wait a round
  logic [RealignShiftDelay-1:1] realign_q;
  logic [NumPairs-1:0][1:0] move_window_q;
  logic line_held;
  logic [NumPairs-1:0] pair_held;
  logic canceller;
  logic write_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      realign_q <= '0;
      move_window_q <= '0;
    end else if (tb_i.run && tb_i.win_edge) begin
      realign_q <= (realign_q << 1) | (RealignShiftDelay - 1)'(ted_lms_realign_i.valid);
      for (int unsigned p = 0; p < NumPairs; p++) begin
        move_window_q[p] <= !align_lms_move_i.block[p] ? 2'd0 :
            (move_window_q[p] == 2'd3) ? 2'd3 : move_window_q[p] + 2'd1;
      end
    end
  end

  // The block of a move starts in T_d + 1
  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      pair_held[p] = align_lms_move_i.block[p] && move_window_q[p] < 2'd2;
    end
  end

  assign line_held  = |realign_q[RealignShiftDelay-1:RealignShiftDelay-RealignBlockBefore];
  assign canceller  = target_q.kind == KindEcho || target_q.kind == KindNext;
  assign write_held = write_q && (canceller ? line_held : pair_held[target_q.owner[PairIdxW-1:0]]);

  logic [RoundW-1:0] round_pos;
  logic tap_turn;
  logic in_slot;
  logic carried;
  logic carried_q;
  logic mapped;

  assign round_pos = RoundW'(SlotsPerSym * tb_i.phase + tb_i.slot);
  assign mapped = target_q.kind != KindNone && !refused_q;
  assign tap_turn = busy_q && mapped && !seen_q && age_q >= AgeW'(FirstSlot) && tb_i.run &&
      round_pos == tap_round;
  assign in_slot = tap_turn && !write_held;
  assign carried = tap_turn && write_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      write_q <= 1'b0;
      refused_q <= 1'b0;
      wdata_q <= '0;
      target_q <= '0;
      age_q <= '0;
      seen_q <= 1'b0;
      slot_age_q <= '0;
      word_q <= '0;
      carried_q <= 1'b0;
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
        write_q <= csr_lms_coef_req_i.write;
        refused_q <= csr_lms_coef_req_i.write && request_target.kind == KindFfe &&
            (32'(request_target.tap) == FfeMainTap ||
             (32'(request_target.tap) == FfePreTap &&
              request_target.owner == 4'(csr_lms_coef_req_i.ref_pair)));
        wdata_q <= csr_lms_coef_req_i.wdata;
        target_q <= request_target;
        age_q <= AgeW'(1);
        seen_q <= 1'b0;
        carried_q <= 1'b0;
      end else if (busy_q) begin
        if (lms_csr_coef_rsp_o.done) begin
          busy_q <= 1'b0;
        end
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
      if (carried) begin
        carried_q <= 1'b1;
      end
      if (in_slot) begin
        seen_q <= 1'b1;
        slot_age_q <= age_q;
        word_q <= owner_word;
      end
    end
  end

  // Expected response
  logic done;
  logic read_ok;
  logic write_ok;
  logic error_ok;
  logic within_bound;

  logic [31:0] word_extended;

  assign word_extended = 32'($signed(word_q));
  assign done = lms_csr_coef_rsp_o.done;
  assign read_ok = seen_q && age_q == slot_age_q + AgeW'(ReadDone) &&
      !lms_csr_coef_rsp_o.err && lms_csr_coef_rsp_o.rdata == word_extended;
  assign write_ok = seen_q && age_q == slot_age_q + AgeW'(WriteDone) &&
      !lms_csr_coef_rsp_o.err && port_wen && port_word == written;
  assign error_ok = age_q == AgeW'(ErrorDone) && lms_csr_coef_rsp_o.err;
  assign within_bound = age_q <= AgeW'(!write_q ? ReadBound : carried_q ? CarryBound : WriteBound);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!done || busy_q);
      assert (!done || !busy_q || !mapped || write_q || read_ok);
      assert (!done || !busy_q || !mapped || !write_q || write_ok);
      assert (!done || !busy_q || mapped || error_ok);
      assert (!busy_q || within_bound);
    end
  end
`else
  // verilog_format: off
  a_done_with_request :
  assert property (@(posedge clk_i) disable iff (in_reset) done |-> busy_q)
  else $error("coefficient window done without a request");

  a_read_atomic :
  assert property (@(posedge clk_i) disable iff (in_reset)
      done && busy_q && mapped && !write_q |-> read_ok)
  else $error("window read of %p returned %h, owner word %h in slot at age %0d, done at %0d",
              target_q, lms_csr_coef_rsp_o.rdata, word_q, slot_age_q, age_q);

  a_write_owns_slot :
  assert property (@(posedge clk_i) disable iff (in_reset)
      done && busy_q && mapped && write_q |-> write_ok)
  else $error("window write of %p: port %h enable %b, expected %h, slot at age %0d, done at %0d",
              target_q, port_word, port_wen, written, slot_age_q, age_q);

  a_error_response :
  assert property (@(posedge clk_i) disable iff (in_reset)
      done && busy_q && !mapped |-> error_ok)
  else $error("window access to %p should end with PSLVERR at age %0d", target_q, ErrorDone);

  a_completion_bound :
  assert property (@(posedge clk_i) disable iff (in_reset) busy_q |-> within_bound)
  else $error("window access to %p still open at age %0d", target_q, age_q);
  // verilog_format: on
`endif

endmodule
