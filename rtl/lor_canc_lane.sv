// Canceller multiply lane: three time-shared taps and one Booth multiplier.
//
// The lane holds the full registers of up to three taps, one per slot. In each
// cycle it multiplies the stated bits of the current slot's tap by that tap's
// transmit word and hands the product to the compressor tree as two rows whose
// plain sum is the exact product, so the tree can treat them as ordinary
// integers. The update port is the only write path of the tap registers.
module lor_canc_lane
  import lor_pkg::*;
#(
    parameter int unsigned NumTaps = 3,
    parameter int unsigned HeadSlots = 3,
    parameter int unsigned HeadStatedW = EcHeadW,
    parameter int unsigned TailStatedW = EcTailW,
    parameter int unsigned TailShift = EcTailShift,
    localparam int unsigned MulW = (HeadSlots > 0) ? HeadStatedW : TailStatedW,
    localparam int unsigned ProdW = MulW + TxW,
    localparam int unsigned LowW = ProdW - 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotsPerSym-1:0] slot_onehot_i,
    input logic [SlotsPerSym-1:0][TxW-1:0] tx_i,
    input logic wen_i,
    // The engine saturates every write to the register width, so the bits
    // above it only repeat the sign.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CoefW-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CoefW-1:0] coef_o,
    output logic [ProdW-1:0] prod_high_o,
    output logic [LowW-1:0] prod_low_o
);

  localparam int unsigned HeadRegW = HeadStatedW + GuardW;
  localparam int unsigned TailRegW = TailStatedW + GuardW;

  logic [SlotsPerSym-1:0][ MulW-1:0] tap_stated;
  logic [SlotsPerSym-1:0][CoefW-1:0] tap_full;

  // Tap registers
  for (genvar s = 0; s < SlotsPerSym; s++) begin : gen_tap
    if (s >= NumTaps) begin : gen_absent
      assign tap_stated[s] = '0;
      assign tap_full[s]   = '0;
    end else begin : gen_present
      localparam int unsigned RegW = (s < HeadSlots) ? HeadRegW : TailRegW;
      logic [RegW-1:0] coef_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          coef_q <= '0;
        end else if (wen_i && slot_onehot_i[s]) begin
          coef_q <= wdata_i[RegW-1:0];
        end
      end

      assign tap_full[s] = CoefW'($signed(coef_q));

      // A tail tap in a lane with head taps is scaled up to head LSBs so that
      // one multiplier width serves the whole lane exactly.
      if (s < HeadSlots) begin : gen_head
        assign tap_stated[s] = coef_q[RegW-1:GuardW];
      end else if (HeadSlots > 0) begin : gen_scaled_tail
        assign tap_stated[s] = MulW'($signed({coef_q[RegW-1:GuardW], TailShift'(0)}));
      end else begin : gen_tail
        assign tap_stated[s] = coef_q[RegW-1:GuardW];
      end
    end
  end

  // Current slot
  logic [MulW-1:0] mul_coef;
  logic [ TxW-1:0] mul_tx;

  always_comb begin
    mul_coef = '0;
    mul_tx   = '0;
    coef_o   = '0;
    for (int s = 0; s < SlotsPerSym; s++) begin
      mul_coef = mul_coef | (tap_stated[s] & {MulW{slot_onehot_i[s]}});
      mul_tx   = mul_tx | (tx_i[s] & {TxW{slot_onehot_i[s]}});
      coef_o   = coef_o | (tap_full[s] & {CoefW{slot_onehot_i[s]}});
    end
  end

  // Product
  logic [ProdW-1:0] mul_sum;
  logic [ProdW-1:0] mul_carry;

  lor_booth_mul #(
      .AW(MulW),
      .BW(TxW)
  ) u_mul (
      .a_i(mul_coef),
      .b_i(mul_tx),
      .sum_o(mul_sum),
      .carry_o(mul_carry)
  );

  // The Booth rows only add up modulo 2^ProdW. The product magnitude is at
  // most 2^(ProdW-2), so the top three bits of the two rows, added modulo 8
  // and read as signed, give the exact upper part without a full carry chain.
  logic [2:0] prod_top;
  assign prod_top = mul_sum[ProdW-1-:3] + mul_carry[ProdW-1-:3];

  // Product rows
  assign prod_high_o = {prod_top, mul_sum[LowW-1:0]};
  assign prod_low_o = mul_carry[LowW-1:0];

endmodule
