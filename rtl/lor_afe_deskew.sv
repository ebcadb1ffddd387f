// Deskew FIFO of one pair
//
// Real symbols are written at the window edge, and the four FIFOs of a block
// are read together. We keep the unread count rather than a read pointer, so
// the head always sits that many entries behind the write pointer.
module lor_afe_deskew
  import lor_pkg::*;
#(
    parameter int unsigned DataW = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sample_i,
    input logic edge_i,
    input logic write_i,
    input logic [DataW-1:0] data_i,
    input logic [SkewW-1:0] depth_i,
    input logic align_i,
    input logic read_i,
    output logic ready_o,
    output logic [DataW-1:0] data_o,
    output logic [SkewW-1:0] fill_o,
    output logic [SkewW-1:0] count_o,
    output logic [SkewW:0] count_next_o
);

  // A depth of SkewMax holds SkewMax + 1 entries, and one spare entry takes a bubble
  localparam int unsigned Entries = SkewMax + 2;

  logic [Entries-1:0][DataW-1:0] entry_q;
  logic [SkewW-1:0] write_ptr_q;
  logic [SkewW-1:0] count_q;
  logic [SkewW-1:0] fill_q;

  // Storage
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (edge_i && write_i && write_ptr_q == SkewW'(i)) begin
        entry_q[i] <= data_i;
      end
    end
  end

  // While aligning we keep only the newest depth + 1 entries of the history.
  // Older ones are dropped, or brought back after a larger depth as long as
  // they have not been overwritten.
  logic [SkewW-1:0] count;
  logic [  SkewW:0] head_sum;
  logic [SkewW-1:0] head_ptr;

  always_comb begin
    if (align_i) begin
      count = (fill_q > depth_i) ? depth_i + 1'b1 : fill_q;
    end else begin
      count = count_q;
    end
  end

  assign head_sum = {1'b0, write_ptr_q} + (SkewW + 1)'(Entries) - {1'b0, count};
  assign head_ptr = (head_sum >= (SkewW + 1)'(Entries)) ?
      SkewW'(head_sum - (SkewW + 1)'(Entries)) : SkewW'(head_sum);

  // The head position and readiness only change at the window edge, so we
  // register them in slot 1 and keep the read mux off the pointer arithmetic.
  logic [SkewW-1:0] head_ptr_q;
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q <= '0;
      ready_q <= 1'b0;
    end else if (sample_i) begin
      head_ptr_q <= head_ptr;
      ready_q <= count > depth_i;
    end
  end

  assign ready_o = ready_q;
  assign data_o  = entry_q[head_ptr_q];

  // Pointer and levels
  logic [SkewW:0] count_next;

  assign count_next = {1'b0, count} + (SkewW + 1)'(write_i) - (SkewW + 1)'(read_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      count_q <= '0;
      fill_q <= '0;
    end else if (edge_i) begin
      if (write_i) begin
        write_ptr_q <= (write_ptr_q == SkewW'(Entries - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (write_i && fill_q != SkewW'(Entries)) begin
        fill_q <= fill_q + 1'b1;
      end
      // An overflow overwrites the oldest entry, and the checker flags it
      count_q <= (count_next > (SkewW + 1)'(Entries)) ? SkewW'(Entries) : SkewW'(count_next);
    end
  end

  assign fill_o = fill_q;
  assign count_o = count;
  assign count_next_o = count_next;

endmodule
