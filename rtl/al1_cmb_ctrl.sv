`include "al1_assert.svh"

module al1_cmb_ctrl
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned DrainPatience = 16,
    localparam int unsigned EntryW = CmbEntries > 1 ? $clog2(CmbEntries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // entry reservation at A
    output logic avail_o,
    input  logic a_take_i,

    // stage T lookup
    input logic     t_valid_i,
    input pipe_op_t t_op_i,

    // stage C
    input  logic                    c_valid_i,
    input  pipe_op_t                c_op_i,
    input  logic                    c_inplace_i,
    input  logic        [Waves-1:0] phase_i,
    output logic                    c_push_valid_o,
    output outq_entry_t             c_push_o,
    output logic                    c_amo_push_valid_o,
    output outq_entry_t             c_amo_push_o,
    output logic                    c_join_o,

    // accumulate started at C
    output logic                        acc_start_o,
    output logic       [    EntryW-1:0] acc_entry_o,
    output byte_mask_t                  acc_prior_o,
    input  logic       [CmbEntries-1:0] acc_pending_i,

    // combining drain offered to A
    output logic     int_valid_o,
    output logic     int_urgent_o,
    input  logic     int_ready_i,
    output int_req_t int_o,

    // write-data mask read by the link
    input  logic [ LinkIdxW-1:0] wd_index_i,
    input  logic [LinkBeatW-1:0] wd_beat_i,
    output logic [   EntryW-1:0] wd_entry_o,
    output logic [LinkBytes-1:0] wd_mask_o,
    output logic                 wd_pending_o,
    input  logic                 wd_take_i,

    // link tag events
    input  logic                    sent_valid_i,
    input  link_tag_t               sent_tag_i,
    input  outq_entry_t             sent_entry_i,
    output logic        [Waves-1:0] sent_waves_o,
    output logic        [Waves-1:0] sent_phases_o,

    // returning atomics coming back through A
    input  logic       [LinkIdxW-1:0] a_ret_tag_i,
    output line_addr_t                a_ret_line_o,
    input  logic       [LinkIdxW-1:0] err_tag_i,
    output line_addr_t                err_line_o,
    output ret_idx_t                  c_ret_slot_o,
    output logic                      tag_free_o,
    output logic       [LinkIdxW-1:0] tag_free_index_o,

    input ctrl_t ctrl_i,

    output perf_event_t perf_o
);

  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned CountW = $clog2(CmbEntries + 1);
  localparam int unsigned BeatW = LinkBeats > 1 ? $clog2(LinkBeats) : 1;
  localparam int unsigned TagIdxW = WriteTags > 1 ? $clog2(WriteTags) : 1;
  localparam int unsigned AgeW = 16;
  localparam int unsigned InFlightW = 3;

  typedef enum logic [1:0] {
    CMB_FREE   = 2'd0,
    CMB_OPEN   = 2'd1,
    CMB_CLOSED = 2'd2,
    CMB_PUSHED = 2'd3
  } cmb_state_e;

  // entries
  cmb_state_e                  state_q             [CmbEntries];
  cmb_state_e                  state_d             [CmbEntries];
  cmb_state_e                  state_kept          [CmbEntries];
  line_addr_t                  line_q              [CmbEntries];
  amo_e                        amo_q               [CmbEntries];
  logic                        wide_q              [CmbEntries];
  byte_mask_t                  bytes_q             [CmbEntries];
  logic       [     Waves-1:0] waves_q             [CmbEntries];
  logic       [     Waves-1:0] phases_q            [CmbEntries];
  ret_idx_t                    slot_q              [CmbEntries];
  logic       [      AgeW-1:0] age_q               [CmbEntries];
  logic       [CmbEntries-1:0] older_q             [CmbEntries];
  logic       [    CountW-1:0] reserved_q;
  logic       [ InFlightW-1:0] drains_q;
  logic       [CmbEntries-1:0] match_q;
  logic       [CmbEntries-1:0] amo_match_q;

  // pushed entries in message order
  logic       [    EntryW-1:0] order_q             [CmbEntries];
  logic       [    EntryW-1:0] order_read_q;
  logic       [    EntryW-1:0] order_write_q;
  logic       [    CountW-1:0] order_count_q;
  logic       [    EntryW-1:0] send_slot;

  // write-data staging
  byte_mask_t                  stage_bytes_q;
  logic                        wd_first;

  // returning atomics by write tag
  line_addr_t                  tag_line_q          [ WriteTags];
  ret_idx_t                    tag_slot_q          [ WriteTags];

  // entry views
  logic       [CmbEntries-1:0] is_free;
  logic       [CmbEntries-1:0] is_open;
  logic       [CmbEntries-1:0] is_closed;
  logic       [CmbEntries-1:0] is_pushed;
  logic       [CmbEntries-1:0] is_stale;
  logic       [    CountW-1:0] free_count;
  logic       [    CountW-1:0] free_count_q;
  logic       [    CountW-1:0] closed_count;
  logic       [    EntryW-1:0] free_slot;
  logic       [    EntryW-1:0] oldest_open;
  logic       [    EntryW-1:0] oldest_closed;
  logic                        buffer_full;

  // stage C decode
  logic                        c_front;
  logic                        c_legal;
  logic                        c_atomic;
  logic                        c_reduce;
  logic                        c_remote;
  logic                        c_other;
  logic                        c_release;
  logic                        c_relflip;
  logic                        c_drain;
  logic       [     Waves-1:0] wave_onehot;
  logic       [CmbEntries-1:0] line_hit;
  logic       [CmbEntries-1:0] entry_fits;
  logic       [CmbEntries-1:0] fits_now;
  logic       [    EntryW-1:0] hit_slot;
  logic                        hit_any;
  logic                        hit_fits;
  logic                        merge;
  logic                        open_new;
  logic                        open_unless_inplace;
  logic                        push_hit;
  logic                        push_drain;
  logic       [    EntryW-1:0] push_slot;
  logic       [    EntryW-1:0] op_slot;
  logic       [CmbEntries-1:0] close_wave;

  assign wd_first = wd_take_i && wd_beat_i == '0;

  function automatic logic [EntryW-1:0] order_step(logic [EntryW-1:0] ptr, logic [1:0] step);
    logic [EntryW+1:0] sum;
    sum = (EntryW + 2)'(ptr) + (EntryW + 2)'(step);
    if (sum >= (EntryW + 2)'(CmbEntries)) sum = sum - (EntryW + 2)'(CmbEntries);
    return sum[EntryW-1:0];
  endfunction

  // entry views from flops
  always_comb begin
    free_count   = '0;
    closed_count = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      is_free[i]   = state_q[i] == CMB_FREE;
      is_open[i]   = state_q[i] == CMB_OPEN;
      is_closed[i] = state_q[i] == CMB_CLOSED;
      is_pushed[i] = state_q[i] == CMB_PUSHED;
      is_stale[i]  = is_closed[i] && age_q[i] > AgeW'(DrainPatience);
      free_count += CountW'(is_free[i]);  // for the FreeCountStale check only
      closed_count += CountW'(is_closed[i]);
    end

    free_slot = '0;
    for (int i = CmbEntries - 1; i >= 0; i--) begin
      if (is_free[i]) free_slot = EntryW'(i);
    end

    oldest_open   = '0;
    oldest_closed = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      if (is_open[i] && !(|(is_open & ~older_q[i] & ~(CmbEntries'(1) << i)))) begin
        oldest_open = EntryW'(i);
      end
      if (is_closed[i] && !(|(is_closed & ~older_q[i] & ~(CmbEntries'(1) << i)))) begin
        oldest_closed = EntryW'(i);
      end
    end
  end

  // The op at C gives its reservation back in this cycle, so a merge leaves room for the next
  // atomic at once. Without it, merges into one entry stall while the other entries are pushed.
  // The entry it may open is counted as if it did not run in place, because the in-place
  // decision comes from the tag lookup at C and is too late for the arbiter at A. The free
  // entries come from a register, because counting them from the entry states is too long a
  // path in front of the arbiter.
  assign avail_o = (CountW + 1)'(free_count_q) + (CountW + 1)'(c_atomic) >
      (CountW + 1)'(reserved_q) + (CountW + 1)'(open_unless_inplace);

  // Close the oldest open entry only while nothing else is on its way out, because a closed or
  // pushed entry frees a place without giving up more combining.
  assign buffer_full = free_count_q <= reserved_q && !(|is_closed) && !(|is_pushed) && |is_open;

  // stage C decode
  always_comb begin
    c_front   = c_valid_i && c_op_i.src == SRC_FRONT;
    c_legal   = c_front && !c_op_i.illegal;
    c_atomic  = c_legal && c_op_i.op == OP_ATOMIC;
    c_reduce  = c_atomic && !c_op_i.amo_return && !c_inplace_i;
    c_remote  = c_atomic && c_op_i.amo_return && !c_inplace_i;
    c_other   = c_legal && (c_op_i.op inside {OP_LOAD, OP_STORE} || (c_atomic && c_inplace_i));
    c_release = c_legal && c_op_i.op == OP_RELEASE;
    c_relflip = c_valid_i && c_op_i.src == SRC_RELFLIP;
    c_drain   = c_valid_i && c_op_i.src == SRC_CMB_DRAIN;

    for (int unsigned w = 0; w < Waves; w++) wave_onehot[w] = c_op_i.wave == wave_t'(w);

    // the line's unpushed entry, at most one
    line_hit = match_q & (is_open | is_closed);
    hit_any  = |line_hit;
    hit_slot = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      if (line_hit[i]) hit_slot = EntryW'(i);
    end
    hit_fits = is_open[hit_slot] && amo_q[hit_slot] == c_op_i.amo &&
        wide_q[hit_slot] == c_op_i.amo_wide;

    merge = c_reduce && hit_any && hit_fits;
    open_new = (c_reduce && !(hit_any && hit_fits)) || c_remote;
    // from the entries at once rather than through hit_slot, which is the same for a one-hot hit
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      entry_fits[i] = is_open[i] && amo_match_q[i];
      fits_now[i]   = amo_q[i] == c_op_i.amo && wide_q[i] == c_op_i.amo_wide;  // checks only
    end
    open_unless_inplace = c_atomic && (c_op_i.amo_return || !(|(line_hit & entry_fits)));
    push_hit = hit_any && (c_other || c_remote || (c_reduce && !hit_fits));
    push_drain = c_drain && |is_closed;
    push_slot = push_drain ? oldest_closed : hit_slot;
    op_slot = merge ? hit_slot : free_slot;

    c_join_o = open_new || (merge && !(|(waves_q[hit_slot] & wave_onehot)));

    for (int unsigned i = 0; i < CmbEntries; i++) begin
      close_wave[i] = (c_release || c_relflip) && is_open[i] && |(waves_q[i] & wave_onehot);
    end
  end

  // flush port: the line's entry ahead of the op's own message, or the drained entry
  always_comb begin
    c_push_valid_o    = push_hit || push_drain;
    c_push_o          = '0;
    c_push_o.kind     = LINK_REDUCE;
    c_push_o.line     = line_q[push_slot];
    c_push_o.index    = LinkIdxW'(push_slot);
    c_push_o.data_src = DATA_CMB;
    c_push_o.amo      = amo_q[push_slot];
    c_push_o.amo_wide = wide_q[push_slot];
  end

  // read port: a returning atomic's own message
  always_comb begin
    c_amo_push_valid_o    = c_remote;
    c_amo_push_o          = '0;
    c_amo_push_o.kind     = LINK_ATOMIC;
    c_amo_push_o.line     = c_op_i.line;
    c_amo_push_o.index    = LinkIdxW'(free_slot);
    c_amo_push_o.data_src = DATA_CMB;
    c_amo_push_o.amo      = c_op_i.amo;
    c_amo_push_o.amo_wide = c_op_i.amo_wide;
    c_amo_push_o.wave     = c_op_i.wave;
  end

  // entry states
  // The free of a sent entry is kept apart because it waits on the link's take, and the age, which
  // restarts on every other change, must not.
  always_comb begin
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      state_kept[i] = state_q[i];
      if (is_open[i] && (age_q[i] >= ctrl_i.cmb_timeout || close_wave[i])) begin
        state_kept[i] = CMB_CLOSED;
      end
      if (buffer_full && oldest_open == EntryW'(i)) state_kept[i] = CMB_CLOSED;
      if (open_new && free_slot == EntryW'(i)) state_kept[i] = c_remote ? CMB_PUSHED : CMB_OPEN;
      if ((push_hit || push_drain) && push_slot == EntryW'(i)) state_kept[i] = CMB_PUSHED;
      state_d[i] = wd_first && send_slot == EntryW'(i) ? CMB_FREE : state_kept[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= '0;
      free_count_q <= CountW'(CmbEntries);
      drains_q     <= '0;
      match_q      <= '0;
      amo_match_q  <= '0;
      for (int unsigned i = 0; i < CmbEntries; i++) begin
        state_q[i] <= CMB_FREE;
        age_q[i]   <= '0;
        older_q[i] <= '0;
      end
    end else begin
      reserved_q   <= reserved_q + CountW'(a_take_i) - CountW'(c_atomic);
      // an entry leaves FREE only when opened and comes back only on its first write beat
      free_count_q <= free_count_q + CountW'(wd_first) - CountW'(open_new);
      drains_q     <= drains_q + InFlightW'(int_ready_i) - InFlightW'(c_drain);

      // line and opcode match at T, seeing the entry opened by the op now at C
      for (int unsigned i = 0; i < CmbEntries; i++) begin
        if (open_new && free_slot == EntryW'(i)) begin
          match_q[i]     <= t_op_i.line == c_op_i.line;
          amo_match_q[i] <= t_op_i.amo == c_op_i.amo && t_op_i.amo_wide == c_op_i.amo_wide;
        end else begin
          match_q[i]     <= t_op_i.line == line_q[i];
          amo_match_q[i] <= t_op_i.amo == amo_q[i] && t_op_i.amo_wide == wide_q[i];
        end
      end

      // the age of a free entry is unused and restarts when the entry opens
      for (int unsigned i = 0; i < CmbEntries; i++) begin
        state_q[i] <= state_d[i];
        if (state_kept[i] != state_q[i]) age_q[i] <= '0;
        else if (age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
      end

      // age order, youngest on open
      if (open_new) begin
        for (int unsigned i = 0; i < CmbEntries; i++) begin
          older_q[free_slot][i] <= 1'b0;
          if (EntryW'(i) != free_slot) older_q[i][free_slot] <= 1'b1;
        end
      end
    end
  end

  // entry fields other than data
  always_ff @(posedge clk_i) begin
    if (open_new) begin
      line_q[free_slot]   <= c_op_i.line;
      amo_q[free_slot]    <= c_op_i.amo;
      wide_q[free_slot]   <= c_op_i.amo_wide;
      bytes_q[free_slot]  <= c_op_i.mask;
      waves_q[free_slot]  <= wave_onehot;
      phases_q[free_slot] <= phase_i;
      slot_q[free_slot]   <= c_op_i.ret_slot;
    end
    if (merge) begin
      bytes_q[hit_slot] <= bytes_q[hit_slot] | c_op_i.mask;
      if (c_join_o) begin
        waves_q[hit_slot]  <= waves_q[hit_slot] | wave_onehot;
        phases_q[hit_slot] <= (phases_q[hit_slot] & ~wave_onehot) | (phase_i & wave_onehot);
      end
    end
    if (sent_valid_i && sent_entry_i.kind == LINK_ATOMIC) begin
      tag_line_q[sent_tag_i[TagIdxW-1:0]] <= sent_entry_i.line;
      tag_slot_q[sent_tag_i[TagIdxW-1:0]] <= slot_q[sent_entry_i.index[EntryW-1:0]];
    end
  end

  // accumulate: decided at C, entry read at D, combined and written at E
  assign acc_start_o      = merge || open_new;
  assign acc_entry_o      = op_slot;
  assign acc_prior_o      = merge ? bytes_q[hit_slot] : '0;

  // returning atomics
  assign a_ret_line_o     = tag_line_q[a_ret_tag_i[TagIdxW-1:0]];
  assign err_line_o       = tag_line_q[err_tag_i[TagIdxW-1:0]];
  assign c_ret_slot_o     = tag_slot_q[c_op_i.link_index[TagIdxW-1:0]];
  assign tag_free_o       = c_valid_i && c_op_i.src == SRC_AMORET;
  assign tag_free_index_o = c_op_i.link_index;

  // pushed entries in message order
  // The link sends write data in request order, and its requests leave in push order, so the oldest
  // pushed entry is the one it reads next. The read is then selected from flops here rather than by
  // the link's index, which would make the link's wait on a data-pending entry a round trip through
  // this unit.
  logic [1:0] order_pushes;

  assign order_pushes = 2'(c_push_valid_o) + 2'(c_amo_push_valid_o);
  assign send_slot = order_q[order_read_q];
  assign wd_entry_o = send_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
      for (int unsigned i = 0; i < CmbEntries; i++) order_q[i] <= '0;
    end else begin
      if (c_push_valid_o) order_q[order_write_q] <= push_slot;
      if (c_amo_push_valid_o) begin
        order_q[order_step(order_write_q, 2'(c_push_valid_o))] <= free_slot;
      end
      order_write_q <= order_step(order_write_q, order_pushes);
      order_read_q  <= order_step(order_read_q, 2'(wd_first));
      order_count_q <= order_count_q + CountW'(order_pushes) - CountW'(wd_first);
    end
  end

  // write-data mask by link beat
  // The first beat comes from the entry, whose mask is then copied into the staging register and
  // freed, so the entry is reused while the rest is sent.
  always_comb begin
    logic [LinkBeats-1:0][LinkBytes-1:0] masks;
    masks = wd_beat_i == '0 ? bytes_q[send_slot] : stage_bytes_q;
    wd_mask_o = masks[wd_beat_i[BeatW-1:0]];
    wd_pending_o = wd_beat_i == '0 && acc_pending_i[send_slot];
  end

  always_ff @(posedge clk_i) begin
    if (wd_first) stage_bytes_q <= bytes_q[send_slot];
  end

  // tracking copy of the sent entry
  assign sent_waves_o  = waves_q[sent_entry_i.index[EntryW-1:0]];
  assign sent_phases_o = phases_q[sent_entry_i.index[EntryW-1:0]];

  // combining drain, offered from flops
  // The request for the next cycle counts the entries that are certain to be closed then, which are
  // those closed or closing now and not pushed by the operation at C. An entry that closes while an
  // operation at C meets its line is left out for one cycle, because whether that operation pushes
  // it depends on the in-place decision. The drain at C still pushes whatever entry is oldest and
  // closed by then.
  localparam int unsigned DrainCountW = (CountW > InFlightW ? CountW : InFlightW) + 1;

  logic                         c_pushes_line;
  logic       [ CmbEntries-1:0] closing;
  logic       [ CmbEntries-1:0] closed_next;
  logic       [ CmbEntries-1:0] stale_next;
  logic       [     CountW-1:0] closed_next_count;
  logic       [     EntryW-1:0] drain_slot;
  logic       [DrainCountW-1:0] drain_have;
  logic                         drain_stay;
  logic                         drain_taken;
  logic                         drain_next;
  logic                         drain_urgent;
  logic                         drain_valid_q;
  logic                         drain_urgent_q;
  line_addr_t                   drain_line_q;

  always_comb begin
    c_pushes_line = c_legal && c_op_i.op inside {OP_LOAD, OP_STORE, OP_ATOMIC};
    closed_next_count = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      closing[i] = is_open[i] && (age_q[i] >= ctrl_i.cmb_timeout || close_wave[i] ||
                                  (buffer_full && oldest_open == EntryW'(i)));
      closed_next[i] = (is_closed[i] || closing[i]) && !(c_pushes_line && line_hit[i]) &&
          !(push_drain && oldest_closed == EntryW'(i));
      stale_next[i] = closed_next[i] && is_closed[i] && age_q[i] >= AgeW'(DrainPatience);
      closed_next_count += CountW'(closed_next[i]);
    end

    drain_slot = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      if (closed_next[i] && !(|(closed_next & ~older_q[i] & ~(CmbEntries'(1) << i)))) begin
        drain_slot = EntryW'(i);
      end
    end

    // drains in flight next cycle are drains_q, less the one at C, plus the one taken now
    drain_have   = DrainCountW'(closed_next_count) + DrainCountW'(c_drain);
    drain_stay   = drain_have > DrainCountW'(drains_q);
    drain_taken  = drain_have > DrainCountW'(drains_q) + DrainCountW'(1);
    drain_next   = int_ready_i ? drain_taken : drain_stay;
    // a full buffer is judged on this cycle's counts, so its urgency can lag by one cycle
    drain_urgent = |stale_next || free_count_q <= reserved_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q  <= 1'b0;
      drain_urgent_q <= 1'b0;
    end else begin
      drain_valid_q  <= drain_next;
      drain_urgent_q <= drain_next && drain_urgent;
    end
  end

  // a closed entry keeps its line until it is freed
  always_ff @(posedge clk_i) begin
    drain_line_q <= line_q[drain_slot];
  end

  assign int_valid_o  = drain_valid_q;
  assign int_urgent_o = drain_urgent_q;

  always_comb begin
    int_o      = '0;
    int_o.src  = SRC_CMB_DRAIN;
    int_o.line = drain_line_q;
    int_o.set  = drain_line_q[SetW-1:0];
  end

  // events
  perf_event_t perf_d;
  perf_event_t perf_q;

  always_comb begin
    logic [5:0] lanes;
    lanes = '0;
    for (int unsigned k = 0; k < LineWords; k++) begin
      if (c_op_i.amo_wide) begin
        if (k % 2 == 0 && |c_op_i.mask[4*k+:8]) lanes = lanes + 6'd1;
      end else begin
        if (|c_op_i.mask[4*k+:4]) lanes = lanes + 6'd1;
      end
    end
    perf_d                = '0;
    perf_d.lanes_combined = merge ? lanes : '0;
    perf_d.reduce_sent    = sent_valid_i && sent_entry_i.kind == LINK_REDUCE;
  end

  // The events are registered to keep the merge decision at C off the counter adders of the
  // register block, so these two counters lag the others by one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf_o = perf_q;

  logic unused_inputs;
  assign unused_inputs = ^{t_valid_i, t_op_i, c_op_i, ctrl_i, wd_index_i,
                           sent_tag_i, sent_entry_i, a_ret_tag_i, err_tag_i};

  // checks
  logic              line_dup;
  logic [CountW-1:0] pushed_count;
  logic              drain_exact_q;
  logic [EntryW-1:0] drain_slot_q;

  always_comb begin
    pushed_count = '0;
    for (int unsigned i = 0; i < CmbEntries; i++) pushed_count += CountW'(is_pushed[i]);
  end

  // the request is the count of closed entries exactly unless a closing entry met the op at C
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_exact_q <= 1'b0;
      drain_slot_q  <= '0;
    end else begin
      drain_exact_q <= !(c_pushes_line && |(closing & line_hit));
      drain_slot_q  <= drain_slot;
    end
  end

  always_comb begin
    line_dup = 1'b0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      for (int unsigned j = i + 1; j < CmbEntries; j++) begin
        if ((is_open[i] || is_closed[i]) && (is_open[j] || is_closed[j]) &&
            line_q[i] == line_q[j]) begin
          line_dup = 1'b1;
        end
      end
    end
  end

  `AL1_ASSERT_NEVER(OneUnpushedPerLine, line_dup)
  `AL1_ASSERT_NEVER(LineHitNotUnique, c_legal && !$onehot0(line_hit))
  `AL1_ASSERT_NEVER(OpenWithoutFree, open_new && !(|is_free))
  `AL1_ASSERT_NEVER(OpenBeyondEstimate, open_new && !open_unless_inplace)
  `AL1_ASSERT_NEVER(ReservedBeyondFree, reserved_q > free_count)
  `AL1_ASSERT_NEVER(FreeCountStale, free_count_q != free_count)
  `AL1_ASSERT_NEVER(FitStale, c_atomic && |(line_hit & (fits_now ^ amo_match_q)))
  `AL1_ASSERT_NEVER(TakeWithoutAvail, a_take_i && !avail_o)
  `AL1_ASSERT_NEVER(AtomicWithoutReserve, c_atomic && reserved_q == '0)
  `AL1_ASSERT_NEVER(DrainUnderflow, c_drain && drains_q == '0)
  `AL1_ASSERT_NEVER(DrainsOverflow, int_ready_i && drains_q == '1)
  `AL1_ASSERT_NEVER(ReadyWithoutValid, int_ready_i && !int_valid_o)
  `AL1_ASSERT(DrainNamesClosed,
              int_ready_i |-> is_closed[drain_slot_q] && drain_line_q == line_q[drain_slot_q])
  `AL1_ASSERT(DrainWithinClosed, int_valid_o |-> closed_count > CountW'(drains_q))
  `AL1_ASSERT(DrainExact, drain_exact_q |-> int_valid_o == (closed_count > CountW'(drains_q)))
  `AL1_ASSERT(DrainUrgentWhenStale, int_valid_o && |is_stale |-> int_urgent_o)
  `AL1_ASSERT(DrainUrgentValid, int_urgent_o |-> int_valid_o)
  `AL1_ASSERT_NEVER(MergeIntoClosed, merge && !is_open[hit_slot])
  `AL1_ASSERT_NEVER(PushOfPushed,
                    (push_hit || push_drain) && !(is_open[push_slot] || is_closed[push_slot]))
  `AL1_ASSERT(WdTakeOnPushed,
              wd_first |-> 32'(wd_index_i) < CmbEntries && is_pushed[wd_index_i[EntryW-1:0]])
  `AL1_ASSERT(WdTakeInOrder, wd_first |-> order_count_q != '0 && wd_index_i == LinkIdxW'(send_slot))
  `AL1_ASSERT(OrderHoldsPushed, order_count_q == pushed_count)
  `AL1_ASSERT(OrderHeadPushed, order_count_q != '0 |-> is_pushed[send_slot])
  `AL1_ASSERT_NEVER(WdTakeWhilePending, wd_take_i && wd_pending_o)
  `AL1_ASSERT(
      SentOnPushed,
      sent_valid_i && sent_entry_i.data_src == DATA_CMB |-> 32'(sent_entry_i.index) < CmbEntries && is_pushed[sent_entry_i.index[EntryW-1:0]])
  `AL1_ASSERT_KNOWN(PushValidKnown, c_push_valid_o)
  `AL1_ASSERT_KNOWN(AmoPushValidKnown, c_amo_push_valid_o)
  `AL1_ASSERT_KNOWN(IntValidKnown, int_valid_o)
  `AL1_ASSERT_INIT(EntriesInRange, CmbEntries >= 2 && CmbEntries <= 32)
  `AL1_ASSERT_INIT(TagsInRange, WriteTags <= (1 << LinkIdxW))
  `AL1_ASSERT_INIT(LinkBeatsLegal, LinkBeats * LinkBytes == LineBytes && LinkBeats <= MaxLinkBeats)

endmodule
