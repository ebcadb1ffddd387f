// Three-slot Booth lanes with carry-save accumulation
//
// Every lane multiplies its operands in each cycle and the products are
// registered in carry-save form. The accumulator adds them up over the three
// slots of a window and restarts in slot 1 with the slot-0 products, so the
// whole window sum is held in slot 1 of the next window. Lanes set in
// SkipFirst stay out of the sum in the restart cycle, which lets a caller
// spend their slot-0 product on something else.
module lor_booth_lanes
  import lor_pkg::*;
#(
    parameter int unsigned Lanes = 6,
    parameter int unsigned AW = 18,
    parameter int unsigned BW = 10,
    parameter logic [Lanes-1:0] SkipFirst = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic [Lanes-1:0][AW-1:0] a_i,
    input logic [Lanes-1:0][BW-1:0] b_i,
    output logic [Lanes-1:0][AW+BW-1:0] prod_sum_o,
    output logic [Lanes-1:0][AW+BW-1:0] prod_carry_o,
    output logic [AW+BW-1:0] acc_sum_o,
    output logic [AW+BW-1:0] acc_carry_o
);

  localparam int unsigned Width = AW + BW;
  localparam int unsigned AccRows = 2 * Lanes + 2;

  // Lane multipliers
  logic [Lanes-1:0][Width-1:0] prod_sum;
  logic [Lanes-1:0][Width-1:0] prod_carry;
  logic [Lanes-1:0][Width-1:0] prod_sum_q;
  logic [Lanes-1:0][Width-1:0] prod_carry_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    lor_booth_mul #(
        .AW(AW),
        .BW(BW)
    ) u_mul (
        .a_i(a_i[l]),
        .b_i(b_i[l]),
        .sum_o(prod_sum[l]),
        .carry_o(prod_carry[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_sum_q   <= '0;
      prod_carry_q <= '0;
    end else begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
    end
  end

  // Carry-save accumulation over the three slots
  logic restart;
  logic [AccRows-1:0][Width-1:0] acc_rows;
  logic [Width-1:0] acc_sum;
  logic [Width-1:0] acc_carry;
  logic [Width-1:0] acc_sum_q;
  logic [Width-1:0] acc_carry_q;

  assign restart = slot_i == SlotW'(1);

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      acc_rows[2*l]   = (restart && SkipFirst[l]) ? '0 : prod_sum_q[l];
      acc_rows[2*l+1] = (restart && SkipFirst[l]) ? '0 : prod_carry_q[l];
    end
    acc_rows[AccRows-2] = restart ? '0 : acc_sum_q;
    acc_rows[AccRows-1] = restart ? '0 : acc_carry_q;
  end

  lor_ffe_csa #(
      .Rows (AccRows),
      .Width(Width)
  ) u_acc (
      .rows_i (acc_rows),
      .sum_o  (acc_sum),
      .carry_o(acc_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sum_q   <= '0;
      acc_carry_q <= '0;
    end else begin
      acc_sum_q   <= acc_sum;
      acc_carry_q <= acc_carry;
    end
  end

  assign prod_sum_o   = prod_sum_q;
  assign prod_carry_o = prod_carry_q;
  assign acc_sum_o    = acc_sum_q;
  assign acc_carry_o  = acc_carry_q;

endmodule
