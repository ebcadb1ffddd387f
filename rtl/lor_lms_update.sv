// LMS update tail: rounding, leak and saturation of one lane
//
// In stage 2 we resolve the product, shift it by mu and fold it with the
// coefficient and its leak into a carry-save pair. Stage 3 adds the pair with
// the rounding bit as carry-in and saturates to the register width of the
// tap's group, and its register is the write word.
module lor_lms_update
  import lor_pkg::*;
#(
    parameter int unsigned ProdW = 27
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 results, the pair adds to the exact product
    input logic update_i,
    input logic [ProdW-1:0] sum_i,
    input logic [ProdW-1:0] carry_i,
    input logic [CoefW-1:0] coef_i,

    // Controls of the operation in stage 2
    input logic negate_i,
    input logic [MuW-1:0] mu_i,
    input logic [LeakW-1:0] leak_i,

    // Write-back overrides, aligned with the stage 2 registers
    input logic write_i,
    input logic [CoefW-1:0] write_coef_i,
    input logic clear_i,

    // Group of the operation in stage 3
    input coef_group_e group_i,

    output logic [CoefW-1:0] coef_o,
    output logic wen_o
);

  localparam int unsigned SumW = CoefW + 1;

  // Resolved product
  // rs(v, mu) is floor(v / 2^mu) plus a round bit, which is bit mu-1 of v
  // except on an exact negative half, where it is 0. One shift of v with a
  // zero below it gives the floor above and bit mu-1 at the bottom, and every
  // mu from ProdW up leaves only copies of the sign. The round bit rides into
  // the stage 3 add as its carry-in, so no bias add sits in front of the
  // shift. For the FFE, -rs(v, mu) is ~floor(v / 2^mu) plus the inverted bit.
  logic signed [ProdW-1:0] product;
  logic signed [ProdW:0] product_shifted;
  logic [ProdW-1:0] step;
  logic step_round;
  logic step_carry;

  assign product = sum_i + carry_i;

  // Bits below mu-1
  // We take them from the resolved product. Testing the stage 1 sum and carry
  // words instead adds load on registers that synthesis shares between the
  // lanes of one error pair, which cost more slack than this OR after the add.
  logic [ProdW-1:0] round_mask;
  logic sticky;

  always_comb begin
    round_mask = ProdW'(~({(ProdW + 1) {1'b1}} << mu_i) >> 1);
    sticky = |(product & round_mask);
  end

  always_comb begin
    product_shifted = $signed({product, 1'b0}) >>> mu_i;
    step = negate_i ? ~product_shifted[ProdW:1] : product_shifted[ProdW:1];
    step_round = product_shifted[0] & (~product[ProdW-1] | sticky);
    step_carry = negate_i ^ step_round;
  end

  // Leak toward zero
  // tz(c, leak) is floor(c / 2^leak) plus one for an inexact negative c, so
  // c - tz(c, leak) is c + ~floor + (1 - inexact).
  logic signed [CoefW-1:0] coef_floor;
  logic [CoefW-1:0] low_mask;
  logic inexact;
  logic leak_on;
  logic [CoefW-1:0] leak_term;
  logic leak_carry;

  always_comb begin
    leak_on = leak_i != '0;
    coef_floor = $signed(coef_i) >>> leak_i;
    low_mask = ~({CoefW{1'b1}} << leak_i);
    inexact = coef_i[CoefW-1] & (|(coef_i & low_mask));
    leak_term = leak_on ? ~coef_floor : '0;
    leak_carry = leak_on & ~inexact;
  end

  // Three-term compression
  // The coefficient, the leak term and the step meet in one row of full
  // adders, so stage 3 pays for a single add. The leak carry fills the free
  // bottom bit of the carry word.
  logic [SumW-1:0] coef_ext;
  logic [SumW-1:0] leak_ext;
  logic [SumW-1:0] step_ext;
  logic [SumW-1:0] partial_sum;
  logic [SumW-1:0] partial_carry;

  always_comb begin
    coef_ext = SumW'($signed(coef_i));
    leak_ext = SumW'($signed(leak_term));
    // The step fits SumW bits because the product stays within 2^(ProdW-2)
    step_ext = SumW'($signed(step));
    partial_sum = coef_ext ^ leak_ext ^ step_ext;
    partial_carry = {
      (coef_ext[SumW-2:0] & leak_ext[SumW-2:0]) | (coef_ext[SumW-2:0] & step_ext[SumW-2:0]) |
          (leak_ext[SumW-2:0] & step_ext[SumW-2:0]),
      leak_carry
    };
  end

  // Stage 2 registers
  logic update_q;
  logic [SumW-1:0] partial_sum_q;
  logic [SumW-1:0] partial_carry_q;
  logic step_carry_q;

  // Kept per lane, because a merged flag would drive many lanes unbuffered
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= update_i;
    end
  end

  // Like the stage 1 data, the pair loads every cycle
  always_ff @(posedge clk_i) begin
    partial_sum_q <= partial_sum;
    partial_carry_q <= partial_carry;
    step_carry_q <= step_carry;
  end

  // New register value
  logic signed [SumW-1:0] next_full;
  logic [CoefW-1:0] next_sat;

  assign next_full = partial_sum_q + partial_carry_q + SumW'(step_carry_q);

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
      wen_q <= update_q | write_i | clear_i;
    end
  end

  // A window write beats the restart clear, which beats the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (update_q || write_i || clear_i) begin
      if (write_i) begin
        coef_q <= write_coef_i;
      end else if (clear_i) begin
        coef_q <= '0;
      end else begin
        coef_q <= next_sat;
      end
    end
  end

  assign coef_o = coef_q;
  assign wen_o  = wen_q;

endmodule
