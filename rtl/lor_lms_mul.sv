// LMS multiplier with a Dadda reduction
//
// The error is Booth recoded into radix-4 digits, which every lane of a pair
// computes from the same error, so synthesis keeps one recoder per pair. The
// partial products of the regressor are placed bit by bit in their columns
// and reduced with Dadda's stage heights to the carry-save pair.
module lor_lms_mul #(
    parameter int unsigned RecodeW = 14,
    parameter int unsigned DataW   = 13
) (
    input logic signed [RecodeW-1:0] recode_i,
    input logic signed [DataW-1:0] data_i,
    output logic [RecodeW+DataW-1:0] sum_o,
    output logic [RecodeW+DataW-1:0] carry_o
);

  localparam int unsigned ProdW = RecodeW + DataW;
  localparam int unsigned NumDigits = (RecodeW + 1) / 2;
  localparam int unsigned PartW = DataW + 1;
  // Partial products, one negate bit and one constant bit
  localparam int unsigned MaxHeight = NumDigits + 2;
  localparam int unsigned NumStages = 6;
  localparam int unsigned StageHeight[NumStages] = '{13, 9, 6, 4, 3, 2};

  if (MaxHeight > StageHeight[0]) begin : g_height_check
    $error("lor_lms_mul: columns taller than the first Dadda stage");
  end

  // Every row stores its sign inverted, which adds 2^(PartW-1) at its weight.
  // The sum of those offsets is taken back by one constant.
  function automatic logic [ProdW-1:0] sign_offset();
    logic [ProdW-1:0] offset = '0;
    for (int unsigned i = 0; i < NumDigits; i++) begin
      offset = offset - (ProdW'(1) << (PartW - 1 + 2 * i));
    end
    return offset;
  endfunction

  localparam logic [ProdW-1:0] SignOffset = sign_offset();

  // Booth digits
  logic [2*NumDigits:0] window;
  logic [NumDigits-1:0] digit_one;
  logic [NumDigits-1:0] digit_two;
  logic [NumDigits-1:0] digit_neg;

  assign window = {{(2 * NumDigits - RecodeW) {recode_i[RecodeW-1]}}, recode_i, 1'b0};

  always_comb begin
    for (int unsigned i = 0; i < NumDigits; i++) begin
      logic [2:0] digit;
      digit = window[2*i+:3];
      digit_one[i] = digit[1] ^ digit[0];
      digit_two[i] = (digit == 3'b011) || (digit == 3'b100);
      digit_neg[i] = digit[2] & ~(digit[1] & digit[0]);
    end
  end

  // Partial product bits by column, then Dadda stages
  // A column keeps at most the stage height, counting the carries that the
  // column below sends into the same stage.
  always_comb begin
    logic [PartW-1:0] data_ext;
    logic [PartW-1:0] part;
    logic [ProdW-1:0][MaxHeight-1:0] bits;
    logic [ProdW-1:0][MaxHeight-1:0] next_bits;
    int unsigned height[ProdW];
    int unsigned next_height[ProdW];
    int unsigned taken;
    logic [2:0] trio;

    data_ext = {data_i[DataW-1], data_i};
    trio = '0;
    bits = '0;
    for (int unsigned c = 0; c < ProdW; c++) begin
      height[c] = 0;
    end

    for (int unsigned i = 0; i < NumDigits; i++) begin
      part = digit_one[i] ? data_ext : digit_two[i] ? {data_ext[PartW-2:0], 1'b0} : '0;
      part = part ^ {PartW{digit_neg[i]}};
      part[PartW-1] = ~part[PartW-1];
      for (int unsigned b = 0; b < PartW; b++) begin
        if (2 * i + b < ProdW) begin
          bits[2*i+b][height[2*i+b]] = part[b];
          height[2*i+b]++;
        end
      end
      bits[2*i][height[2*i]] = digit_neg[i];
      height[2*i]++;
    end

    for (int unsigned c = 0; c < ProdW; c++) begin
      if (SignOffset[c]) begin
        bits[c][height[c]] = 1'b1;
        height[c]++;
      end
    end

    for (int unsigned s = 0; s < NumStages; s++) begin
      next_bits = '0;
      for (int unsigned c = 0; c < ProdW; c++) begin
        next_height[c] = 0;
      end
      for (int unsigned c = 0; c < ProdW; c++) begin
        taken = 0;
        for (int unsigned k = 0; k < MaxHeight; k++) begin
          if (height[c] - taken + next_height[c] > StageHeight[s] && height[c] - taken >= 2) begin
            if (height[c] - taken + next_height[c] - StageHeight[s] >= 2 &&
                height[c] - taken >= 3) begin
              trio = {bits[c][taken+2], bits[c][taken+1], bits[c][taken]};
              taken += 3;
              next_bits[c][next_height[c]] = ^trio;
              next_height[c]++;
              if (c + 1 < ProdW) begin
                next_bits[c+1][next_height[c+1]] = (trio[0] & trio[1]) | (trio[0] & trio[2]) |
                    (trio[1] & trio[2]);
                next_height[c+1]++;
              end
            end else begin
              trio = {1'b0, bits[c][taken+1], bits[c][taken]};
              taken += 2;
              next_bits[c][next_height[c]] = trio[0] ^ trio[1];
              next_height[c]++;
              if (c + 1 < ProdW) begin
                next_bits[c+1][next_height[c+1]] = trio[0] & trio[1];
                next_height[c+1]++;
              end
            end
          end
        end
        for (int unsigned k = 0; k < MaxHeight; k++) begin
          if (k >= taken && k < height[c]) begin
            next_bits[c][next_height[c]] = bits[c][k];
            next_height[c]++;
          end
        end
      end
      bits   = next_bits;
      height = next_height;
    end

    sum_o   = '0;
    carry_o = '0;
    for (int unsigned c = 0; c < ProdW; c++) begin
      sum_o[c]   = bits[c][0];
      carry_o[c] = bits[c][1];
    end
  end

endmodule
