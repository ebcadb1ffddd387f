// Summing junction and digital gain of one pair
//
// The ADC word is delayed four windows to meet its canceller estimates. In the
// estimate window we compress the word, the five subtrahends and the rounding
// constant in slot 0 and resolve r4 in slot 1. In the next window the Booth
// multiplier applies the gain in slot 0, and slots 1 and 2 finish the rounding
// add in two halves before the saturation.
module lor_rxf_junction
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic win_edge_i,
    input logic [AdcW-1:0] adc_s0_i,
    input logic [EstW-1:0] ec_s4_i,
    input logic [NumPairs-2:0][EstW-1:0] nx_s4_i,
    input logic [EstW-1:0] blw_s4_i,
    input logic [JuncGainW-1:0] gain_s5_i,
    output logic [FfeInW-1:0] ffe_x_s6_o
);

  localparam int unsigned NumTerms = NumPairs + 1;
  localparam int unsigned NumRows = NumTerms + 1;
  localparam int unsigned ProdW = ResidQW + JuncGainW + 1;
  localparam int unsigned ProdHighW = ProdW - GainShift;
  // Five inverted subtrahends need +5, and rnd(r, 11) adds 2^10
  localparam logic [ResidW-1:0] RoundConst = ResidW'(NumTerms + (1 << (ResidDropW - 1)));

  // ADC word delay
  logic [LatEst:1][AdcW-1:0] adc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
    end else if (win_edge_i) begin
      adc_q[1] <= adc_s0_i;
      for (int k = 2; k <= LatEst; k++) begin
        adc_q[k] <= adc_q[k-1];
      end
    end
  end

  // Subtraction rows
  logic [NumRows-1:0][ResidW-1:0] rows;

  always_comb begin
    logic [NumTerms-1:0][EstW-1:0] terms;

    terms[0] = ec_s4_i;
    for (int i = 0; i < NumPairs - 1; i++) begin
      terms[i+1] = nx_s4_i[i];
    end
    terms[NumTerms-1] = blw_s4_i;

    // The constant fits below the shifted ADC word, so it shares its row
    rows[0] = {{(ResidW - AdcW - EstFracW) {adc_q[LatEst][AdcW-1]}}, adc_q[LatEst], EstFracW'(0)}
        | RoundConst;
    for (int i = 0; i < NumTerms; i++) begin
      rows[i+1] = ~{{(ResidW - EstW) {terms[i][EstW-1]}}, terms[i]};
    end
  end

  // Compressor chain, slot 0
  logic [ResidW-1:0] csa_sum;
  logic [ResidW-1:0] csa_carry;
  logic [ResidW-1:0] csa_sum_q;
  logic [ResidW-1:0] csa_carry_q;

  always_comb begin
    logic [ResidW-1:0] next_sum;
    logic [ResidW-1:0] next_carry;

    csa_sum   = rows[0];
    csa_carry = rows[1];
    for (int r = 2; r < NumRows; r++) begin
      next_sum = csa_sum ^ csa_carry ^ rows[r];
      next_carry = ((csa_sum & csa_carry) | (csa_sum & rows[r]) | (csa_carry & rows[r])) << 1;
      csa_sum = next_sum;
      csa_carry = next_carry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csa_sum_q   <= '0;
      csa_carry_q <= '0;
    end else if (slot_i == SlotW'(0)) begin
      csa_sum_q   <= csa_sum;
      csa_carry_q <= csa_carry;
    end
  end

  // Residual add and rounding drop, slot 1
  // The low bits only carry into the kept part
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ResidW-1:0] resid_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ResidQW-1:0] resid_q;

  assign resid_round = csa_sum_q + csa_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resid_q <= '0;
    end else if (slot_i == SlotW'(1)) begin
      resid_q <= resid_round[ResidW-1:ResidDropW];
    end
  end

  // Gain multiply, slot 0 of the next window. The residual is the Booth
  // operand because it is the shorter one.
  logic [ProdW-1:0] prod_sum;
  logic [ProdW-1:0] prod_carry;
  logic [ProdW-1:0] prod_sum_q;
  logic [ProdW-1:0] prod_carry_q;

  lor_booth_mul #(
      .AW(JuncGainW + 1),
      .BW(ResidQW)
  ) u_gain_mul (
      .a_i({1'b0, gain_s5_i}),
      .b_i(resid_q),
      .sum_o(prod_sum),
      .carry_o(prod_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_sum_q   <= '0;
      prod_carry_q <= '0;
    end else if (slot_i == SlotW'(0)) begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
    end
  end

  // Low half of the rounding add, slot 1
  logic [GainShift:0] low_round;
  logic low_carry_q;

  assign low_round = {1'b0, prod_sum_q[GainShift-1:0]} + {1'b0, prod_carry_q[GainShift-1:0]}
      + (GainShift + 1)'(1 << (GainShift - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_carry_q <= 1'b0;
    end else if (slot_i == SlotW'(1)) begin
      low_carry_q <= low_round[GainShift];
    end
  end

  // High half and saturation, slot 2
  logic signed [ProdHighW-1:0] scaled;
  logic [FfeInW-1:0] ffe_x;
  logic [FfeInW-1:0] ffe_x_s6_q;

  assign scaled = prod_sum_q[ProdW-1:GainShift] + prod_carry_q[ProdW-1:GainShift]
      + ProdHighW'(low_carry_q);

  always_comb begin
    if (scaled > ProdHighW'(smax(FfeInW))) begin
      ffe_x = FfeInW'(smax(FfeInW));
    end else if (scaled < ProdHighW'(smin(FfeInW))) begin
      ffe_x = FfeInW'(smin(FfeInW));
    end else begin
      ffe_x = FfeInW'(scaled);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_x_s6_q <= '0;
    end else if (win_edge_i) begin
      ffe_x_s6_q <= ffe_x;
    end
  end

  assign ffe_x_s6_o = ffe_x_s6_q;

endmodule
