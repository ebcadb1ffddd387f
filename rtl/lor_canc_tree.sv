// Canceller compressor tree: pipelined 3:2 reduction and one final add.
//
// Every level compresses each group of three rows into a sum and a carry row
// and passes leftover rows through. The rows are registered after SplitLevel
// levels and again at the last two rows, and a third stage adds those two. All
// arithmetic is modulo 2^W, which is exact because the caller sizes W for the
// true range of the row total. The latency is three cycles for any NumRows of
// at least 9.
module lor_canc_tree #(
    parameter int unsigned NumRows = 9,
    parameter int unsigned W = 32
) (
    input logic clk_i,
    input logic [NumRows-1:0][W-1:0] rows_i,
    output logic [W-1:0] sum_o
);

  function automatic int unsigned reduce_rows(int unsigned count);
    return (count > 2) ? 2 * (count / 3) + count % 3 : count;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = NumRows;
    for (int unsigned i = 0; i < level; i++) count = reduce_rows(count);
    return count;
  endfunction

  function automatic int unsigned count_levels();
    int unsigned count = NumRows;
    int unsigned levels = 0;
    while (count > 2) begin
      count = reduce_rows(count);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned NumLevels = count_levels();

  // The rows come straight from the lane multipliers, so the first stage
  // takes only half of the levels.
  localparam int unsigned SplitLevel = NumLevels / 2;
  localparam int unsigned MidRows = rows_at(SplitLevel);
  localparam int unsigned LastRows = rows_at(NumLevels);

  logic [ MidRows-1:0][W-1:0] mid_rows_q;
  logic [LastRows-1:0][W-1:0] last_rows_q;

  // Compression levels
  for (genvar lvl = 0; lvl <= NumLevels; lvl++) begin : gen_level
    localparam int unsigned Rows = rows_at(lvl);
    logic [Rows-1:0][W-1:0] rows;
    // The last level's rows_out feeds only the final add through last_rows_q
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][W-1:0] rows_out;
    /* verilator lint_on UNUSEDSIGNAL */

    if (lvl == 0) begin : gen_input
      assign rows = rows_i;
    end else begin : gen_compress
      localparam int unsigned PrevRows = rows_at(lvl - 1);
      localparam int unsigned Groups = PrevRows / 3;
      logic [PrevRows-1:0][W-1:0] prev;
      assign prev = gen_level[lvl-1].rows_out;

      for (genvar g = 0; g < Groups; g++) begin : gen_group
        assign rows[2*g] = prev[3*g] ^ prev[3*g+1] ^ prev[3*g+2];
        assign rows[2*g+1] = ((prev[3*g] & prev[3*g+1]) |
                              (prev[3*g] & prev[3*g+2]) |
                              (prev[3*g+1] & prev[3*g+2])) << 1;
      end
      for (genvar r = 0; r < PrevRows - 3 * Groups; r++) begin : gen_pass
        assign rows[2*Groups+r] = prev[3*Groups+r];
      end
    end

    // Stage registers
    if (lvl == SplitLevel) begin : gen_mid
      always_ff @(posedge clk_i) mid_rows_q <= rows;
      assign rows_out = mid_rows_q;
    end else if (lvl == NumLevels) begin : gen_last
      always_ff @(posedge clk_i) last_rows_q <= rows;
      assign rows_out = last_rows_q;
    end else begin : gen_wire
      assign rows_out = rows;
    end
  end

  // Final add
  logic [W-1:0] last_sum;

  always_comb begin
    last_sum = '0;
    for (int r = 0; r < LastRows; r++) last_sum = last_sum + last_rows_q[r];
  end

  always_ff @(posedge clk_i) sum_o <= last_sum;

endmodule
