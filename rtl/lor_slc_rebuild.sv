// Channel-input symbol rebuild sum for one pair
//
// Eight Booth lanes form the 24 products b_k x(n-k) over the three slots of a
// window. Slot 0 of the window that slices index n spends lane 0 on
// b_1 x(n-1), and the other 23 products of the window build the tap 2 to 24
// sum of index n + 1 a symbol ahead, so closing the loop costs only one
// compressor and one carry-propagate add in slot 1.
module lor_slc_rebuild
  import lor_pkg::*;
#(
    parameter int unsigned SumW = 32
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [            SlotW-1:0]            tb_slot_i,
    input  logic [          DfeTaps-1:0][ DfeW-1:0] dfe_slc_tap_i,
    input  logic [          DfeTaps-2:0][SoftW-1:0] slc_rebuild_x_hist_i,
    output logic [SumW-RebuildShift-1:0]            slc_rebuild_sum_o
);

  localparam int unsigned Lanes = DfeTaps / SlotsPerSym;
  localparam int unsigned CloseRows = 5;

  // Lane operands, tap k = Lanes * slot + lane + 1
  logic [Lanes-1:0][ DfeW-1:0] lane_tap;
  logic [Lanes-1:0][SoftW-1:0] lane_x;

  always_comb begin
    int unsigned base;
    unique case (tb_slot_i)
      2'd0: base = 0;
      2'd1: base = Lanes;
      default: base = 2 * Lanes;
    endcase
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_tap[l] = dfe_slc_tap_i[base+l];
      // Tap 1 takes x(n-1) for the index being sliced, every other tap takes
      // the sample one symbol later for the next index
      lane_x[l]   = (base + l == 0) ? slc_rebuild_x_hist_i[0] : slc_rebuild_x_hist_i[base+l-1];
    end
  end

  // Lanes and look-ahead sum of taps 2 to 24
  // Only the products of lane 0 are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0][SumW-1:0] prod_sum_q;
  logic [Lanes-1:0][SumW-1:0] prod_carry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumW-1:0] acc_sum_q;
  logic [SumW-1:0] acc_carry_q;
  logic first_slot;

  // Lane 0 spends its slot-0 product on tap 1, which closes the loop below
  lor_booth_lanes #(
      .Lanes(Lanes),
      .AW(SoftW),
      .BW(DfeW),
      .SumW(SumW),
      .SkipFirst(Lanes'(1))
  ) u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(tb_slot_i),
      .a_i(lane_x),
      .b_i(lane_tap),
      .prod_sum_o(prod_sum_q),
      .prod_carry_o(prod_carry_q),
      .acc_sum_o(acc_sum_q),
      .acc_carry_o(acc_carry_q)
  );

  assign first_slot = tb_slot_i == SlotW'(1);

  // Close with tap 1 and the rounding half, keep rnd(R, 11)
  logic [CloseRows-1:0][SumW-1:0] close_rows;
  logic [SumW-1:0] close_sum;
  logic [SumW-1:0] close_carry;
  // The rounding drops the low bits of the resolved sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] close_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumW-RebuildShift-1:0] sum_q;

  assign close_rows = {
    SumW'(1) << (RebuildShift - 1), prod_carry_q[0], prod_sum_q[0], acc_carry_q, acc_sum_q
  };

  lor_ffe_csa #(
      .Rows (CloseRows),
      .Width(SumW)
  ) u_close (
      .rows_i (close_rows),
      .sum_o  (close_sum),
      .carry_o(close_carry)
  );

  assign close_total = close_sum + close_carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (first_slot) begin
      sum_q <= close_total[SumW-1:RebuildShift];
    end
  end

  assign slc_rebuild_sum_o = sum_q;

endmodule
