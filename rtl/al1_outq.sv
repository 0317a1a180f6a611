`include "al1_assert.svh"

module al1_outq
  import al1_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // reservations taken at A and given back at C
    output logic avail_o,
    input  logic take_i,
    input  logic done_i,

    // pushes at C, flush ahead of read
    input logic        push_flush_valid_i,
    input outq_entry_t push_flush_i,
    input logic        push_read_valid_i,
    input outq_entry_t push_read_i,

    // head towards the request channel
    output logic        head_valid_o,
    output outq_entry_t head_o,
    input  logic        pop_i
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SumW = CountW + 1;
  localparam int unsigned PlacesPerTake = 2;

  outq_entry_t              mem_q       [Depth];
  logic        [  PtrW-1:0] write_ptr_q;
  logic        [  PtrW-1:0] write_ptr_d;
  logic        [  PtrW-1:0] second_ptr;
  logic        [  PtrW-1:0] read_ptr_q;
  logic        [  PtrW-1:0] read_ptr_d;
  logic        [CountW-1:0] count_q;
  logic        [CountW-1:0] count_d;
  logic        [CountW-1:0] reserved_q;
  logic        [CountW-1:0] reserved_d;
  logic        [       1:0] push_count;
  logic        [  SumW-1:0] used;
  logic                     pop;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr, logic [1:0] step);
    logic [PtrW+1:0] sum;
    sum = (PtrW + 2)'(ptr) + (PtrW + 2)'(step);
    if (sum >= (PtrW + 2)'(Depth)) sum = sum - (PtrW + 2)'(Depth);
    return sum[PtrW-1:0];
  endfunction

  // occupancy
  assign used = SumW'(count_q) + SumW'(reserved_q);
  assign avail_o = used + SumW'(PlacesPerTake) <= SumW'(Depth);
  assign push_count = 2'(push_flush_valid_i) + 2'(push_read_valid_i);
  assign pop = pop_i && head_valid_o;

  always_comb begin
    reserved_d = reserved_q;
    if (take_i) reserved_d = reserved_d + CountW'(PlacesPerTake);
    if (done_i) reserved_d = reserved_d - CountW'(PlacesPerTake);
    count_d = count_q + CountW'(push_count) - CountW'(pop);
    write_ptr_d = advance(write_ptr_q, push_count);
    read_ptr_d = advance(read_ptr_q, 2'(pop));
    second_ptr = advance(write_ptr_q, 2'(push_flush_valid_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      reserved_q  <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      reserved_q  <= reserved_d;
    end
  end

  // entry storage
  always_ff @(posedge clk_i) begin
    if (push_flush_valid_i) mem_q[write_ptr_q] <= push_flush_i;
    if (push_read_valid_i) mem_q[second_ptr] <= push_read_i;
  end

  assign head_valid_o = count_q != '0;
  assign head_o = mem_q[read_ptr_q];

  `AL1_ASSERT_INIT(DepthHoldsTwo, Depth >= PlacesPerTake)

  `AL1_ASSERT_KNOWN(TakeKnown, take_i)
  `AL1_ASSERT_KNOWN(DoneKnown, done_i)
  `AL1_ASSERT_KNOWN(PushKnown, {push_flush_valid_i, push_read_valid_i})
  `AL1_ASSERT_KNOWN(PopKnown, pop_i)
  `AL1_ASSERT(TakeOnlyWhenAvail, take_i |-> avail_o)
  `AL1_ASSERT(DoneHasReservation, done_i |-> reserved_q >= CountW'(PlacesPerTake))
  `AL1_ASSERT(PushUnderReservation, (push_flush_valid_i || push_read_valid_i) |-> done_i)
  `AL1_ASSERT(OccupancyBounded, used <= SumW'(Depth))
  `AL1_ASSERT(PopOnlyWhenValid, pop_i |-> head_valid_o)
  `AL1_ASSERT(HeadKnown, head_valid_o |-> !$isunknown(head_o))

endmodule
