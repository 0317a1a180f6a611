`include "al1_assert.svh"

module al1_mshr
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs  = 64,
    parameter int unsigned Waves  = 32,
    parameter int unsigned EpochW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // reservation at A
    output logic avail_o,
    input  logic a_take_i,

    // line of a fill entering A
    input  logic       [LinkIdxW-1:0] a_fill_index_i,
    output line_addr_t                a_fill_line_o,

    // line of a read tag named by a link error
    input  logic       [LinkIdxW-1:0] err_index_i,
    output line_addr_t                err_line_o,

    // op at T
    input logic     t_valid_i,
    input pipe_op_t t_op_i,

    // op at C
    input logic     c_valid_i,
    input pipe_op_t c_op_i,
    input logic     c_hit_i,
    input epoch_t   cur_epoch_i,
    input epoch_t   c_wave_epoch_i,
    input logic     advance_i,

    output logic        c_merge_o,
    output ret_idx_t    c_merge_slot_o,
    output logic        c_miss_tagged_o,
    output logic        c_fill_open_o,
    output epoch_t      c_fill_epoch_o,
    output ret_idx_t    c_fill_slot_o,
    output logic        c_push_valid_o,
    output outq_entry_t c_push_o,

    output perf_event_t perf_o
);

  localparam int unsigned IdxW = $clog2(Mshrs);
  localparam int unsigned CountW = $clog2(Mshrs + 1);
  localparam int unsigned RetireAge = 1 << (EpochW - 2);

  typedef logic [EpochW-1:0] epoch_w_t;
  typedef logic [IdxW-1:0] idx_t;

  // entries
  logic       [ Mshrs-1:0] valid_q;
  logic       [ Mshrs-1:0] open_q;
  line_addr_t [ Mshrs-1:0] line_q;
  epoch_w_t   [ Mshrs-1:0] epoch_q;
  ret_idx_t   [ Mshrs-1:0] slot_q;

  logic       [CountW-1:0] free_count_q;
  logic       [CountW-1:0] reserved_q;

  assign avail_o = free_count_q > reserved_q;
  assign a_fill_line_o = line_q[idx_t'(a_fill_index_i)];
  assign err_line_o = line_q[idx_t'(err_index_i)];

  // line CAM at T over open entries
  logic     [Mshrs-1:0] t_match;
  logic                 t_any;
  idx_t                 t_index;
  epoch_w_t             t_epoch;
  ret_idx_t             t_slot;

  always_comb begin
    t_index = '0;
    t_epoch = '0;
    t_slot  = '0;
    for (int unsigned k = 0; k < Mshrs; k++) begin
      t_match[k] = open_q[k] && line_q[k] == t_op_i.line;
      if (t_match[k]) begin
        t_index = t_index | idx_t'(k);
        t_epoch = t_epoch | epoch_q[k];
        t_slot  = t_slot | slot_q[k];
      end
    end
  end

  assign t_any = |t_match;

  // T results and the commit record of the allocation one op ahead
  logic     c_any_q;
  idx_t     c_index_q;
  epoch_w_t c_epoch_q;
  ret_idx_t c_slot_q;
  logic     c_same_line_q;
  logic     rec_alloc_q;
  idx_t     rec_index_q;
  epoch_w_t rec_epoch_q;
  ret_idx_t rec_slot_q;

  always_ff @(posedge clk_i) begin
    c_any_q       <= t_valid_i && t_any;
    c_index_q     <= t_index;
    c_epoch_q     <= t_epoch;
    c_slot_q      <= t_slot;
    c_same_line_q <= t_valid_i && c_valid_i && t_op_i.line == c_op_i.line;
  end

  // C decisions
  logic     c_front;
  logic     c_load;
  logic     c_write;
  logic     c_sys;
  logic     c_miss;
  logic     c_fill;
  logic     c_sys_acquire;
  logic     match;
  idx_t     match_index;
  epoch_w_t match_epoch;
  ret_idx_t match_slot;
  epoch_w_t match_age;
  epoch_w_t wave_age;
  logic     merge;
  logic     alloc;
  logic     close_match;
  idx_t     alloc_index;
  idx_t     fill_index;
  epoch_w_t retire_epoch;

  assign c_front = c_valid_i && c_op_i.src == SRC_FRONT && !c_op_i.illegal;
  assign c_load = c_front && c_op_i.op == OP_LOAD;
  assign c_write = c_front && c_op_i.op inside {OP_STORE, OP_ATOMIC};
  assign c_sys = c_op_i.scope == SCOPE_SYS;
  assign c_miss = c_load && !c_hit_i;
  assign c_fill = c_valid_i && c_op_i.src == SRC_FILL;
  assign c_sys_acquire = c_front && c_op_i.op == OP_ACQUIRE && c_sys;

  always_comb begin
    if (c_same_line_q && rec_alloc_q) begin
      match       = 1'b1;
      match_index = rec_index_q;
      match_epoch = rec_epoch_q;
      match_slot  = rec_slot_q;
    end else begin
      match       = c_any_q && open_q[c_index_q];
      match_index = c_index_q;
      match_epoch = c_epoch_q;
      match_slot  = c_slot_q;
    end
  end

  assign match_age = cur_epoch_i[EpochW-1:0] - match_epoch;
  assign wave_age = cur_epoch_i[EpochW-1:0] - c_wave_epoch_i[EpochW-1:0];
  assign merge = c_miss && match && !c_sys && match_age <= wave_age;
  assign alloc = c_miss && !merge;
  assign close_match = match && (alloc || c_write);
  assign fill_index = idx_t'(c_op_i.link_index);
  assign retire_epoch = cur_epoch_i[EpochW-1:0] + 1'b1 - epoch_w_t'(RetireAge);

  // lowest free entry, found by a balanced tree
  localparam int unsigned TreeLeaves = 1 << IdxW;

  always_comb begin
    logic [TreeLeaves-1:0] found;
    idx_t [TreeLeaves-1:0] index;
    found = '0;
    index = '0;
    for (int unsigned k = 0; k < Mshrs; k++) begin
      found[k] = !valid_q[k];
      index[k] = idx_t'(k);
    end
    for (int unsigned width = TreeLeaves / 2; width > 0; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        index[k] = found[2*k] ? index[2*k] : index[2*k+1];
        found[k] = found[2*k] || found[2*k+1];
      end
    end
    alloc_index = index[0];
  end

  // entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      open_q       <= '0;
      free_count_q <= CountW'(Mshrs);
      reserved_q   <= '0;
      rec_alloc_q  <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < Mshrs; k++) begin
        if (advance_i && epoch_q[k] == retire_epoch) open_q[k] <= 1'b0;
      end
      if (close_match) open_q[match_index] <= 1'b0;
      if (c_fill) begin
        valid_q[fill_index] <= 1'b0;
        open_q[fill_index]  <= 1'b0;
      end
      if (alloc) begin
        valid_q[alloc_index] <= 1'b1;
        open_q[alloc_index]  <= !c_sys;
      end
      free_count_q <= free_count_q - CountW'(alloc) + CountW'(c_fill);
      reserved_q   <= reserved_q + CountW'(a_take_i) - CountW'(c_load);
      rec_alloc_q  <= alloc && !c_sys;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      line_q[alloc_index]  <= c_op_i.line;
      epoch_q[alloc_index] <= cur_epoch_i[EpochW-1:0];
      slot_q[alloc_index]  <= c_op_i.ret_slot;
    end
    rec_index_q <= alloc_index;
    rec_epoch_q <= cur_epoch_i[EpochW-1:0];
    rec_slot_q  <= c_op_i.ret_slot;
  end

  // C outputs
  assign c_merge_o = merge;
  assign c_merge_slot_o = match_slot;
  assign c_miss_tagged_o = alloc;
  assign c_fill_open_o = c_fill && open_q[fill_index] && !c_op_i.rsp_error;
  assign c_fill_epoch_o = epoch_t'(epoch_q[fill_index]);
  assign c_fill_slot_o = slot_q[fill_index];

  always_comb begin
    c_push_valid_o    = alloc || c_sys_acquire;
    c_push_o          = '0;
    c_push_o.kind     = alloc ? LINK_READ : LINK_SYS_ACQ;
    c_push_o.line     = c_op_i.line;
    c_push_o.index    = LinkIdxW'(alloc_index);
    c_push_o.data_src = DATA_NONE;
    c_push_o.wave     = c_op_i.wave;
  end

  always_comb begin
    perf_o       = '0;
    perf_o.merge = merge;
  end

  logic unused_inputs;

  assign unused_inputs = ^{t_op_i, c_op_i, cur_epoch_i, c_wave_epoch_i, a_fill_index_i,
                           err_index_i};

  // assertions
  `AL1_ASSERT_INIT(MshrsLegal, Mshrs >= 4 && Mshrs <= MaxMshrs)
  `AL1_ASSERT_INIT(EpochWidthLegal, EpochW >= 4 && EpochW <= MaxEpochW)

  `AL1_ASSERT_KNOWN(AvailKnown, avail_o)
  `AL1_ASSERT_KNOWN(AllocKnown, alloc)
  `AL1_ASSERT(TakeNeedsAvail, a_take_i |-> avail_o)
  `AL1_ASSERT(LoadWasReserved, c_load |-> reserved_q != '0)
  `AL1_ASSERT(AllocHasFree, alloc |-> !valid_q[alloc_index] && free_count_q != '0)
  `AL1_ASSERT(FillOfLiveEntry, c_fill |-> valid_q[fill_index])
  `AL1_ASSERT(OneOpenPerLine, t_valid_i |-> $onehot0(t_match))
  `AL1_ASSERT(LoadWaveInRange, c_load |-> int'(c_op_i.wave) < int'(Waves))
  `AL1_ASSERT(MergeOrAlloc, !(merge && alloc))
  `AL1_ASSERT(OpenIsValid, (open_q & ~valid_q) == '0)
  `AL1_ASSERT(FreeCountMatches, 32'(free_count_q) == Mshrs - $countones(valid_q))
  `AL1_ASSERT(MatchIsOpen, match |-> open_q[match_index] || (c_same_line_q && rec_alloc_q))
  `AL1_ASSERT(FillIndexInRange, c_fill |-> int'(c_op_i.link_index) < int'(Mshrs))

`ifndef SYNTHESIS
  // A second open entry for a line can only come from an allocation, so checking the line of
  // the previous op at C is enough to catch it in the cycle it appears.
  logic       [Mshrs-1:0] open_last_line;
  logic                   last_write_q;
  line_addr_t             last_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_write_q <= 1'b0;
    else last_write_q <= c_write;
  end

  always_ff @(posedge clk_i) last_line_q <= c_op_i.line;

  always_comb begin
    for (int unsigned k = 0; k < Mshrs; k++) begin
      open_last_line[k] = open_q[k] && line_q[k] == last_line_q;
    end
  end

  `AL1_ASSERT(OneOpenEntryPerLine, $onehot0(open_last_line))
  `AL1_ASSERT(WriteClosesLine, last_write_q |-> open_last_line == '0)
  `AL1_ASSERT(ReservationsFit, reserved_q <= free_count_q)
`endif

  // an open entry is always younger than the retire threshold
  for (genvar k = 0; k < Mshrs; k++) begin : g_window
    `AL1_ASSERT(
        OpenEntryInWindow,
        open_q[k] |-> epoch_w_t'(cur_epoch_i[EpochW-1:0] - epoch_q[k]) < epoch_w_t'(RetireAge))
  end

endmodule
