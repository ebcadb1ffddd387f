// LMS multiply lane
//
// Every cycle the lane takes one tap's coefficient, regressor and error. The
// multiplier forms the error times regressor product in carry-save form in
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

  localparam int unsigned ProdW = ErrW + RegressorW;

  // Product
  logic [ProdW-1:0] prod_sum;
  logic [ProdW-1:0] prod_carry;

  lor_lms_mul #(
      .RecodeW(ErrW),
      .DataW  (RegressorW)
  ) u_mul (
      .recode_i(err_i),
      .data_i(regressor_i),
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

  // The data registers load every cycle, because nothing reads them after a
  // cycle without an update. The window read takes the coefficient too.
  always_ff @(posedge clk_i) begin
    prod_sum_q   <= prod_sum;
    prod_carry_q <= prod_carry;
    coef_q       <= coef_i;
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
