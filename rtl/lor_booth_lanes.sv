// Three-slot Booth lanes with carry-save accumulation
//
// Every lane multiplies its operands in each cycle and the products are
// registered in carry-save form. The accumulator adds them up over the three
// slots of a window and restarts in slot 1 with the slot-0 products, so the
// whole window sum is held in slot 1 of the next window. Lanes set in
// SkipFirst stay out of the sum in the restart cycle, which lets a caller
// spend their slot-0 product on something else.
//
// The multipliers work at the width of the product and leave their sign bias
// in it, so the registered products read a*b + ProdBias. The accumulator
// takes the bias of every lane off in every cycle, skipped or not, so it
// always holds ProdBias less per skipped lane, and a caller that adds that
// lane's product back gets the exact sum.
module lor_booth_lanes
  import lor_pkg::*;
#(
    parameter int unsigned Lanes = 6,
    parameter int unsigned AW = 14,
    parameter int unsigned BW = 14,
    parameter int unsigned SumW = 32,
    parameter logic [Lanes-1:0] SkipFirst = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic [Lanes-1:0][AW-1:0] a_i,
    input logic [Lanes-1:0][BW-1:0] b_i,
    output logic [Lanes-1:0][SumW-1:0] prod_sum_o,
    output logic [Lanes-1:0][SumW-1:0] prod_carry_o,
    output logic [SumW-1:0] acc_sum_o,
    output logic [SumW-1:0] acc_carry_o
);

  localparam int unsigned Digits = (BW + 1) / 2;
  localparam int unsigned AccRows = 2 * Lanes + 3;

  // Bias of one product, 2^(AW+1) at the weight of every Booth digit of b
  function automatic longint prod_bias();
    longint bias;
    bias = 0;
    for (int unsigned i = 0; i < Digits; i++) begin
      bias += longint'(1) <<< (AW + 1 + 2 * i);
    end
    return bias;
  endfunction

  localparam longint ProdBias = prod_bias();
  localparam longint ProdMax = ProdBias + (longint'(1) <<< (AW + BW - 2));
  localparam int unsigned ProdW = $clog2(ProdMax + 1);
  localparam logic [SumW-1:0] LaneBias = SumW'(-(longint'(Lanes) * ProdBias));
  localparam logic [SumW-1:0] SkipBias = SumW'(-(longint'($countones(SkipFirst)) * ProdBias));

  if (ProdW > SumW) begin : g_width_check
    $error("SumW must hold a biased product");
  end

  // Lane multipliers
  logic [Lanes-1:0][ProdW-1:0] prod_sum;
  logic [Lanes-1:0][ProdW-1:0] prod_carry;
  logic [Lanes-1:0][ProdW-1:0] prod_sum_q;
  logic [Lanes-1:0][ProdW-1:0] prod_carry_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lor_booth_mul #(
        .AW(AW),
        .BW(BW),
        .KeepBias(1'b1),
        .OutW(ProdW)
    ) u_mul (
        .a_i(a_i[l]),
        .b_i(b_i[l]),
        .sum_o(prod_sum[l]),
        .carry_o(prod_carry[l])
    );
  end

  // The reset value is a product of zero with its bias
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        prod_sum_q[l]   <= ProdW'(ProdBias);
        prod_carry_q[l] <= '0;
      end
    end else begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
    end
  end

  // Carry-save accumulation over the three slots
  logic restart;
  logic [AccRows-1:0][SumW-1:0] acc_rows;
  logic [SumW-1:0] acc_sum;
  logic [SumW-1:0] acc_carry;
  logic [SumW-1:0] acc_sum_q;
  logic [SumW-1:0] acc_carry_q;

  assign restart = slot_i == SlotW'(1);

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      acc_rows[2*l]   = (restart && SkipFirst[l]) ? '0 : SumW'(prod_sum_q[l]);
      acc_rows[2*l+1] = (restart && SkipFirst[l]) ? '0 : SumW'(prod_carry_q[l]);
    end
    acc_rows[AccRows-3] = LaneBias;
    acc_rows[AccRows-2] = restart ? '0 : acc_sum_q;
    acc_rows[AccRows-1] = restart ? '0 : acc_carry_q;
  end

  lor_ffe_csa #(
      .Rows (AccRows),
      .Width(SumW)
  ) u_acc (
      .rows_i (acc_rows),
      .sum_o  (acc_sum),
      .carry_o(acc_carry)
  );

  // The reset value carries the offset of the skipped lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sum_q   <= SkipBias;
      acc_carry_q <= '0;
    end else begin
      acc_sum_q   <= acc_sum;
      acc_carry_q <= acc_carry;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_out
    assign prod_sum_o[l]   = SumW'(prod_sum_q[l]);
    assign prod_carry_o[l] = SumW'(prod_carry_q[l]);
  end

  assign acc_sum_o   = acc_sum_q;
  assign acc_carry_o = acc_carry_q;

endmodule
