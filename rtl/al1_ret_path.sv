`include "al1_assert.svh"

module al1_ret_path
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned RetSlots = 80,
    parameter int unsigned RetEntries = 96,
    parameter int unsigned Banks = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // reservation at A
    output logic       avail_o,
    input  logic       a_take_i,
    input  wave_t      a_wave_i,
    input  lane_mask_t a_lanes_i,
    output ret_idx_t   a_entry_o,
    output ret_idx_t   a_slot_o,

    // merge at C
    input logic     c_valid_i,
    input pipe_op_t c_op_i,
    input logic     c_merge_i,
    input ret_idx_t c_merge_slot_i,

    // slot write at E
    input logic       e_slot_valid_i,
    input ret_idx_t   e_slot_i,
    input line_data_t e_slot_data_i,
    input logic       e_slot_error_i,

    // response port
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o
);

  // waves at or above Waves share one extra list, so illegal loads still return in order
  localparam int unsigned Lists = Waves < MaxWaves ? Waves + 1 : Waves;
  localparam int unsigned ListW = $clog2(Lists);
  localparam int unsigned EntryW = $clog2(RetEntries);
  localparam int unsigned SlotW = $clog2(RetSlots);
  localparam int unsigned RefW = $clog2(RetEntries + 1);

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ListW-1:0] list_t;
  typedef logic [RefW-1:0] refs_t;

  typedef struct packed {
    wave_t      wave;
    lane_mask_t lanes;
  } entry_word_t;

  localparam int unsigned ViewW = SlotW + EntryW + 1 + 1;

  localparam int unsigned TreeSize = 1 << RetIdxW;

  // lowest set bit, as a tree of two-way selects
  function automatic logic [RetIdxW-1:0] first_one(logic [TreeSize-1:0] vector);
    logic [TreeSize-1:0] found;
    logic [ RetIdxW-1:0] index [TreeSize];
    found = vector;
    for (int unsigned i = 0; i < TreeSize; i++) begin
      index[i] = '0;
    end
    for (int unsigned level = 0; level < RetIdxW; level++) begin
      for (int unsigned i = 0; i < (TreeSize >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1] | RetIdxW'(1 << level);
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return index[0];
  endfunction

  function automatic list_t list_of(wave_t wave);
    return 32'(wave) < Waves ? list_t'(wave) : list_t'(Lists - 1);
  endfunction

  // entries
  logic [RetEntries-1:0] entry_free_q;
  logic [RetEntries-1:0] entry_live_q;
  logic [RetEntries-1:0] entry_head_q;
  logic [RetEntries-1:0] entry_ready_q;
  logic [RetEntries-1:0] entry_error_q;
  logic [RetEntries-1:0] entry_has_next_q;
  entry_t entry_next_q[RetEntries];
  slot_t entry_slot_q[RetEntries];

  // slots
  logic [RetSlots-1:0] slot_free_q;
  logic [RetSlots-1:0] slot_ready_q;
  logic [RetSlots-1:0] slot_error_q;
  refs_t slot_refs_q[RetSlots];

  // per-wave lists
  logic [Lists-1:0] list_busy_q;
  entry_t list_tail_q[Lists];

  // allocation
  entry_t entry_cand_q;
  slot_t slot_cand_q;
  logic avail_q;
  logic [RetEntries-1:0] entry_cand_onehot;
  logic [RetSlots-1:0] slot_cand_onehot;
  logic [RetEntries-1:0] entry_free_rest;
  logic [RetSlots-1:0] slot_free_rest;

  // append, one cycle after the take
  logic app_valid_q;
  entry_t app_entry_q;
  slot_t app_slot_q;
  wave_t app_wave_q;
  lane_mask_t app_lanes_q;
  logic [RetEntries-1:0] app_onehot_q;
  entry_word_t app_word;
  list_t app_list;
  entry_t app_tail;
  logic app_first;
  logic app_links;

  // merge at C
  logic merge;
  entry_t merge_entry;
  slot_t merge_slot;
  slot_t merge_own_slot;
  logic merge_ready;
  logic merge_error;
  slot_t write_slot;

  // choose
  logic [RetEntries-1:0] choice;
  logic [RetEntries-1:0] choice_upper;
  logic [RetEntries-1:0] rr_upper_q;
  logic choose;
  entry_t first_upper;
  entry_t first_any;
  entry_t chosen_entry;
  logic [RetEntries-1:0] chosen_onehot;
  logic [ViewW-1:0] entry_view[RetEntries];
  logic [ViewW-1:0] chosen_view;
  slot_t chosen_slot;
  entry_t chosen_next;
  logic chosen_has_next;
  logic chosen_error;
  logic chosen_links;

  // issue of the chosen head, popped and read when the read stage can take it
  logic i_valid_q;
  entry_t i_entry_q;
  slot_t i_slot_q;
  entry_t i_next_q;
  logic i_has_next_q;
  entry_word_t i_word;
  list_t i_list;
  logic i_error_q;
  logic [RetEntries-1:0] i_onehot_q;
  logic [RetEntries-1:0] i_next_onehot_q;
  logic i_load;
  logic fire;
  logic [RetSlots-1:0] slot_dec;
  logic [RetSlots-1:0] slot_last;

  // read and present
  logic r_valid_q;
  wave_t r_wave_q;
  lane_mask_t r_lanes_q;
  logic r_error_q;
  line_data_t slot_rdata;
  line_data_t r_data_masked;
  logic p_free;
  logic p_valid_q;
  rsp_t p_rsp_q;

  function automatic logic [RetEntries-1:0] entry_onehot(entry_t entry);
    logic [RetEntries-1:0] onehot;
    onehot = '0;
    onehot[entry] = 1'b1;
    return onehot;
  endfunction

  // allocation candidates
  always_comb begin
    entry_cand_onehot = '0;
    entry_cand_onehot[entry_cand_q] = 1'b1;
    slot_cand_onehot = '0;
    slot_cand_onehot[slot_cand_q] = 1'b1;
  end

  assign entry_free_rest = entry_free_q & ~entry_cand_onehot;
  assign slot_free_rest  = slot_free_q & ~slot_cand_onehot;

  // the next candidates look only at registered free bits, so a_take_i picks between two
  // precomputed results and frees of this cycle are seen one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_cand_q <= '0;
      slot_cand_q  <= '0;
      avail_q      <= 1'b1;
    end else if (a_take_i) begin
      entry_cand_q <= entry_t'(first_one(TreeSize'(entry_free_rest)));
      slot_cand_q  <= slot_t'(first_one(TreeSize'(slot_free_rest)));
      avail_q      <= |entry_free_rest && |slot_free_rest;
    end else begin
      entry_cand_q <= entry_t'(first_one(TreeSize'(entry_free_q)));
      slot_cand_q  <= slot_t'(first_one(TreeSize'(slot_free_q)));
      avail_q      <= |entry_free_q && |slot_free_q;
    end
  end

  assign avail_o   = avail_q;
  assign a_entry_o = ret_idx_t'(entry_cand_q);
  assign a_slot_o  = ret_idx_t'(slot_cand_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_valid_q <= 1'b0;
    end else begin
      app_valid_q <= a_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_take_i) begin
      app_entry_q  <= entry_cand_q;
      app_slot_q   <= slot_cand_q;
      app_wave_q   <= a_wave_i;
      app_lanes_q  <= a_lanes_i;
      app_onehot_q <= entry_cand_onehot;
    end
  end

  // append to the wave list, which counts as empty if its last entry is popped in this cycle
  assign app_list = list_of(app_wave_q);
  assign app_tail = list_tail_q[app_list];
  assign app_first = !list_busy_q[app_list] || (fire && i_list == app_list && !i_has_next_q);
  assign app_links = app_valid_q && !app_first;

  // merge of a secondary miss
  assign merge = c_valid_i && c_op_i.src == SRC_FRONT && c_op_i.op == OP_LOAD && c_merge_i;
  assign merge_entry = entry_t'(c_op_i.ret_entry);
  assign merge_slot = slot_t'(c_merge_slot_i);
  assign merge_own_slot = slot_t'(c_op_i.ret_slot);
  assign write_slot = slot_t'(e_slot_i);
  assign merge_ready = slot_ready_q[merge_slot] || (e_slot_valid_i && write_slot == merge_slot);
  assign merge_error = e_slot_valid_i && write_slot == merge_slot ? e_slot_error_i :
                       slot_error_q[merge_slot];

  // round-robin choice over the ready list heads, one cycle ahead of the pop
  // The successor of the head being issued counts as a head, so one wave can return on every cycle.
  assign choice = (entry_head_q | i_next_onehot_q) & entry_ready_q & ~i_onehot_q;
  assign choice_upper = choice & rr_upper_q;
  assign choose = |choice;

  assign first_upper = entry_t'(first_one(TreeSize'(choice_upper)));
  assign first_any = entry_t'(first_one(TreeSize'(choice)));
  assign chosen_entry = |choice_upper ? first_upper : first_any;
  assign chosen_onehot = entry_onehot(chosen_entry);

  for (genvar e = 0; e < RetEntries; e++) begin : g_entry_view
    assign entry_view[e] = {
      entry_slot_q[e], entry_next_q[e], entry_has_next_q[e], entry_error_q[e]
    };
  end

  for (genvar b = 0; b < ViewW; b++) begin : g_view_bit
    logic [RetEntries-1:0] column;

    for (genvar e = 0; e < RetEntries; e++) begin : g_column
      assign column[e] = entry_view[e][b];
    end

    assign chosen_view[b] = |(chosen_onehot & column);
  end

  assign {chosen_slot, chosen_next, chosen_has_next, chosen_error} = chosen_view;

  // an append in this cycle links a new entry behind the chosen one
  assign chosen_links = app_links && app_tail == chosen_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_upper_q <= '1;
    end else if (i_load) begin
      for (int unsigned e = 0; e < RetEntries; e++) begin
        rr_upper_q[e] <= entry_t'(e) > chosen_entry;
      end
    end
  end

  // issue stage
  assign p_free = !p_valid_q || rsp_ready_i;
  assign fire   = i_valid_q && (!r_valid_q || p_free);
  assign i_load = choose && (!i_valid_q || fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_valid_q       <= 1'b0;
      i_onehot_q      <= '0;
      i_next_onehot_q <= '0;
    end else if (i_load) begin
      i_valid_q  <= 1'b1;
      i_onehot_q <= chosen_onehot;
      if (chosen_links) begin
        i_next_onehot_q <= app_onehot_q;
      end else if (chosen_has_next) begin
        i_next_onehot_q <= entry_onehot(chosen_next);
      end else begin
        i_next_onehot_q <= '0;
      end
    end else if (fire) begin
      i_valid_q       <= 1'b0;
      i_onehot_q      <= '0;
      i_next_onehot_q <= '0;
    end else if (i_valid_q && app_links && app_tail == i_entry_q) begin
      i_next_onehot_q <= app_onehot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_has_next_q <= 1'b0;
    end else if (i_load) begin
      i_has_next_q <= chosen_has_next || chosen_links;
    end else if (i_valid_q && !fire && app_links && app_tail == i_entry_q) begin
      i_has_next_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i_load) begin
      i_entry_q <= chosen_entry;
      i_slot_q  <= chosen_slot;
      i_next_q  <= chosen_links ? app_entry_q : chosen_next;
      i_error_q <= chosen_error;
    end else if (i_valid_q && app_links && app_tail == i_entry_q) begin
      i_next_q <= app_entry_q;
    end
  end

  // The lane masks and waves of the entries are read with the choice, and the RAM output takes
  // the place of issue registers. It holds while the issue stage waits.
  assign app_word.wave  = app_wave_q;
  assign app_word.lanes = app_lanes_q;

  al1_ram_1r1w #(
      .Depth(RetEntries),
      .Width($bits(entry_word_t))
  ) u_entries (
      .clk_i,
      .re_i   (i_load),
      .raddr_i(chosen_entry),
      .rdata_o(i_word),
      .we_i   (app_valid_q),
      .waddr_i(app_entry_q),
      .wdata_i(app_word)
  );

  assign i_list = list_of(i_word.wave);

  // slot references dropped by the pop
  always_comb begin
    slot_dec  = '0;
    slot_last = '0;
    for (int unsigned s = 0; s < RetSlots; s++) begin
      slot_dec[s]  = fire && i_slot_q == slot_t'(s);
      slot_last[s] = slot_dec[s] && slot_refs_q[s] == refs_t'(1);
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_free_q     <= '1;
      entry_live_q     <= '0;
      entry_head_q     <= '0;
      entry_ready_q    <= '0;
      entry_has_next_q <= '0;
    end else begin
      for (int unsigned e = 0; e < RetEntries; e++) begin
        if (a_take_i && entry_cand_q == entry_t'(e)) begin
          entry_free_q[e] <= 1'b0;
        end

        // slot written at E
        if (e_slot_valid_i && entry_live_q[e] && entry_slot_q[e] == write_slot) begin
          entry_ready_q[e] <= 1'b1;
        end

        if (merge && merge_entry == entry_t'(e)) begin
          entry_ready_q[e] <= merge_ready;
        end

        if (app_valid_q && app_onehot_q[e]) begin
          entry_live_q[e]     <= 1'b1;
          entry_head_q[e]     <= app_first;
          entry_ready_q[e]    <= 1'b0;
          entry_has_next_q[e] <= 1'b0;
        end
        if (app_links && app_tail == entry_t'(e)) begin
          entry_has_next_q[e] <= 1'b1;
        end

        // pop
        if (fire && i_next_onehot_q[e]) begin
          entry_head_q[e] <= 1'b1;
        end
        if (fire && i_onehot_q[e]) begin
          entry_free_q[e]     <= 1'b1;
          entry_live_q[e]     <= 1'b0;
          entry_head_q[e]     <= 1'b0;
          entry_ready_q[e]    <= 1'b0;
          entry_has_next_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < RetEntries; e++) begin
      if (e_slot_valid_i && entry_live_q[e] && entry_slot_q[e] == write_slot) begin
        entry_error_q[e] <= e_slot_error_i;
      end
      if (merge && merge_entry == entry_t'(e)) begin
        entry_slot_q[e]  <= merge_slot;
        entry_error_q[e] <= merge_error;
      end
      if (app_valid_q && app_onehot_q[e]) begin
        entry_slot_q[e] <= app_slot_q;
      end
      if (app_links && app_tail == entry_t'(e)) begin
        entry_next_q[e] <= app_entry_q;
      end
    end
  end

  // list state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_busy_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lists; l++) begin
        if (fire && i_list == list_t'(l) && !i_has_next_q) begin
          list_busy_q[l] <= 1'b0;
        end
        if (app_valid_q && app_list == list_t'(l)) begin
          list_busy_q[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_q) begin
      list_tail_q[app_list] <= app_entry_q;
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q  <= '1;
      slot_ready_q <= '0;
      for (int unsigned s = 0; s < RetSlots; s++) begin
        slot_refs_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < RetSlots; s++) begin
        if (a_take_i && slot_cand_q == slot_t'(s)) begin
          slot_free_q[s] <= 1'b0;
        end

        if (e_slot_valid_i && write_slot == slot_t'(s)) begin
          slot_ready_q[s] <= 1'b1;
        end

        if (app_valid_q && app_slot_q == slot_t'(s)) begin
          slot_refs_q[s]  <= refs_t'(1);
          slot_ready_q[s] <= 1'b0;
        end else if (merge && merge_own_slot == slot_t'(s)) begin
          slot_refs_q[s] <= '0;
          slot_free_q[s] <= 1'b1;
        end else if (merge && merge_slot == slot_t'(s)) begin
          slot_refs_q[s] <= slot_refs_q[s] + 1'b1;
        end else if (slot_dec[s]) begin
          slot_refs_q[s] <= slot_refs_q[s] - 1'b1;
        end

        if (slot_last[s]) begin
          slot_free_q[s]  <= 1'b1;
          slot_ready_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_slot_valid_i) begin
      slot_error_q[write_slot] <= e_slot_error_i;
    end
  end

  // return data slots, read from the registered issue slot
  al1_ram_1r1w #(
      .Depth(RetSlots),
      .Width(LineBits)
  ) u_slots (
      .clk_i,
      .re_i   (fire),
      .raddr_i(i_slot_q),
      .rdata_o(slot_rdata),
      .we_i   (e_slot_valid_i),
      .waddr_i(write_slot),
      .wdata_i(e_slot_data_i)
  );

  // read stage, with the slot data held on the RAM output until the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= fire || (r_valid_q && !p_free);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      r_wave_q  <= i_word.wave;
      r_lanes_q <= i_word.lanes;
      r_error_q <= i_error_q;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < LineWords; k++) begin
      r_data_masked[32*k+:32] = r_lanes_q[k] && !r_error_q ? slot_rdata[32*k+:32] : '0;
    end
  end

  // present stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else if (r_valid_q && p_free) begin
      p_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      p_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q && p_free) begin
      p_rsp_q.wave  <= r_wave_q;
      p_rsp_q.data  <= r_data_masked;
      p_rsp_q.lanes <= r_lanes_q;
      p_rsp_q.error <= r_error_q;
    end
  end

  assign rsp_valid_o = p_valid_q;
  assign rsp_o = p_rsp_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    c_op_i.scope,
    c_op_i.amo,
    c_op_i.amo_wide,
    c_op_i.amo_return,
    c_op_i.illegal,
    c_op_i.cause,
    c_op_i.wave,
    c_op_i.line,
    c_op_i.mask,
    c_op_i.link_index,
    c_op_i.rsp_line,
    c_op_i.rsp_error,
    c_op_i.ret_entry,
    c_op_i.ret_slot,
    c_merge_slot_i,
    e_slot_i
  };

  // reservation handshake
  `AL1_ASSERT_KNOWN(TakeKnown, a_take_i)
  `AL1_ASSERT_KNOWN(SlotWriteKnown, e_slot_valid_i)
  `AL1_ASSERT_KNOWN(RspReadyKnown, rsp_ready_i)
  `AL1_ASSERT(TakeNeedsAvail, a_take_i |-> avail_o)
  `AL1_ASSERT(TakeIsFree, a_take_i |-> entry_free_q[entry_cand_q] && slot_free_q[slot_cand_q])
  `AL1_ASSERT(AvailMeansFree, avail_o |-> entry_free_q[entry_cand_q] && slot_free_q[slot_cand_q])

  // merge of a secondary miss
  `AL1_ASSERT(MergeEntryInRange, merge |-> 32'(c_op_i.ret_entry) < RetEntries)
  `AL1_ASSERT(MergeOwnInRange, merge |-> 32'(c_op_i.ret_slot) < RetSlots)
  `AL1_ASSERT(MergeSlotInRange, merge |-> 32'(c_merge_slot_i) < RetSlots)
  `AL1_ASSERT(MergeEntryLive, merge |-> entry_live_q[merge_entry] && !entry_ready_q[merge_entry])
  `AL1_ASSERT(MergeOwnSlot, merge |-> entry_slot_q[merge_entry] == merge_own_slot)
  `AL1_ASSERT(MergeOwnSlotSingle, merge |-> slot_refs_q[merge_own_slot] == refs_t'(1))
  `AL1_ASSERT(MergeSlotPending, merge |-> !slot_free_q[merge_slot] && !slot_ready_q[merge_slot])
  `AL1_ASSERT(MergeSlotHeld, merge |-> slot_refs_q[merge_slot] != '0)
  `AL1_ASSERT(MergeSlotOther, merge |-> merge_slot != merge_own_slot)
  `AL1_ASSERT_NEVER(MergeRefsOverflow, merge && slot_refs_q[merge_slot] == refs_t'(RetEntries))

  // slot writes
  `AL1_ASSERT(SlotWriteInRange, e_slot_valid_i |-> 32'(e_slot_i) < RetSlots)
  `AL1_ASSERT(SlotWriteOwned,
              e_slot_valid_i |-> !slot_free_q[write_slot] && !slot_ready_q[write_slot])
  `AL1_ASSERT_NEVER(SlotWriteBeforeAppend,
                    e_slot_valid_i && app_valid_q && app_slot_q == write_slot)

  // choice and issue
  `AL1_ASSERT(ChosenIsCandidate, choose |-> choice[chosen_entry])
  `AL1_ASSERT(ChosenUpperFirst, |choice_upper |-> rr_upper_q[chosen_entry])
  `AL1_ASSERT(IssueIsHead, i_valid_q |-> entry_live_q[i_entry_q] && entry_head_q[i_entry_q])
  `AL1_ASSERT(IssueIsReady, i_valid_q |-> entry_ready_q[i_entry_q])
  `AL1_ASSERT(IssueOnehot, i_valid_q |-> i_onehot_q == entry_onehot(i_entry_q))
  `AL1_ASSERT(IssueIdle, !i_valid_q |-> i_onehot_q == '0 && i_next_onehot_q == '0)
  `AL1_ASSERT(IssueSlot, i_valid_q |-> i_slot_q == entry_slot_q[i_entry_q])
  `AL1_ASSERT(IssueHasNext, i_valid_q |-> i_has_next_q == entry_has_next_q[i_entry_q])
  `AL1_ASSERT(IssueNext, i_valid_q && i_has_next_q |-> i_next_q == entry_next_q[i_entry_q])
  `AL1_ASSERT(IssueNextOnehot, i_valid_q && i_has_next_q |-> $onehot(i_next_onehot_q))
  `AL1_ASSERT(IssueNextPoints, i_valid_q && i_has_next_q |-> i_next_onehot_q[i_next_q])
  `AL1_ASSERT(IssueNoNext, i_valid_q && !i_has_next_q |-> i_next_onehot_q == '0)
  `AL1_ASSERT(IssueNextLive, i_valid_q && i_has_next_q |-> entry_live_q[i_next_q])
  `AL1_ASSERT(IssueNextNotHead, i_valid_q && i_has_next_q |-> !entry_head_q[i_next_q])

  // output
  `AL1_ASSERT(PopHoldsReference, fire |-> slot_refs_q[i_slot_q] != '0)
  `AL1_ASSERT(PopSlotReady, fire |-> slot_ready_q[i_slot_q])
  `AL1_ASSERT(PopError, fire |-> i_error_q == slot_error_q[i_slot_q])
  `AL1_ASSERT_NEVER(PopAndMergeSameSlot, fire && merge && merge_slot == i_slot_q)
  `AL1_ASSERT(RspHeld, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `AL1_ASSERT(RspErrorZero, rsp_valid_o && rsp_o.error |-> rsp_o.data == '0)
  `AL1_ASSERT(ReadStageHeld, r_valid_q && !p_free |-> !fire)
  `AL1_ASSERT(IssueHeld, i_valid_q && !fire |=> i_valid_q && $stable(i_entry_q))

  // list structure
  `AL1_ASSERT(HeadsAreLive, (entry_head_q & ~entry_live_q) == '0)
  `AL1_ASSERT(ReadyAreLive, (entry_ready_q & ~entry_live_q) == '0)
  `AL1_ASSERT(LiveNotFree, (entry_live_q & entry_free_q) == '0)
  `AL1_ASSERT(OneHeadPerList, $countones(entry_head_q) == $countones(list_busy_q))
  `AL1_ASSERT(AppendToFreeEntry, app_valid_q |-> !entry_live_q[app_entry_q])
  `AL1_ASSERT(AppendOnehot, app_valid_q |-> app_onehot_q == entry_onehot(app_entry_q))
  `AL1_ASSERT(TailIsLive, app_valid_q && list_busy_q[app_list] |-> entry_live_q[app_tail])
  `AL1_ASSERT(TailIsLast, app_valid_q && list_busy_q[app_list] |-> !entry_has_next_q[app_tail])

  // entry RAM access
  `AL1_ASSERT_NEVER(EntryReadWhileWritten, i_load && app_valid_q && chosen_entry == app_entry_q)

`ifndef SYNTHESIS
  // take order of each list, checked again at the pop
  typedef logic [EntryW:0] order_t;

  order_t order_taken_q[Lists];
  order_t order_left_q[Lists];
  order_t entry_order_q[RetEntries];
  list_t take_list;

  assign take_list = list_of(a_wave_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < Lists; l++) begin
        order_taken_q[l] <= '0;
        order_left_q[l]  <= '0;
      end
    end else begin
      if (a_take_i) order_taken_q[take_list] <= order_taken_q[take_list] + 1'b1;
      if (fire) order_left_q[i_list] <= order_left_q[i_list] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_take_i) entry_order_q[entry_cand_q] <= order_taken_q[take_list];
  end

  // waiters on each slot, counted over the live entries
  logic [RetEntries-1:0] entry_pending;
  logic [RetSlots-1:0] slot_pending;
  logic [RetSlots-1:0] slot_refs_wrong;
  logic [RetSlots-1:0] slot_free_wrong;
  refs_t slot_waiters[RetSlots];

  always_comb begin
    entry_pending = '0;
    slot_pending  = '0;
    if (app_valid_q) begin
      entry_pending[app_entry_q] = 1'b1;
      slot_pending[app_slot_q]   = 1'b1;
    end
    for (int unsigned s = 0; s < RetSlots; s++) begin
      slot_waiters[s] = '0;
    end
    for (int unsigned e = 0; e < RetEntries; e++) begin
      if (entry_live_q[e]) slot_waiters[entry_slot_q[e]] = slot_waiters[entry_slot_q[e]] + 1'b1;
    end
    for (int unsigned s = 0; s < RetSlots; s++) begin
      slot_refs_wrong[s] = slot_refs_q[s] != slot_waiters[s];
      slot_free_wrong[s] = slot_free_q[s] != (slot_waiters[s] == '0 && !slot_pending[s]);
    end
  end

  // copy of the entry RAM, to check the word the issue stage reads
  entry_word_t entry_word_copy_q[RetEntries];

  always_ff @(posedge clk_i) begin
    if (app_valid_q) entry_word_copy_q[app_entry_q] <= app_word;
  end

  `AL1_ASSERT(IssueWord, i_valid_q |-> i_word == entry_word_copy_q[i_entry_q])
  `AL1_ASSERT(TailWave, app_links |-> list_of(entry_word_copy_q[app_tail].wave) == app_list)
  `AL1_ASSERT(PopInTakeOrder, fire |-> entry_order_q[i_entry_q] == order_left_q[i_list])
  `AL1_ASSERT(SlotRefsCountWaiters, slot_refs_wrong == '0)
  `AL1_ASSERT(SlotFreeWithoutWaiters, slot_free_wrong == '0)
  `AL1_ASSERT(EntryFreeWhenNotLive, entry_free_q == ~(entry_live_q | entry_pending))
`endif

  `AL1_ASSERT_INIT(WavesInRange, Waves >= 2 && Waves <= MaxWaves)
  `AL1_ASSERT_INIT(EntriesInRange, RetEntries >= 2 && RetEntries <= (1 << RetIdxW))
  `AL1_ASSERT_INIT(SlotsInRange, RetSlots >= 2 && RetSlots <= (1 << RetIdxW))
  `AL1_ASSERT_INIT(BanksLegal, Banks == 2 || Banks == 4)

endmodule
