`include "al1_assert.svh"

module al1_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [          Width-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          Width-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [ Width-1:0] mem_q       [Depth];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) mem_q[write_ptr_q] <= data_i;
  end

  assign data_o  = mem_q[read_ptr_q];
  assign full_o  = count_q == CountW'(Depth);
  assign empty_o = count_q == '0;
  assign count_o = count_q;

  `AL1_ASSERT_KNOWN(PushKnown, push_i)
  `AL1_ASSERT_KNOWN(PopKnown, pop_i)
  `AL1_ASSERT_NEVER(NoOverflow, push_i && full_o)
  `AL1_ASSERT_NEVER(NoUnderflow, pop_i && empty_o)

  if ((1 << CountW) - 1 != Depth) begin : g_count_check
    `AL1_ASSERT(CountInRange, count_q <= CountW'(Depth))
  end

  `AL1_ASSERT_INIT(DepthAtLeastOne, Depth >= 1)

endmodule
