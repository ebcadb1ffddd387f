// Deskew FIFO of one pair
//
// Real symbols are written at the window edge, and the four FIFOs of a block
// are read together at the edge. We keep the unread count rather than a read
// pointer, so the head always sits that many entries behind the write pointer.
// A backward realignment writes a placeholder ahead of the symbol, and the
// surplus entry leaves in a second read at the end of slot 0.
module lor_afe_deskew
  import lor_pkg::*;
#(
    parameter int unsigned DataW = 20,
    parameter logic [DataW-1:0] Placeholder = '0,
    parameter int unsigned MaxDepth = DeskewDepthMax
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sample_i,
    input logic edge_i,
    input logic write_i,
    input logic placeholder_i,
    input logic [DataW-1:0] data_i,
    input logic [DeskewDepthW-1:0] depth_i,
    input logic align_i,
    input logic read_i,
    input logic read_second_i,
    output logic ready_o,
    output logic surplus_o,
    output logic [DataW-1:0] data_o,
    output logic [DeskewCountW-1:0] fill_o,
    output logic [DeskewCountW-1:0] count_o,
    output logic [DeskewCountW:0] count_next_o
);

  localparam int unsigned CountW = DeskewCountW;

  // The largest depth holds MaxDepth + 1 entries, and one spare entry takes a
  // bubble or the placeholder of a backward realignment
  localparam int unsigned Entries = MaxDepth + 2;
  localparam int unsigned PtrW = $clog2(Entries);

  function automatic logic [PtrW-1:0] ptr_step(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Entries - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic [Entries-1:0][DataW-1:0] entry_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] fill_q;

  // Storage. The placeholder goes to the write pointer and the symbol right
  // behind it.
  logic [PtrW-1:0] write_ptr_step;
  logic [PtrW-1:0] data_ptr;

  assign write_ptr_step = ptr_step(write_ptr_q);
  assign data_ptr = placeholder_i ? write_ptr_step : write_ptr_q;

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic hold_write;
    logic data_write;

    assign hold_write = edge_i && placeholder_i && write_ptr_q == PtrW'(i);
    assign data_write = edge_i && write_i && data_ptr == PtrW'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (hold_write || data_write) begin
        entry_q[i] <= data_write ? data_i : Placeholder;
      end
    end
  end

  // While aligning we keep only the newest depth + 1 entries of the history.
  // Older ones are dropped, or brought back after a larger depth as long as
  // they have not been overwritten.
  logic [CountW-1:0] count;
  logic [  CountW:0] head_sum;
  logic [  PtrW-1:0] head_ptr;

  always_comb begin
    if (align_i) begin
      count = (fill_q > CountW'(depth_i)) ? CountW'(depth_i) + 1'b1 : fill_q;
    end else begin
      count = count_q;
    end
  end

  assign head_sum = (CountW + 1)'(write_ptr_q) + (CountW + 1)'(Entries) - {1'b0, count};
  assign head_ptr = (head_sum >= (CountW + 1)'(Entries)) ?
      PtrW'(head_sum - (CountW + 1)'(Entries)) : PtrW'(head_sum);

  // The head position and readiness only change at the window edge and after
  // a second read, so we register them in slot 1 and keep the read mux off the
  // pointer arithmetic. At the edge the head moves on to the entry that a
  // second read would take.
  logic [PtrW-1:0] head_ptr_q;
  logic [PtrW-1:0] head_step_q;
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q <= '0;
      head_step_q <= '0;
      ready_q <= 1'b0;
    end else if (sample_i) begin
      head_ptr_q <= head_ptr;
      head_step_q <= ptr_step(head_ptr);
      ready_q <= count > CountW'(depth_i);
    end else if (edge_i) begin
      head_ptr_q <= head_step_q;
    end
  end

  assign ready_o = ready_q;
  assign data_o  = entry_q[head_ptr_q];

  // Pointer and levels
  logic [CountW:0] count_next;
  logic [CountW:0] written;
  logic [CountW:0] depth_surplus;
  logic surplus_q;

  assign written = (CountW + 1)'(write_i) + (CountW + 1)'(placeholder_i);
  assign count_next = {1'b0, count} + written - (CountW + 1)'(read_i);
  assign depth_surplus = (CountW + 1)'(depth_i) + (CountW + 1)'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      count_q <= '0;
      fill_q <= '0;
      surplus_q <= 1'b0;
    end else if (edge_i) begin
      if (placeholder_i && write_i) begin
        write_ptr_q <= ptr_step(write_ptr_step);
      end else if (placeholder_i || write_i) begin
        write_ptr_q <= write_ptr_step;
      end
      fill_q <= ({1'b0, fill_q} + written > (CountW + 1)'(Entries)) ?
          CountW'(Entries) : fill_q + CountW'(written);
      // An overflow overwrites the oldest entry, and the checker flags it
      count_q <= (count_next > (CountW + 1)'(Entries)) ? CountW'(Entries) : CountW'(count_next);
      surplus_q <= count_next >= depth_surplus;
    end else if (read_second_i) begin
      count_q   <= count_q - 1'b1;
      surplus_q <= 1'b0;
    end
  end

  assign surplus_o = surplus_q;
  assign fill_o = fill_q;
  assign count_o = count;
  assign count_next_o = count_next;

endmodule
