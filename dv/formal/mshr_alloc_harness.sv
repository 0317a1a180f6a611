module mshr_alloc_harness
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs  = 4,
    parameter int unsigned EpochW = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           a_valid_i,
    input src_e           a_src_i,
    input op_e            a_op_i,
    input scope_e         a_scope_i,
    input logic           a_illegal_i,
    input wave_t          a_wave_i,
    input logic           a_line_i,
    input ret_idx_t       a_slot_i,
    input logic     [1:0] a_fill_index_i,
    input logic           c_hit_i,
    input logic           advance_i,
    input epoch_t         c_wave_epoch_i
);

  localparam int unsigned Waves = 2;
  localparam int unsigned IdxW = $clog2(Mshrs);
  localparam int unsigned RetireAge = 1 << (EpochW - 2);
  localparam int unsigned AgeW = 3;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [EpochW-1:0] age_t;

  // ops entering A, and the same ops at T and C
  line_addr_t fill_line;
  pipe_op_t   a_op;
  logic       a_take;
  logic       t_valid_q;
  pipe_op_t   t_op_q;
  logic       c_valid_q;
  pipe_op_t   c_op_q;

  always_comb begin
    a_op            = '0;
    a_op.src        = a_src_i;
    a_op.op         = a_op_i;
    a_op.scope      = a_scope_i;
    a_op.illegal    = a_illegal_i;
    a_op.wave       = a_wave_i;
    a_op.line       = line_addr_t'(a_line_i);
    a_op.ret_slot   = a_slot_i;
    a_op.link_index = LinkIdxW'(a_fill_index_i);
    if (a_src_i == SRC_FILL) a_op.line = fill_line;
  end

  assign a_take = a_valid_i && a_src_i == SRC_FRONT && a_op_i == OP_LOAD && !a_illegal_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      t_valid_q <= a_valid_i;
      c_valid_q <= t_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    t_op_q <= a_op;
    c_op_q <= t_op_q;
  end

  // current epoch
  age_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_q <= '0;
    else epoch_q <= epoch_q + age_t'(advance_i);
  end

  logic        avail;
  logic        c_merge;
  ret_idx_t    c_merge_slot;
  logic        c_miss_tagged;
  logic        c_fill_open;
  epoch_t      c_fill_epoch;
  ret_idx_t    c_fill_slot;
  logic        c_push_valid;
  outq_entry_t c_push;
  perf_event_t perf;

  al1_mshr #(
      .Mshrs (Mshrs),
      .Waves (Waves),
      .EpochW(EpochW)
  ) u_mshr (
      .clk_i,
      .rst_ni,
      .avail_o        (avail),
      .a_take_i       (a_take),
      .a_fill_index_i (LinkIdxW'(a_fill_index_i)),
      .a_fill_line_o  (fill_line),
      .t_valid_i      (t_valid_q),
      .t_op_i         (t_op_q),
      .c_valid_i      (c_valid_q),
      .c_op_i         (c_op_q),
      .c_hit_i,
      .cur_epoch_i    (epoch_t'(epoch_q)),
      .c_wave_epoch_i,
      .advance_i,
      .c_merge_o      (c_merge),
      .c_merge_slot_o (c_merge_slot),
      .c_miss_tagged_o(c_miss_tagged),
      .c_fill_open_o  (c_fill_open),
      .c_fill_epoch_o (c_fill_epoch),
      .c_fill_slot_o  (c_fill_slot),
      .c_push_valid_o (c_push_valid),
      .c_push_o       (c_push),
      .perf_o         (perf)
  );

  // op kinds at C
  logic c_front;
  logic c_load;
  logic c_miss;
  logic c_write;
  logic c_fill;
  logic alloc;
  idx_t alloc_index;
  idx_t fill_index;
  age_t wave_age;

  assign c_front = c_valid_q && c_op_q.src == SRC_FRONT && !c_op_q.illegal;
  assign c_load = c_front && c_op_q.op == OP_LOAD;
  assign c_miss = c_load && !c_hit_i;
  assign c_write = c_front && c_op_q.op inside {OP_STORE, OP_ATOMIC};
  assign c_fill = c_valid_q && c_op_q.src == SRC_FILL;
  assign alloc = c_push_valid && c_push.kind == LINK_READ;
  assign alloc_index = idx_t'(c_push.index);
  assign fill_index = idx_t'(c_op_q.link_index);
  assign wave_age = epoch_q - age_t'(c_wave_epoch_i);

  // MSHRs as the harness sees them: busy from the read request until the fill passes C, and
  // superseded once a write or a newer miss of the same line passes C
  logic     [Mshrs-1:0] busy_q;
  logic     [Mshrs-1:0] sent_q;
  logic     [Mshrs-1:0] superseded_q;
  logic     [Mshrs-1:0] line_q;
  ret_idx_t             slot_q       [Mshrs];
  logic     [ AgeW-1:0] age_q        [Mshrs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
    end else begin
      if (c_fill) busy_q[fill_index] <= 1'b0;
      if (a_valid_i && a_src_i == SRC_FILL) sent_q[idx_t'(a_fill_index_i)] <= 1'b0;
      if (alloc) begin
        busy_q[alloc_index] <= 1'b1;
        sent_q[alloc_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if ((c_write || alloc) && line_q[i] == c_op_q.line[0]) superseded_q[i] <= 1'b1;
      if (advance_i && age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
    end
    if (alloc) begin
      superseded_q[alloc_index] <= c_op_q.scope == SCOPE_SYS;
      line_q[alloc_index]       <= c_op_q.line[0];
      slot_q[alloc_index]       <= c_op_q.ret_slot;
      age_q[alloc_index]        <= '0;
    end
  end

  // the op one ahead at C
  logic       prev_valid_q;
  line_addr_t prev_line_q;
  logic       prev_open_alloc_q;
  idx_t       prev_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q      <= 1'b0;
      prev_open_alloc_q <= 1'b0;
    end else begin
      prev_valid_q      <= c_valid_q;
      prev_open_alloc_q <= alloc && c_op_q.scope != SCOPE_SYS;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_line_q  <= c_op_q.line;
    prev_index_q <= alloc_index;
  end

  // loads between their reservation at A and their decision at C
  logic [1:0] reserved;
  logic [IdxW:0] busy_count;

  always_comb begin
    reserved = 2'(t_valid_q && t_op_q.src == SRC_FRONT && t_op_q.op == OP_LOAD && !t_op_q.illegal)
        + 2'(c_load);
    busy_count = '0;
    for (int unsigned i = 0; i < Mshrs; i++) busy_count = busy_count + (IdxW + 1)'(busy_q[i]);
  end

  // the one installable MSHR of the line at C
  logic [Mshrs-1:0] live_match;
  logic [   IdxW:0] live_count;
  idx_t             live_index;

  always_comb begin
    live_index = '0;
    live_count = '0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      live_match[i] = busy_q[i] && !superseded_q[i] && line_q[i] == c_op_q.line[0];
      live_count = live_count + (IdxW + 1)'(live_match[i]);
      if (live_match[i]) live_index = idx_t'(i);
    end
  end

  // reset for the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // reset at the start and never again
    assume (rst_ni == !init_q);

    // A admits a load only while an MSHR can be reserved for it
    if (a_take) assume (avail && rst_ni);

    // the response buffer sends one fill per read request
    if (a_valid_i && a_src_i == SRC_FILL) assume (sent_q[idx_t'(a_fill_index_i)] && rst_ni);
    if (a_valid_i) assume (a_op_i inside {OP_LOAD, OP_STORE, OP_ATOMIC, OP_ACQUIRE, OP_RELEASE});
    if (a_valid_i) assume (a_scope_i != scope_e'(2'd3));
    assume (a_wave_i < wave_t'(Waves));

    // the epoch advances only for an acquire at C
    if (advance_i) assume (c_front && c_op_q.op == OP_ACQUIRE);

    // the epoch manager keeps every wave younger than the retire age
    assume (c_wave_epoch_i[MaxEpochW-1:EpochW] == '0);
    assume (wave_age < age_t'(RetireAge));

    if (rst_ni) begin
      // an MSHR is allocated only when free, and every miss merges or allocates
      if (alloc) assert (32'(alloc_index) < Mshrs && !busy_q[alloc_index]);
      if (c_miss) assert (c_merge != alloc);
      if (!c_miss) assert (!c_merge && !alloc);

      // an entry is freed exactly at its fill, and reservations match the free entries
      assert (u_mshr.valid_q == busy_q);
      assert (avail == (Mshrs - 32'(busy_count) > 32'(reserved)));

      // a merge joins the one installable MSHR of its line and waits on its slot
      if (c_merge) begin
        assert (live_count == 1);
        assert (c_merge_slot == slot_q[live_index]);
        assert (32'(age_q[live_index]) <= 32'(wave_age));
        assert (c_op_q.scope != SCOPE_SYS);
      end

      // a fill serves the slot of its primary and installs only if nothing superseded it
      if (c_fill) begin
        assert (c_fill_slot == slot_q[fill_index]);
        if (c_fill_open) assert (!superseded_q[fill_index] && 32'(age_q[fill_index]) < RetireAge);
      end

      // at most one open MSHR per line
      for (int unsigned i = 0; i < Mshrs; i++) begin
        for (int unsigned j = i + 1; j < Mshrs; j++) begin
          if (u_mshr.open_q[i] && u_mshr.open_q[j]) assert (u_mshr.line_q[i] != u_mshr.line_q[j]);
        end
      end

      // the entries hold what the harness recorded, and an entry is open exactly while it is
      // busy, not superseded and younger than the retire age
      for (int unsigned i = 0; i < Mshrs; i++) begin
        assert (u_mshr.open_q[i] == (busy_q[i] && !superseded_q[i] && 32'(age_q[i]) < RetireAge));
        if (sent_q[i]) assert (busy_q[i]);
        if (busy_q[i]) begin
          assert (u_mshr.line_q[i] == line_addr_t'(line_q[i]));
          assert (u_mshr.slot_q[i] == slot_q[i]);
          if (age_q[i] != '1) assert (age_t'(epoch_q - u_mshr.epoch_q[i]) == age_t'(age_q[i]));
        end
      end
      for (int unsigned i = 0; i < Mshrs; i++) begin
        for (int unsigned j = i + 1; j < Mshrs; j++) begin
          if (busy_q[i] && busy_q[j] && !superseded_q[i] && !superseded_q[j]) begin
            assert (line_q[i] != line_q[j]);
          end
        end
      end
      assert (32'(u_mshr.free_count_q) == Mshrs - 32'(busy_count));
      assert (32'(u_mshr.reserved_q) == 32'(reserved));

      // ops in flight carry the small lines, and a fill in flight is the only one of its entry
      if (t_valid_q) assert (t_op_q.line[LineAddrW-1:1] == '0);
      if (c_valid_q) assert (c_op_q.line[LineAddrW-1:1] == '0);
      if (t_valid_q && t_op_q.src == SRC_FILL) begin
        assert (busy_q[idx_t'(t_op_q.link_index)] && !sent_q[idx_t'(t_op_q.link_index)]);
        assert (32'(t_op_q.link_index) < Mshrs);
        assert (t_op_q.line == u_mshr.line_q[idx_t'(t_op_q.link_index)]);
      end
      if (c_fill)
        assert (busy_q[fill_index] && !sent_q[fill_index] && 32'(c_op_q.link_index) < Mshrs);
      if (t_valid_q && t_op_q.src == SRC_FILL && c_fill)
        assert (t_op_q.link_index != c_op_q.link_index);

      // the lookup made at T still holds at C, apart from the allocation just ahead
      assert (u_mshr.c_same_line_q == (c_valid_q && prev_valid_q && c_op_q.line == prev_line_q));
      assert (u_mshr.rec_alloc_q == prev_open_alloc_q);
      if (prev_open_alloc_q) begin
        assert (u_mshr.rec_index_q == prev_index_q);
        assert (u_mshr.rec_slot_q == slot_q[prev_index_q]);
        assert (u_mshr.rec_epoch_q == u_mshr.epoch_q[prev_index_q]);
      end
      for (int unsigned i = 0; i < Mshrs; i++) begin
        if (c_valid_q && u_mshr.open_q[i] && u_mshr.line_q[i] == c_op_q.line &&
            !(prev_open_alloc_q && prev_index_q == idx_t'(i))) begin
          assert (u_mshr.c_any_q && u_mshr.c_index_q == idx_t'(i));
        end
      end
      if (u_mshr.c_any_q && u_mshr.open_q[u_mshr.c_index_q]) begin
        assert (u_mshr.line_q[u_mshr.c_index_q] == c_op_q.line);
        assert (u_mshr.c_slot_q == u_mshr.slot_q[u_mshr.c_index_q]);
        assert (u_mshr.c_epoch_q == u_mshr.epoch_q[u_mshr.c_index_q]);
      end
    end
  end

endmodule
