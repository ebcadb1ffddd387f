// Radix-4 Booth multiplier with carry-save output
//
// The multiplier operand is Booth recoded into ceil(BW/2) signed digits, each
// partial product is formed from the multiplicand and the rows are reduced by a
// chain of 3:2 compressors. The two outputs add to a*b modulo 2^(AW+BW), so a
// caller can merge them into a wider compressor tree and pay for one
// carry-propagate add per tree.
module lor_booth_mul #(
    parameter int unsigned AW = 18,
    parameter int unsigned BW = 10
) (
    input logic signed [AW-1:0] a_i,
    input logic signed [BW-1:0] b_i,
    output logic [AW+BW-1:0] sum_o,
    output logic [AW+BW-1:0] carry_o
);

  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned NumDigits = (BW + 1) / 2;
  localparam int unsigned PartW = AW + 1;
  localparam int unsigned NumRows = NumDigits + 2;

  // Booth digit windows
  logic [2*NumDigits:0] b_window;
  assign b_window = {{(2 * NumDigits + 1 - BW - 1) {b_i[BW-1]}}, b_i, 1'b0};

  logic [NumRows-1:0][ProdW-1:0] rows;

  always_comb begin
    logic [PartW-1:0] a_ext;
    logic [PartW-1:0] mag;
    logic [PartW-1:0] part;
    logic [2:0] digit;
    logic neg;
    logic [ProdW-1:0] neg_row;
    logic [ProdW-1:0] const_row;
    logic [PartW:0] biased;

    a_ext = {a_i[AW-1], a_i};
    neg_row = '0;
    const_row = '0;
    for (int i = 0; i < NumDigits; i++) begin
      digit = b_window[2*i+:3];
      neg = digit[2] & ~(digit[1] & digit[0]);
      unique case (digit)
        3'b001, 3'b010, 3'b101, 3'b110: mag = a_ext;
        3'b011, 3'b100: mag = {a_ext[PartW-2:0], 1'b0};
        default: mag = '0;
      endcase
      part = neg ? ~mag : mag;

      // Sign handled by inverting the top bit and subtracting its weight
      biased = {~part[PartW-1], part};
      rows[i] = ProdW'({{(ProdW - PartW - 1) {1'b0}}, biased} << (2 * i));
      const_row = const_row - (ProdW'(1) << (PartW + 2 * i));
      neg_row[2*i] = neg;
    end
    rows[NumDigits] = neg_row;
    rows[NumDigits+1] = const_row;
  end

  // Compressor chain
  always_comb begin
    logic [ProdW-1:0] acc_sum;
    logic [ProdW-1:0] acc_carry;
    logic [ProdW-1:0] next_sum;
    logic [ProdW-1:0] next_carry;

    acc_sum = rows[0];
    acc_carry = rows[1];
    for (int r = 2; r < NumRows; r++) begin
      next_sum = acc_sum ^ acc_carry ^ rows[r];
      next_carry = ((acc_sum & acc_carry) | (acc_sum & rows[r]) | (acc_carry & rows[r])) << 1;
      acc_sum = next_sum;
      acc_carry = next_carry;
    end
    sum_o = acc_sum;
    carry_o = acc_carry;
  end

endmodule
