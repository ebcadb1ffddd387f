// Coefficient window of the LMS engine
//
// A request from lor_csr is registered, decoded to the engine lane and round
// cycle of its tap, and then waits for that tap's own update slot. A read
// takes the word the lane registered in that slot, and a write replaces the
// lane's write-back of the slot, so software and the engine never race. A
// write waits one more round when its slot lies next to a line move (canceller
// taps) or an alignment move of its own pair (FFE and DFE taps).
module lor_lms_window
  import lor_pkg::*;
  import lor_lms_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic run_i,
    input logic [RoundW-1:0] round_pos_i,
    input logic hold_line_i,
    input logic [NumPairs-1:0] hold_pair_i,
    // Only the pair map is used
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  coef_req_t csr_lms_coef_req_i,
    output coef_rsp_t lms_csr_coef_rsp_o,

    // Lane side
    output logic [LmsLanes-1:0] lane_select_o,
    input logic [LmsLanes-1:0][CoefW-1:0] lane_coef_s1_i,
    output logic write_s1_o,
    output logic [CoefW-1:0] write_coef_o
);

  localparam int unsigned LaneW = $clog2(LmsLanes);
  localparam int unsigned DfeLanesPerPair = DfeTaps / TapsPerLmsLane;
  localparam int unsigned NextBlockW = 6;
  localparam int unsigned DfeBlockW = 5;

  // Word index bases of the blocks
  localparam logic [CoefIndexW-1:0] NextBase = CoefIndexW'(13'h400);
  localparam logic [CoefIndexW-1:0] FfeBase = CoefIndexW'(13'h800);
  localparam logic [CoefIndexW-1:0] DfeBase = CoefIndexW'(13'h840);
  localparam logic [CoefIndexW-1:0] DfeEnd = CoefIndexW'(13'h8c0);

  // Place of a canceller or DFE tap: lane offset j / 12, round cycle j mod 12
  typedef struct packed {
    logic [4:0] lane;
    logic [RoundW-1:0] round;
  } place_t;

  typedef place_t [255:0] place_table_t;
  typedef place_t [FfeTaps-1:0] ffe_table_t;

  function automatic place_table_t place_table();
    place_table_t table_out;
    for (int unsigned j = 0; j < 256; j++) begin
      table_out[j].lane  = 5'(j / TapsPerLmsLane);
      table_out[j].round = RoundW'(j % TapsPerLmsLane);
    end
    return table_out;
  endfunction

  // FFE tap k of class c sits at list position E_c + k - first tap of c
  function automatic ffe_table_t ffe_table();
    ffe_table_t table_out;
    for (int unsigned k = 0; k < FfeTaps; k++) begin
      int unsigned cls = (k < FfeClass0Taps) ? 0 : (k < FfeClass0Taps + FfeClass1Taps) ? 1 : 2;
      int unsigned first = (cls == 0) ? 0 : (cls == 1) ? FfeClass0Taps : FfeClass0Taps + FfeClass1Taps;
      int unsigned pos = ec_class_size(cls) + k - first;
      table_out[k].lane  = 5'(pos / SymsPerRound);
      table_out[k].round = RoundW'(SlotsPerSym * (pos % SymsPerRound) + cls);
    end
    return table_out;
  endfunction

  localparam place_table_t Place = place_table();
  localparam ffe_table_t FfePlace = ffe_table();

  function automatic logic [CoefW-1:0] sign_extend(logic [31:0] word, int unsigned width);
    logic [CoefW-1:0] mask = {CoefW{1'b1}} << width;
    return word[width-1] ? (word[CoefW-1:0] | mask) : (word[CoefW-1:0] & ~mask);
  endfunction

  // Request capture
  logic busy_q;
  logic raw_valid_q;
  // The request bit is not needed once registered
  /* verilator lint_off UNUSEDSIGNAL */
  coef_req_t raw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PairIdxW-1:0] ref_pair_q;
  logic [NumPairs-1:0][PairIdxW-1:0] pair_map_q;
  logic accept;
  logic done_q;

  assign accept = csr_lms_coef_req_i.req & ~busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= accept;
      if (accept) begin
        busy_q <= 1'b1;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= '0;
      ref_pair_q <= '0;
      pair_map_q <= '0;
    end else if (accept) begin
      raw_q <= csr_lms_coef_req_i;
      ref_pair_q <= csr_lms_coef_req_i.ref_pair;
      pair_map_q <= cfg_i.pair_map;
    end
  end

  // Block decode
  logic [CoefIndexW-1:0] index;
  // Only the lane and tap bits of the offset are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CoefIndexW-1:0] dfe_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PairIdxW-1:0] echo_pair;
  logic [PairIdxW-1:0] ffe_pair;
  logic [PairIdxW-1:0] dfe_pair;
  logic [3:0] canceller;
  logic [7:0] echo_tap;
  logic [NextBlockW-1:0] next_tap;
  logic [3:0] ffe_tap;
  logic [DfeBlockW-1:0] dfe_tap;
  logic [LaneW-1:0] decode_lane;
  logic [RoundW-1:0] decode_round;
  logic [CoefW-1:0] decode_coef;
  logic decode_canceller;
  logic [PairIdxW-1:0] decode_pair;
  logic decode_err;

  assign index = raw_q.index;
  assign dfe_offset = index - DfeBase;
  assign echo_pair = index[8+:PairIdxW];
  assign ffe_pair = index[4+:PairIdxW];
  assign canceller = index[NextBlockW+:4];
  assign echo_tap = index[7:0];
  assign next_tap = index[NextBlockW-1:0];
  assign ffe_tap = index[3:0];
  assign dfe_tap = dfe_offset[DfeBlockW-1:0];
  assign dfe_pair = pair_map_q[dfe_offset[DfeBlockW+:PairIdxW]];

  always_comb begin
    decode_lane = '0;
    decode_round = '0;
    decode_coef = '0;
    decode_canceller = 1'b1;
    decode_pair = '0;
    decode_err = 1'b1;
    if (index < NextBase) begin
      decode_err = 32'(echo_tap) >= EcTaps;
      decode_lane = LaneW'(LmsLanesPerPair * echo_pair + Place[echo_tap].lane);
      decode_round = Place[echo_tap].round;
      decode_coef = (32'(echo_tap) < EcHeadTaps) ? sign_extend(raw_q.wdata, EcHeadRegW) :
          sign_extend(raw_q.wdata, EcTailRegW);
    end else if (index < FfeBase) begin
      decode_err   = 32'(canceller) >= NumNext || 32'(next_tap) >= NextTaps;
      decode_lane  = LaneW'(PairLmsLanes + LmsLanesPerNext * canceller + Place[next_tap].lane);
      decode_round = Place[next_tap].round;
      decode_coef  = sign_extend(raw_q.wdata, NextRegW);
    end else if (index < DfeBase) begin
      decode_err = raw_q.write &&
          (32'(ffe_tap) == FfeMainTap || (32'(ffe_tap) == FfePreTap && ffe_pair == ref_pair_q));
      decode_lane = LaneW'(LmsLanesPerPair * ffe_pair + FfePlace[ffe_tap].lane);
      decode_round = FfePlace[ffe_tap].round;
      decode_coef = sign_extend(raw_q.wdata, FfeRegW);
      decode_canceller = 1'b0;
      decode_pair = ffe_pair;
    end else if (index < DfeEnd) begin
      decode_err = 32'(dfe_tap) >= DfeTaps;
      decode_lane = LaneW'(LmsMulLanes + DfeLanesPerPair * dfe_pair + Place[dfe_tap].lane);
      decode_round = Place[dfe_tap].round;
      decode_coef = sign_extend(raw_q.wdata, DfeRegW);
      decode_canceller = 1'b0;
      decode_pair = dfe_pair;
    end
  end

  // Decoded request
  logic decoded_q;
  logic write_q;
  logic [LaneW-1:0] lane_q;
  logic [RoundW-1:0] round_q;
  logic [CoefW-1:0] write_coef_q;
  logic canceller_q;
  logic [PairIdxW-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else begin
      decoded_q <= raw_valid_q & ~decode_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      lane_q <= '0;
      round_q <= '0;
      write_coef_q <= '0;
      canceller_q <= 1'b0;
      pair_q <= '0;
    end else if (raw_valid_q) begin
      write_q <= raw_q.write;
      lane_q <= decode_lane;
      round_q <= decode_round;
      write_coef_q <= decode_coef;
      canceller_q <= decode_canceller;
      pair_q <= decode_pair;
    end
  end

  // Lane select and wait for the slot
  logic [LmsLanes-1:0] lane_select_q;
  logic pending_q;
  logic hold;
  logic match;

  assign hold  = write_q & (canceller_q ? hold_line_i : hold_pair_i[pair_q]);
  assign match = pending_q & run_i & (round_pos_i == round_q) & ~hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_select_q <= '0;
    end else if (decoded_q) begin
      for (int unsigned lane = 0; lane < LmsLanes; lane++) begin
        lane_select_q[lane] <= lane_q == LaneW'(lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (decoded_q) begin
      pending_q <= 1'b1;
    end else if (match) begin
      pending_q <= 1'b0;
    end
  end

  // Read and write pipelines
  logic read_s1_q;
  logic write_s1_q;
  logic write_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q  <= 1'b0;
      write_s1_q <= 1'b0;
      write_s2_q <= 1'b0;
    end else begin
      read_s1_q  <= match & ~write_q;
      write_s1_q <= match & write_q;
      write_s2_q <= write_s1_q;
    end
  end

  assign lane_select_o = lane_select_q;
  assign write_s1_o = write_s1_q;
  assign write_coef_o = write_coef_q;

  // Read word from the selected lane
  logic [CoefW-1:0] read_coef;

  always_comb begin
    read_coef = '0;
    for (int unsigned lane = 0; lane < LmsLanes; lane++) begin
      read_coef |= lane_coef_s1_i[lane] & {CoefW{lane_select_q[lane]}};
    end
  end

  // Response
  logic err_q;
  logic [31:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      done_q <= (raw_valid_q & decode_err) | read_s1_q | write_s2_q;
      err_q  <= raw_valid_q & decode_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (read_s1_q) begin
      rdata_q <= 32'($signed(read_coef));
    end
  end

  assign lms_csr_coef_rsp_o.done  = done_q;
  assign lms_csr_coef_rsp_o.err   = err_q;
  assign lms_csr_coef_rsp_o.rdata = rdata_q;

endmodule
