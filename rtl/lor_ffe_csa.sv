// Carry-save adder tree, any number of rows down to two
module lor_ffe_csa #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 8
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            carry_o
);

  // Each level turns every group of three rows into two
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count;
    count = Rows;
    for (int unsigned step = 0; step < level; step++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = Rows;
    levels = 0;
    while (count > 2) begin
      count  = count - count / 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  // One variable per level keeps the levels visibly acyclic to the simulator
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = (rows_at(level) < 2) ? 2 : rows_at(level);
    logic [Count-1:0][Width-1:0] rows;

    if (level == 0) begin : g_input
      assign rows = (Count * Width)'(rows_i);
    end else begin : g_reduce
      localparam int unsigned InRows = rows_at(level - 1);
      localparam int unsigned Groups = InRows / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;
        assign a = g_level[level-1].rows[3*group];
        assign b = g_level[level-1].rows[3*group+1];
        assign c = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = a ^ b ^ c;
        assign rows[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar row = 3 * Groups; row < InRows; row++) begin : g_pass
        assign rows[row-Groups] = g_level[level-1].rows[row];
      end
    end
  end

  assign sum_o   = g_level[Levels].rows[0];
  assign carry_o = g_level[Levels].rows[1];

endmodule
