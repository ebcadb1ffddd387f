// Radix-4 Booth multiplier with carry-save output
//
// The multiplier operand is Booth recoded into ceil(BW/2) signed digits, each
// partial product is formed from the multiplicand and the rows are reduced by a
// chain of 3:2 compressors. By default a constant row cancels the sign bias of
// the partial products and the two outputs add to a*b modulo 2^OutW. With
// KeepBias set the constant row is left out and the outputs add to a*b + Bias
// exactly, with Bias the sum of 2^(AW+1+2i) over the digits, so a caller that
// adds many products cancels all their biases with one constant.
module lor_booth_mul #(
    parameter int unsigned AW = 18,
    parameter int unsigned BW = 10,
    parameter bit KeepBias = 1'b0,
    parameter int unsigned OutW = AW + BW
) (
    input logic signed [AW-1:0] a_i,
    input logic signed [BW-1:0] b_i,
    output logic [OutW-1:0] sum_o,
    output logic [OutW-1:0] carry_o
);

  localparam int unsigned NumDigits = (BW + 1) / 2;
  localparam int unsigned PartW = AW + 1;
  localparam int unsigned NumRows = KeepBias ? NumDigits + 1 : NumDigits + 2;

  // Biased rows are never truncated
  if (KeepBias && PartW + 2 * NumDigits - 1 > OutW) begin : g_width_check
    $error("OutW must hold the top partial product");
  end

  // Booth digit windows
  logic [2*NumDigits:0] b_window;
  assign b_window = {{(2 * NumDigits + 1 - BW - 1) {b_i[BW-1]}}, b_i, 1'b0};

  logic [NumRows-1:0][OutW-1:0] rows;

  always_comb begin
    logic [PartW-1:0] a_ext;
    logic [PartW-1:0] mag;
    logic [PartW-1:0] part;
    logic [2:0] digit;
    logic neg;
    logic [OutW-1:0] neg_row;
    logic [OutW-1:0] const_row;
    logic [PartW:0] biased;

    a_ext = {a_i[AW-1], a_i};
    neg_row = '0;
    const_row = '0;
    for (int i = 0; i < NumDigits; i++) begin
      digit = b_window[2*i+:3];
      neg   = digit[2] & ~(digit[1] & digit[0]);
      unique case (digit)
        3'b001, 3'b010, 3'b101, 3'b110: mag = a_ext;
        3'b011, 3'b100: mag = {a_ext[PartW-2:0], 1'b0};
        default: mag = '0;
      endcase
      part = neg ? ~mag : mag;

      // Inverting the top bit adds 2^PartW to the signed row
      biased = {~part[PartW-1], part};
      rows[i] = OutW'({{(OutW - PartW - 1) {1'b0}}, biased} << (2 * i));
      const_row = const_row - (OutW'(1) << (PartW + 2 * i));
      neg_row[2*i] = neg;
    end
    rows[NumDigits] = neg_row;
    if (!KeepBias) begin
      rows[NumRows-1] = const_row;
    end
  end

  // Compressor chain. A biased product fits in OutW, so no carry leaves the
  // top bit when the bias is kept.
  always_comb begin
    logic [OutW-1:0] acc_sum;
    logic [OutW-1:0] acc_carry;
    logic [OutW-1:0] next_sum;
    logic [OutW-1:0] next_carry;

    acc_sum   = rows[0];
    acc_carry = rows[1];
    for (int r = 2; r < NumRows; r++) begin
      next_sum = acc_sum ^ acc_carry ^ rows[r];
      next_carry = ((acc_sum & acc_carry) | (acc_sum & rows[r]) | (acc_carry & rows[r])) << 1;
      acc_sum = next_sum;
      acc_carry = next_carry;
    end
    sum_o   = acc_sum;
    carry_o = acc_carry;
  end

endmodule
