// LMS multiply lane
//
// Every cycle the lane takes one tap's coefficient, regressor and error. The
// Booth array forms the error times regressor product in carry-save form in
// the read cycle, and lor_lms_update rounds, leaks and saturates it over the
// next two, so the write word is ready exactly three cycles after the read.
module lor_lms_lane
  import lor_pkg::*;
  import lor_lms_slot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read cycle
    input logic [ErrW-1:0] err_i,
    input logic [RegressorW-1:0] regressor_i,
    input logic [CoefW-1:0] coef_i,
    input logic update_i,
    input logic capture_i,
    output logic [CoefW-1:0] coef_s1_o,

    // Controls of the operation in stage 2
    input logic negate_i,
    input logic [MuW-1:0] mu_i,
    input logic [LeakW-1:0] leak_i,
    input logic write_i,
    input logic [CoefW-1:0] write_coef_i,
    input logic clear_i,

    // Group of the operation in stage 3
    input coef_group_e group_i,

    output logic [CoefW-1:0] coef_o,
    output logic wen_o
);

  // One guard bit on the error keeps the carry-save pair exact modulo 2^ProdW,
  // which the rounding add needs because the biased product spans 25 bits.
  localparam int unsigned MulAW = ErrW + 1;
  localparam int unsigned ProdW = MulAW + RegressorW;

  // Product
  logic [ProdW-1:0] prod_sum;
  logic [ProdW-1:0] prod_carry;

  lor_booth_mul #(
      .AW(MulAW),
      .BW(RegressorW)
  ) u_mul (
      .a_i({err_i[ErrW-1], err_i}),
      .b_i(regressor_i),
      .sum_o(prod_sum),
      .carry_o(prod_carry)
  );

  // Stage 1 registers
  logic update_q;
  logic [ProdW-1:0] prod_sum_q;
  logic [ProdW-1:0] prod_carry_q;
  logic [CoefW-1:0] coef_q;

  // Kept per lane, because a merged flag would drive many lanes unbuffered
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= update_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_sum_q   <= '0;
      prod_carry_q <= '0;
    end else if (update_i) begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
    end
  end

  // The window read takes this register too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (update_i || capture_i) begin
      coef_q <= coef_i;
    end
  end

  assign coef_s1_o = coef_q;

  // Round, leak and saturate
  lor_lms_update #(
      .ProdW(ProdW)
  ) u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .update_i(update_q),
      .sum_i(prod_sum_q),
      .carry_i(prod_carry_q),
      .coef_i(coef_q),
      .negate_i(negate_i),
      .mu_i(mu_i),
      .leak_i(leak_i),
      .write_i(write_i),
      .write_coef_i(write_coef_i),
      .clear_i(clear_i),
      .group_i(group_i),
      .coef_o(coef_o),
      .wen_o(wen_o)
  );

endmodule
