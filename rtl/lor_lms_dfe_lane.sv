// LMS add-only lane for the DFE taps
module lor_lms_dfe_lane
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read cycle, sign is the decision bit (1 for -1)
    input logic [ErrW-1:0] err_i,
    input logic sign_i,
    input logic [CoefW-1:0] coef_i,
    input logic update_i,
    output logic [CoefW-1:0] coef_s1_o,

    // Controls of the operation in stage 2
    input logic [MuW-1:0] mu_i,
    input logic [LeakW-1:0] leak_i,
    input logic write_i,
    input logic [CoefW-1:0] write_coef_i,
    input logic clear_i,

    output logic [CoefW-1:0] coef_o,
    output logic wen_o
);

  // The regressor is 4 a, because the taps carry two fraction bits. One bit
  // over the scaled error holds -(-8192).
  localparam int unsigned ProdW = ErrW + DfeFracW + 1;

  // Error times regressor
  logic signed [ProdW-1:0] err_ext;
  logic [ProdW-1:0] term;

  assign err_ext = ProdW'($signed(err_i)) <<< DfeFracW;
  assign term = sign_i ? -err_ext : err_ext;

  // Stage 1 registers
  logic update_q;
  logic [ProdW-1:0] term_q;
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
    term_q <= term;
    coef_q <= coef_i;
  end

  assign coef_s1_o = coef_q;

  // Round, leak and saturate
  lor_lms_update #(
      .ProdW(ProdW)
  ) u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .update_i(update_q),
      .sum_i(term_q),
      .carry_i('0),
      .coef_i(coef_q),
      .negate_i(1'b0),
      .mu_i(mu_i),
      .leak_i(leak_i),
      .write_i(write_i),
      .write_coef_i(write_coef_i),
      .clear_i(clear_i),
      .group_i(GrpDfe),
      .coef_o(coef_o),
      .wen_o(wen_o)
  );

endmodule
