// LMS update tail: rounding, leak and saturation of one lane
//
// In stage 2 we merge the carry-save product with the rounding bias in one
// carry-propagate add and shift by mu, while a parallel add takes the leak off
// the coefficient. Stage 3 adds the two and saturates to the register width of
// the tap's group, and its register is the write word.
module lor_lms_update
  import lor_pkg::*;
#(
    parameter int unsigned ProdW = 25
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 results
    input logic update_i,
    input logic [ProdW-1:0] sum_i,
    input logic [ProdW-1:0] carry_i,
    input logic [CoefW-1:0] coef_i,

    // Controls of the operation in stage 2
    input logic negate_i,
    input logic [MuW-1:0] mu_i,
    input logic [LeakW-1:0] leak_i,

    // Group of the operation in stage 3
    input coef_group_e group_i,

    output logic [CoefW-1:0] coef_o,
    output logic wen_o
);

  // The product never exceeds 2^(ProdW-3) in magnitude, so every mu from
  // ProdW-1 up rounds it to 0. We clamp mu there to keep the add ProdW bits wide.
  localparam int unsigned MuMax = ProdW - 1;
  localparam int unsigned SumW = CoefW + 1;

  // Rounding bias
  logic [  MuW-1:0] shift;
  logic [ProdW-1:0] bias;

  always_comb begin
    shift = (mu_i > MuW'(MuMax)) ? MuW'(MuMax) : mu_i;
    if (shift == '0) begin
      bias = ProdW'(negate_i);
    end else begin
      bias = ProdW'(1) << (shift - 1'b1);
    end
  end

  // Rounded product
  // For the FFE we need -rnd(v, mu), which is (~sum + ~carry + bias + 1) >>> mu.
  // The extra 1 rides in as the carry-in and, for mu = 0, as the bias.
  logic [ProdW-1:0] sum_term;
  logic [ProdW-1:0] carry_term;
  logic [ProdW-1:0] csa_sum;
  logic [ProdW-1:0] csa_carry;
  // Bit 0 only carries the carry-in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdW:0] rounded_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ProdW-1:0] rounded;

  always_comb begin
    sum_term = negate_i ? ~sum_i : sum_i;
    carry_term = negate_i ? ~carry_i : carry_i;
    csa_sum = sum_term ^ carry_term ^ bias;
    csa_carry = ((sum_term & carry_term) | (sum_term & bias) | (carry_term & bias)) << 1;
    rounded_full = {csa_sum, 1'b1} + {csa_carry, negate_i};
    rounded = $signed(rounded_full[ProdW:1]) >>> shift;
  end

  // Leak toward zero
  // tz(c, leak) is floor(c / 2^leak) plus one for an inexact negative c, so
  // c - tz(c, leak) is c + ~floor + (1 - inexact) in one add.
  logic signed [CoefW-1:0] coef_floor;
  logic [CoefW-1:0] low_mask;
  logic inexact;
  logic leak_on;
  logic [CoefW-1:0] leak_term;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CoefW:0] kept_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    leak_on = leak_i != '0;
    coef_floor = $signed(coef_i) >>> leak_i;
    low_mask = ~({CoefW{1'b1}} << leak_i);
    inexact = coef_i[CoefW-1] & (|(coef_i & low_mask));
    leak_term = leak_on ? ~coef_floor : '0;
    kept_full = {coef_i, 1'b1} + {leak_term, leak_on & ~inexact};
  end

  // Stage 2 registers
  logic update_q;
  logic signed [ProdW-1:0] rounded_q;
  logic signed [CoefW-1:0] kept_q;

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
      rounded_q <= '0;
      kept_q <= '0;
    end else if (update_i) begin
      rounded_q <= rounded;
      kept_q <= kept_full[CoefW:1];
    end
  end

  // New register value
  logic signed [SumW-1:0] next_full;
  logic [CoefW-1:0] next_sat;

  function automatic logic fits_width(logic [SumW-1:0] value, int unsigned width);
    logic all_ones = 1'b1;
    logic all_zeros = 1'b1;
    for (int unsigned b = width - 1; b < SumW; b++) begin
      all_ones &= value[b];
      all_zeros &= ~value[b];
    end
    return all_ones | all_zeros;
  endfunction

  function automatic logic [CoefW-1:0] clamp(logic [SumW-1:0] value, int unsigned width);
    if (fits_width(value, width)) begin
      return value[CoefW-1:0];
    end
    return value[SumW-1] ? CoefW'(smin(width)) : CoefW'(smax(width));
  endfunction

  always_comb begin
    next_full = SumW'(kept_q) + SumW'(rounded_q);
    unique case (group_i)
      GrpEcHead: next_sat = clamp(next_full, EcHeadRegW);
      GrpEcTail: next_sat = clamp(next_full, EcTailRegW);
      GrpNext: next_sat = clamp(next_full, NextRegW);
      GrpFfe: next_sat = clamp(next_full, FfeRegW);
      default: next_sat = clamp(next_full, DfeRegW);
    endcase
  end

  // Stage 3 registers
  logic wen_q;
  logic [CoefW-1:0] coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wen_q <= 1'b0;
    end else begin
      wen_q <= update_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (update_q) begin
      coef_q <= next_sat;
    end
  end

  assign coef_o = coef_q;
  assign wen_o  = wen_q;

endmodule
