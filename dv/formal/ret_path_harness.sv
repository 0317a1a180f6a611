module ret_path_harness
  import al1_pkg::*;
#(
    parameter int unsigned RetSlots   = 4,
    parameter int unsigned RetEntries = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             take_i,
    input wave_t            wave_i,
    input lane_mask_t       lanes_i,
    input logic       [1:0] kind_i,
    input ret_idx_t         target_i,
    input logic             close_i,
    input ret_idx_t         close_slot_i,
    input logic             write_i,
    input ret_idx_t         write_slot_i,
    input logic             write_error_i,
    input line_data_t       write_data_i,
    input logic             ready_i
);

  localparam int unsigned Waves = 2;

  logic       avail;
  ret_idx_t   a_entry;
  ret_idx_t   a_slot;
  logic       a_take;
  wave_t      a_wave;
  lane_mask_t a_lanes;
  logic       c_valid;
  pipe_op_t   c_op;
  logic       c_merge;
  ret_idx_t   c_merge_slot;
  logic       e_slot_valid;
  ret_idx_t   e_slot;
  logic       e_slot_error;
  logic       rsp_valid;
  logic       rsp_ready;
  rsp_t       rsp;

  ret_env #(
      .RetSlots  (RetSlots),
      .RetEntries(RetEntries)
  ) u_env (
      .clk_i,
      .rst_ni,
      .take_i,
      .wave_i,
      .lanes_i,
      .kind_i,
      .target_i,
      .close_i,
      .close_slot_i,
      .write_i,
      .write_slot_i,
      .write_error_i,
      .ready_i,
      .avail_i       (avail),
      .entry_i       (a_entry),
      .slot_i        (a_slot),
      .a_take_o      (a_take),
      .a_wave_o      (a_wave),
      .a_lanes_o     (a_lanes),
      .c_valid_o     (c_valid),
      .c_op_o        (c_op),
      .c_merge_o     (c_merge),
      .c_merge_slot_o(c_merge_slot),
      .e_slot_valid_o(e_slot_valid),
      .e_slot_o      (e_slot),
      .e_slot_error_o(e_slot_error),
      .rsp_ready_o   (rsp_ready)
  );

  al1_ret_path #(
      .Waves     (Waves),
      .RetSlots  (RetSlots),
      .RetEntries(RetEntries),
      .Banks     (2)
  ) u_ret (
      .clk_i,
      .rst_ni,
      .avail_o       (avail),
      .a_take_i      (a_take),
      .a_wave_i      (a_wave),
      .a_lanes_i     (a_lanes),
      .a_entry_o     (a_entry),
      .a_slot_o      (a_slot),
      .c_valid_i     (c_valid),
      .c_op_i        (c_op),
      .c_merge_i     (c_merge),
      .c_merge_slot_i(c_merge_slot),
      .e_slot_valid_i(e_slot_valid),
      .e_slot_i      (e_slot),
      .e_slot_data_i (write_data_i),
      .e_slot_error_i(e_slot_error),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .rsp_o         (rsp)
  );

  localparam int unsigned EntryW = $clog2(RetEntries);
  localparam int unsigned SlotW = $clog2(RetSlots);
  localparam int unsigned RefW = $clog2(RetEntries + 1);
  localparam int unsigned Lists = Waves + 1;
  localparam int unsigned SeqW = 4;

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [RefW-1:0] refs_t;
  typedef logic [1:0] list_t;
  typedef logic [SeqW-1:0] seq_t;

  // slot states of the environment
  localparam logic [2:0] SlotIdle = 3'd0;
  localparam logic [2:0] SlotReserved = 3'd1;
  localparam logic [2:0] SlotOpen = 3'd2;
  localparam logic [2:0] SlotClosed = 3'd3;
  localparam logic [2:0] SlotWritten = 3'd4;

  logic [2:0] slot_state[RetSlots];

  for (genvar s = 0; s < RetSlots; s++) begin : g_slot_state
    assign slot_state[s] = u_env.slot_state_q[s];
  end

  // Every request carries its position in its wave's take order in lanes 0 to 3. Waves 0 and 1
  // are legal, and wave 2 stands for the illegal waves, which share the extra list.
  seq_t taken_q[Lists];
  seq_t popped_q[Lists];
  seq_t sent_q[Lists];

  // entries from their take until their pop
  logic [RetEntries-1:0] held_q;
  slot_t points_q[RetEntries];
  list_t list_q[RetEntries];
  seq_t seq_q[RetEntries];

  logic pop;
  entry_t pop_entry;
  list_t pop_list;
  entry_t merge_entry;
  list_t take_list;
  logic leave;
  list_t leave_list;

  assign pop = u_ret.fire;
  assign pop_entry = entry_t'(u_ret.i_entry_q);
  assign pop_list = list_t'(u_ret.i_list);
  assign merge_entry = entry_t'(c_op.ret_entry);
  assign take_list = list_t'(a_wave);
  assign leave = rsp_valid && rsp_ready;
  assign leave_list = list_t'(rsp.wave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      for (int unsigned l = 0; l < Lists; l++) begin
        taken_q[l]  <= '0;
        popped_q[l] <= '0;
        sent_q[l]   <= '0;
      end
    end else begin
      if (pop) held_q[pop_entry] <= 1'b0;
      if (a_take) held_q[entry_t'(a_entry)] <= 1'b1;
      if (a_take) taken_q[take_list] <= taken_q[take_list] + 1'b1;
      if (pop) popped_q[pop_list] <= popped_q[pop_list] + 1'b1;
      if (leave) sent_q[leave_list] <= sent_q[leave_list] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_merge) points_q[merge_entry] <= slot_t'(c_merge_slot);
    if (a_take) begin
      points_q[entry_t'(a_entry)] <= slot_t'(a_slot);
      list_q[entry_t'(a_entry)]   <= take_list;
      seq_q[entry_t'(a_entry)]    <= taken_q[take_list];
    end
  end

  // the append one cycle after the take
  logic   take_q;
  entry_t take_entry_q;
  slot_t  take_slot_q;
  list_t  take_list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) take_q <= 1'b0;
    else take_q <= a_take;
  end

  always_ff @(posedge clk_i) begin
    take_entry_q <= entry_t'(a_entry);
    take_slot_q  <= slot_t'(a_slot);
    take_list_q  <= take_list;
  end

  // lane masks and waves, as held in the entry RAM
  wave_t stored_wave[RetEntries];
  lane_mask_t stored_lanes[RetEntries];

  for (genvar e = 0; e < RetEntries; e++) begin : g_stored
    assign stored_wave[e]  = u_ret.u_entries.g_flops.mem_q[e][LineWords+:WaveW];
    assign stored_lanes[e] = u_ret.u_entries.g_flops.mem_q[e][LineWords-1:0];
  end

  // waiters per slot and entries per list
  refs_t waiters[RetSlots];
  logic [RetEntries-1:0] live;
  seq_t appended[Lists];
  seq_t held_count[Lists];

  always_comb begin
    for (int unsigned s = 0; s < RetSlots; s++) begin
      waiters[s] = '0;
      for (int unsigned e = 0; e < RetEntries; e++) begin
        waiters[s] = waiters[s] + refs_t'(held_q[e] && points_q[e] == slot_t'(s));
      end
    end
    for (int unsigned e = 0; e < RetEntries; e++) begin
      live[e] = held_q[e] && !(take_q && take_entry_q == entry_t'(e));
    end
    for (int unsigned l = 0; l < Lists; l++) begin
      appended[l]   = taken_q[l] - seq_t'(take_q && take_list_q == list_t'(l));
      held_count[l] = '0;
      for (int unsigned e = 0; e < RetEntries; e++) begin
        held_count[l] = held_count[l] + seq_t'(held_q[e] && list_q[e] == list_t'(l));
      end
    end
  end

  // the offered entry and slot, one cycle behind the frees
  logic spare_q;
  logic [RetEntries-1:0] spare_entries;
  logic [RetSlots-1:0] spare_slots;

  always_comb begin
    for (int unsigned e = 0; e < RetEntries; e++) begin
      spare_entries[e] = !held_q[e] && !(a_take && a_entry == ret_idx_t'(e));
    end
    for (int unsigned s = 0; s < RetSlots; s++) begin
      spare_slots[s] = waiters[s] == '0 && !(a_take && a_slot == ret_idx_t'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spare_q <= 1'b1;
    else spare_q <= |spare_entries && |spare_slots;
  end

  // output stages in order behind the pop
  logic  r_valid;
  list_t r_list;
  seq_t  r_seq;
  logic  p_valid;
  list_t p_list;
  seq_t  p_seq;

  assign r_valid = u_ret.r_valid_q;
  assign r_list  = list_t'(u_ret.r_wave_q);
  assign r_seq   = u_ret.r_lanes_q[SeqW-1:0];
  assign p_valid = u_ret.p_valid_q;
  assign p_list  = list_t'(u_ret.p_rsp_q.wave);
  assign p_seq   = u_ret.p_rsp_q.lanes[SeqW-1:0];

  always_comb begin
    // lanes 0 to 3 carry the take position, and only waves 0 to 2 are used
    assume (a_wave < wave_t'(Lists));
    if (a_take) assume (a_lanes[SeqW-1:0] == taken_q[take_list]);

    if (rst_ni) begin
      // responses of a wave leave in take order
      if (leave) begin
        assert (rsp.lanes[SeqW-1:0] == sent_q[leave_list]);
        assert (sent_q[leave_list] != taken_q[leave_list]);
      end

      // the entry being issued is the oldest of its list
      if (u_ret.i_valid_q) assert (seq_q[pop_entry] == popped_q[pop_list]);

      // output stages
      for (int unsigned l = 0; l < Lists; l++) begin
        assert (popped_q[l] == sent_q[l] + seq_t'(r_valid && r_list == list_t'(l))
                + seq_t'(p_valid && p_list == list_t'(l)));
        assert (held_count[l] == taken_q[l] - popped_q[l]);
      end
      if (p_valid) assert (u_ret.p_rsp_q.wave < wave_t'(Lists) && p_seq == sent_q[p_list]);
      if (r_valid) begin
        assert (u_ret.r_wave_q < wave_t'(Lists));
        assert (r_seq == sent_q[r_list] + seq_t'(p_valid && p_list == r_list));
      end

      // allocation
      assert (avail == spare_q);
      if (avail) begin
        assert (32'(a_entry) < RetEntries && !held_q[entry_t'(a_entry)]);
        assert (32'(a_slot) < RetSlots && waiters[slot_t'(a_slot)] == '0);
      end

      // append stage
      assert (u_ret.app_valid_q == take_q);
      if (take_q) begin
        assert (u_ret.app_entry_q == take_entry_q && u_ret.app_slot_q == take_slot_q);
        assert (list_t'(u_ret.app_wave_q) == take_list_q && u_ret.app_wave_q < wave_t'(Lists));
        assert (u_ret.app_lanes_q[SeqW-1:0] == seq_q[take_entry_q]);
        assert (u_ret.app_onehot_q == (RetEntries)'(1) << take_entry_q);
        assert (held_q[take_entry_q] && seq_q[take_entry_q] == appended[take_list_q]);
      end

      // entries
      for (int unsigned e = 0; e < RetEntries; e++) begin
        assert (u_ret.entry_free_q[e] == !held_q[e]);
        assert (u_ret.entry_live_q[e] == live[e]);
        assert (u_ret.entry_head_q[e] == (live[e] && seq_q[e] == popped_q[list_q[e]]));
        assert (u_ret.entry_ready_q[e] == (live[e] && slot_state[points_q[e]] == SlotWritten));
        if (held_q[e]) begin
          assert (32'(points_q[e]) < RetSlots);
          assert (list_q[e] < list_t'(Lists));
          assert (seq_t'(seq_q[e] - popped_q[list_q[e]]) <
                  seq_t'(taken_q[list_q[e]] - popped_q[list_q[e]]));
        end
        if (live[e]) begin
          assert (stored_wave[e] == wave_t'(list_q[e]));
          assert (slot_t'(u_ret.entry_slot_q[e]) == points_q[e]);
          assert (stored_lanes[e][SeqW-1:0] == seq_q[e]);
          assert (u_ret.entry_has_next_q[e] == (seq_q[e] + 1'b1 != appended[list_q[e]]));
          if (u_ret.entry_has_next_q[e]) begin
            assert (live[u_ret.entry_next_q[e]]);
            assert (list_q[u_ret.entry_next_q[e]] == list_q[e]);
            assert (seq_q[u_ret.entry_next_q[e]] == seq_q[e] + 1'b1);
          end
        end
        for (int unsigned f = e + 1; f < RetEntries; f++) begin
          if (held_q[e] && held_q[f] && list_q[e] == list_q[f]) assert (seq_q[e] != seq_q[f]);
        end
      end

      // lists
      for (int unsigned l = 0; l < Lists; l++) begin
        assert (u_ret.list_busy_q[l] == (appended[l] != popped_q[l]));
        if (u_ret.list_busy_q[l]) begin
          assert (live[u_ret.list_tail_q[l]]);
          assert (list_q[u_ret.list_tail_q[l]] == list_t'(l));
          assert (seq_q[u_ret.list_tail_q[l]] == appended[l] - 1'b1);
        end
      end

      // slots, as the pipeline drives them
      for (int unsigned s = 0; s < RetSlots; s++) begin
        assert (u_ret.slot_free_q[s] == (waiters[s] == '0));
        assert (refs_t'(u_ret.slot_refs_q[s]) + refs_t'(take_q && take_slot_q == slot_t'(s))
                == waiters[s]);
        assert (u_ret.slot_ready_q[s] == (waiters[s] != '0 && slot_state[s] == SlotWritten));
        if (slot_state[s] == SlotIdle) assert (waiters[s] == '0);
        if (slot_state[s] inside {SlotReserved, SlotOpen, SlotClosed}) begin
          assert (waiters[s] != '0);
        end
        if (slot_state[s] == SlotReserved) begin
          assert (waiters[s] == refs_t'(1));
          assert ((u_env.t_take_q && slot_t'(u_env.t_slot_q) == slot_t'(s)) ||
                  (u_env.c_take_q && slot_t'(u_env.c_slot_q) == slot_t'(s)));
        end
      end
      assert (u_env.t_take_q == take_q);
      if (u_env.t_take_q) begin
        assert (entry_t'(u_env.t_entry_q) == take_entry_q && slot_t'(u_env.t_slot_q) == take_slot_q);
        assert (32'(u_env.t_slot_q) < RetSlots && 32'(u_env.t_entry_q) < RetEntries);
        assert (points_q[take_entry_q] == take_slot_q);
        assert (slot_state[take_slot_q] == SlotReserved);
      end
      if (u_env.c_take_q) begin
        assert (32'(u_env.c_slot_q) < RetSlots && 32'(u_env.c_entry_q) < RetEntries);
        assert (live[entry_t'(u_env.c_entry_q)]);
        assert (points_q[entry_t'(u_env.c_entry_q)] == slot_t'(u_env.c_slot_q));
        assert (slot_state[slot_t'(u_env.c_slot_q)] == SlotReserved);
        if (u_env.t_take_q)
          assert (u_env.t_entry_q != u_env.c_entry_q && u_env.t_slot_q != u_env.c_slot_q);
      end

      // issue stage
      if (u_ret.i_valid_q) begin
        assert (32'(u_ret.i_entry_q) < RetEntries && live[pop_entry]);
        assert (u_ret.entry_ready_q[pop_entry]);
        assert (u_ret.i_slot_q == u_ret.entry_slot_q[pop_entry]);
        assert (u_ret.i_word.wave == stored_wave[pop_entry]);
        assert (u_ret.i_word.lanes == stored_lanes[pop_entry]);
        assert (pop_list == list_q[pop_entry]);
        assert (u_ret.i_has_next_q == u_ret.entry_has_next_q[pop_entry]);
        assert (u_ret.i_onehot_q == (RetEntries)'(1) << pop_entry);
        if (u_ret.i_has_next_q) begin
          assert (u_ret.i_next_q == u_ret.entry_next_q[pop_entry]);
          assert (u_ret.i_next_onehot_q == (RetEntries)'(1) << u_ret.i_next_q);
        end else begin
          assert (u_ret.i_next_onehot_q == '0);
        end
      end else begin
        assert (u_ret.i_onehot_q == '0 && u_ret.i_next_onehot_q == '0);
      end
    end
  end

endmodule
