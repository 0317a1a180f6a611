module ret_path_miter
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
  localparam int unsigned Lists = Waves + 1;

  // The return path harness drives the original unit and proves its invariants along with these
  // properties. The mutated copy sees the same inputs.
  ret_path_harness #(
      .RetSlots  (RetSlots),
      .RetEntries(RetEntries)
  ) u_harness (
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
      .write_data_i,
      .ready_i
  );

  logic     gate_avail;
  ret_idx_t gate_entry;
  ret_idx_t gate_slot;
  logic     gate_rsp_valid;
  rsp_t     gate_rsp;

  al1_ret_path_mutant #(
      .Waves     (Waves),
      .RetSlots  (RetSlots),
      .RetEntries(RetEntries),
      .Banks     (2)
  ) u_gate (
      .clk_i,
      .rst_ni        (u_harness.rst_ni),
      .avail_o       (gate_avail),
      .a_take_i      (u_harness.a_take),
      .a_wave_i      (u_harness.a_wave),
      .a_lanes_i     (u_harness.a_lanes),
      .a_entry_o     (gate_entry),
      .a_slot_o      (gate_slot),
      .c_valid_i     (u_harness.c_valid),
      .c_op_i        (u_harness.c_op),
      .c_merge_i     (u_harness.c_merge),
      .c_merge_slot_i(u_harness.c_merge_slot),
      .e_slot_valid_i(u_harness.e_slot_valid),
      .e_slot_i      (u_harness.e_slot),
      .e_slot_data_i (write_data_i),
      .e_slot_error_i(u_harness.e_slot_error),
      .rsp_valid_o   (gate_rsp_valid),
      .rsp_ready_i   (u_harness.rsp_ready),
      .rsp_o         (gate_rsp)
  );

  // Registers without a reset start from one arbitrary value shared by both units, as eqy matches
  // them. Otherwise power-up contents that no output ever shows would count as a difference.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      for (int unsigned e = 0; e < RetEntries; e++) begin
        assume (u_harness.u_ret.entry_next_q[e] == u_gate.entry_next_q[e]);
        assume (u_harness.u_ret.entry_slot_q[e] == u_gate.entry_slot_q[e]);
        assume (u_harness.u_ret.u_entries.g_flops.mem_q[e] == u_gate.u_entries.g_flops.mem_q[e]);
      end
      for (int unsigned s = 0; s < RetSlots; s++) begin
        assume (u_harness.u_ret.u_slots.g_flops.mem_q[s] == u_gate.u_slots.g_flops.mem_q[s]);
      end
      for (int unsigned l = 0; l < Lists; l++) begin
        assume (u_harness.u_ret.list_tail_q[l] == u_gate.list_tail_q[l]);
      end
      assume (u_harness.u_ret.entry_error_q == u_gate.entry_error_q);
      assume (u_harness.u_ret.slot_error_q == u_gate.slot_error_q);
      assume (u_harness.u_ret.u_entries.g_flops.rdata_q == u_gate.u_entries.g_flops.rdata_q);
      assume (u_harness.u_ret.u_slots.g_flops.rdata_q == u_gate.u_slots.g_flops.rdata_q);
      assume (u_harness.u_ret.app_entry_q == u_gate.app_entry_q);
      assume (u_harness.u_ret.app_slot_q == u_gate.app_slot_q);
      assume (u_harness.u_ret.app_wave_q == u_gate.app_wave_q);
      assume (u_harness.u_ret.app_lanes_q == u_gate.app_lanes_q);
      assume (u_harness.u_ret.app_onehot_q == u_gate.app_onehot_q);
      assume (u_harness.u_ret.i_entry_q == u_gate.i_entry_q);
      assume (u_harness.u_ret.i_slot_q == u_gate.i_slot_q);
      assume (u_harness.u_ret.i_next_q == u_gate.i_next_q);
      assume (u_harness.u_ret.i_error_q == u_gate.i_error_q);
      assume (u_harness.u_ret.r_wave_q == u_gate.r_wave_q);
      assume (u_harness.u_ret.r_lanes_q == u_gate.r_lanes_q);
      assume (u_harness.u_ret.r_error_q == u_gate.r_error_q);
      assume (u_harness.u_ret.p_rsp_q == u_gate.p_rsp_q);
    end
  end

  // every output of the unit, in every cycle
  always_comb begin
    assert (gate_avail == u_harness.avail);
    assert (gate_entry == u_harness.a_entry);
    assert (gate_slot == u_harness.a_slot);
    assert (gate_rsp_valid == u_harness.rsp_valid);
    assert (gate_rsp == u_harness.rsp);
  end

  // Every register matches, except the next bit of an entry that is not live. These close the
  // induction step.
  always_comb begin
    for (int unsigned e = 0; e < RetEntries; e++) begin
      if (u_harness.u_ret.entry_live_q[e]) begin
        assert (u_gate.entry_has_next_q[e] == u_harness.u_ret.entry_has_next_q[e]);
      end
      assert (u_gate.entry_next_q[e] == u_harness.u_ret.entry_next_q[e]);
      assert (u_gate.entry_slot_q[e] == u_harness.u_ret.entry_slot_q[e]);
      assert (u_gate.u_entries.g_flops.mem_q[e] == u_harness.u_ret.u_entries.g_flops.mem_q[e]);
    end
    for (int unsigned s = 0; s < RetSlots; s++) begin
      assert (u_gate.slot_refs_q[s] == u_harness.u_ret.slot_refs_q[s]);
      assert (u_gate.u_slots.g_flops.mem_q[s] == u_harness.u_ret.u_slots.g_flops.mem_q[s]);
    end
    for (int unsigned l = 0; l < Lists; l++) begin
      assert (u_gate.list_tail_q[l] == u_harness.u_ret.list_tail_q[l]);
    end
    assert (u_gate.entry_free_q == u_harness.u_ret.entry_free_q);
    assert (u_gate.entry_live_q == u_harness.u_ret.entry_live_q);
    assert (u_gate.entry_head_q == u_harness.u_ret.entry_head_q);
    assert (u_gate.entry_ready_q == u_harness.u_ret.entry_ready_q);
    assert (u_gate.entry_error_q == u_harness.u_ret.entry_error_q);
    assert (u_gate.slot_free_q == u_harness.u_ret.slot_free_q);
    assert (u_gate.slot_ready_q == u_harness.u_ret.slot_ready_q);
    assert (u_gate.slot_error_q == u_harness.u_ret.slot_error_q);
    assert (u_gate.list_busy_q == u_harness.u_ret.list_busy_q);
    assert (u_gate.entry_cand_q == u_harness.u_ret.entry_cand_q);
    assert (u_gate.slot_cand_q == u_harness.u_ret.slot_cand_q);
    assert (u_gate.avail_q == u_harness.u_ret.avail_q);
    assert (u_gate.app_valid_q == u_harness.u_ret.app_valid_q);
    assert (u_gate.app_entry_q == u_harness.u_ret.app_entry_q);
    assert (u_gate.app_slot_q == u_harness.u_ret.app_slot_q);
    assert (u_gate.app_wave_q == u_harness.u_ret.app_wave_q);
    assert (u_gate.app_lanes_q == u_harness.u_ret.app_lanes_q);
    assert (u_gate.app_onehot_q == u_harness.u_ret.app_onehot_q);
    assert (u_gate.rr_upper_q == u_harness.u_ret.rr_upper_q);
    assert (u_gate.i_valid_q == u_harness.u_ret.i_valid_q);
    assert (u_gate.i_entry_q == u_harness.u_ret.i_entry_q);
    assert (u_gate.i_slot_q == u_harness.u_ret.i_slot_q);
    assert (u_gate.i_next_q == u_harness.u_ret.i_next_q);
    assert (u_gate.i_has_next_q == u_harness.u_ret.i_has_next_q);
    assert (u_gate.i_error_q == u_harness.u_ret.i_error_q);
    assert (u_gate.i_onehot_q == u_harness.u_ret.i_onehot_q);
    assert (u_gate.i_next_onehot_q == u_harness.u_ret.i_next_onehot_q);
    assert (u_gate.u_entries.g_flops.rdata_q == u_harness.u_ret.u_entries.g_flops.rdata_q);
    assert (u_gate.u_slots.g_flops.rdata_q == u_harness.u_ret.u_slots.g_flops.rdata_q);
    assert (u_gate.r_valid_q == u_harness.u_ret.r_valid_q);
    assert (u_gate.r_wave_q == u_harness.u_ret.r_wave_q);
    assert (u_gate.r_lanes_q == u_harness.u_ret.r_lanes_q);
    assert (u_gate.r_error_q == u_harness.u_ret.r_error_q);
    assert (u_gate.p_valid_q == u_harness.u_ret.p_valid_q);
    assert (u_gate.p_rsp_q == u_harness.u_ret.p_rsp_q);
  end

endmodule
