module wr_track_miter
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 2,
    parameter int unsigned Ways = 2,
    parameter int unsigned Waves = 8,
    parameter int unsigned EpochW = 4,
    parameter int unsigned LineBeats = 2,
    parameter int unsigned WcEntries = 4,
    parameter int unsigned CmbEntries = 4,
    parameter int unsigned WriteTags = 16,
    parameter int unsigned RelQueueDepth = 4,
    parameter int unsigned InvalDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // tag pipe inputs
    input logic                      req_valid_i,
    input req_t                      req_i,
    input logic                      fill_valid_i,
    input fill_t                     fill_i,
    input line_addr_t                a_fill_line_i,
    input logic                      store_int_valid_i,
    input logic                      store_int_urgent_i,
    input int_req_t                  store_int_i,
    input logic                      sweep_valid_i,
    input logic                      sweep_urgent_i,
    input int_req_t                  sweep_i,
    input logic                      mshr_avail_i,
    input logic                      ret_avail_i,
    input ret_idx_t                  a_ret_entry_i,
    input ret_idx_t                  a_ret_slot_i,
    input logic                      wc_avail_i,
    input logic                      cmb_avail_i,
    input logic                      outq_avail_i,
    input logic                      acq_avail_i,
    input logic       [MaxWaves-1:0] rel_full_i,
    input epoch_t                    cur_epoch_i,
    input epoch_t                    c_wave_epoch_i,
    input logic                      c_fill_open_i,
    input epoch_t                    c_fill_epoch_i,
    input ret_idx_t                  c_fill_slot_i,

    // write tracking inputs other than stage C
    input logic                    a_rel_take_i,
    input wave_t                   a_rel_wave_i,
    input logic                    c_join_i,
    input logic                    sent_valid_i,
    input link_tag_t               sent_tag_i,
    input outq_entry_t             sent_entry_i,
    input logic        [Waves-1:0] sent_waves_i,
    input logic        [Waves-1:0] sent_phases_i,
    input logic                    ack_valid_i,
    input link_tag_t               ack_tag_i,
    input logic                    ack_error_i,
    input logic                    relflip_ready_i,
    input logic                    sysrel_ready_i,
    input logic                    inval_ready_i,
    input logic                    rel_cpl_ready_i
);

  localparam int unsigned StrayDepth = RelQueueDepth;

  typedef struct packed {
    logic [MaxWaves-1:0] rel_full;
    logic [Waves-1:0]    phase;
    logic                relflip_valid;
    wave_t               relflip_wave;
    logic                sysrel_valid;
    wave_t               sysrel_wave;
    logic                inval_valid;
    line_addr_t          inval_line;
    logic [LinkIdxW-1:0] inval_tag;
    logic                rel_cpl_valid;
    cpl_t                rel_cpl;
    logic                release_done;
  } outputs_t;

  // reset in the first cycle, and every reset spans at least two clock edges
  logic       first_q = 1'b1;
  logic [1:0] reset_cycles_q = 2'd0;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (rst_ni) reset_cycles_q <= 2'd0;
    else if (reset_cycles_q != 2'd2) reset_cycles_q <= reset_cycles_q + 2'd1;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (reset_cycles_q == 2'd1) assume (!rst_ni);
  end

  // the tag pipe drives stage C with free inputs
  logic     c_valid;
  pipe_op_t c_op;

  al1_tag_pipe #(
      .Sets     (Sets),
      .Ways     (Ways),
      .Waves    (Waves),
      .EpochW   (EpochW),
      .LineBeats(LineBeats)
  ) u_pipe (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o      (),
      .req_i,
      .fill_valid_i,
      .fill_ready_o     (),
      .fill_i,
      .a_fill_index_o   (),
      .a_fill_line_i,
      .store_int_valid_i,
      .store_int_urgent_i,
      .store_int_ready_o(),
      .store_int_i,
      .sweep_valid_i,
      .sweep_urgent_i,
      .sweep_ready_o    (),
      .sweep_i,
      .mshr_avail_i,
      .a_mshr_take_o    (),
      .ret_avail_i,
      .a_ret_take_o     (),
      .a_ret_wave_o     (),
      .a_ret_lanes_o    (),
      .a_ret_entry_i,
      .a_ret_slot_i,
      .wc_avail_i,
      .a_wc_take_o      (),
      .cmb_avail_i,
      .a_cmb_take_o     (),
      .outq_avail_i,
      .a_outq_take_o    (),
      .c_outq_done_o    (),
      .acq_avail_i,
      .a_acq_take_o     (),
      .rel_full_i,
      .a_rel_take_o     (),
      .a_rel_wave_o     (),
      .t_valid_o        (),
      .t_op_o           (),
      .c_valid_o        (c_valid),
      .c_op_o           (c_op),
      .c_data_o         (),
      .c_hit_o          (),
      .c_inplace_o      (),
      .cur_epoch_i,
      .c_wave_epoch_i,
      .c_fill_open_i,
      .c_fill_epoch_i,
      .c_fill_slot_i,
      .c_dop_o          (),
      .err_o            (),
      .perf_o           ()
  );

  outputs_t gold;
  outputs_t gate;

  al1_wr_track #(
      .Waves        (Waves),
      .WcEntries    (WcEntries),
      .CmbEntries   (CmbEntries),
      .WriteTags    (WriteTags),
      .RelQueueDepth(RelQueueDepth),
      .InvalDepth   (InvalDepth)
  ) u_gold (
      .clk_i,
      .rst_ni,
      .rel_full_o     (gold.rel_full),
      .a_rel_take_i,
      .a_rel_wave_i,
      .c_valid_i      (c_valid),
      .c_op_i         (c_op),
      .c_join_i,
      .phase_o        (gold.phase),
      .sent_valid_i,
      .sent_tag_i,
      .sent_entry_i,
      .sent_waves_i,
      .sent_phases_i,
      .ack_valid_i,
      .ack_tag_i,
      .ack_error_i,
      .relflip_valid_o(gold.relflip_valid),
      .relflip_wave_o (gold.relflip_wave),
      .relflip_ready_i,
      .sysrel_valid_o (gold.sysrel_valid),
      .sysrel_wave_o  (gold.sysrel_wave),
      .sysrel_ready_i,
      .inval_valid_o  (gold.inval_valid),
      .inval_line_o   (gold.inval_line),
      .inval_tag_o    (gold.inval_tag),
      .inval_ready_i,
      .rel_cpl_valid_o(gold.rel_cpl_valid),
      .rel_cpl_ready_i,
      .rel_cpl_o      (gold.rel_cpl),
      .release_done_o (gold.release_done)
  );

  al1_wr_track_mutant #(
      .Waves        (Waves),
      .WcEntries    (WcEntries),
      .CmbEntries   (CmbEntries),
      .WriteTags    (WriteTags),
      .RelQueueDepth(RelQueueDepth),
      .InvalDepth   (InvalDepth)
  ) u_gate (
      .clk_i,
      .rst_ni,
      .rel_full_o     (gate.rel_full),
      .a_rel_take_i,
      .a_rel_wave_i,
      .c_valid_i      (c_valid),
      .c_op_i         (c_op),
      .c_join_i,
      .phase_o        (gate.phase),
      .sent_valid_i,
      .sent_tag_i,
      .sent_entry_i,
      .sent_waves_i,
      .sent_phases_i,
      .ack_valid_i,
      .ack_tag_i,
      .ack_error_i,
      .relflip_valid_o(gate.relflip_valid),
      .relflip_wave_o (gate.relflip_wave),
      .relflip_ready_i,
      .sysrel_valid_o (gate.sysrel_valid),
      .sysrel_wave_o  (gate.sysrel_wave),
      .sysrel_ready_i,
      .inval_valid_o  (gate.inval_valid),
      .inval_line_o   (gate.inval_line),
      .inval_tag_o    (gate.inval_tag),
      .inval_ready_i,
      .rel_cpl_valid_o(gate.rel_cpl_valid),
      .rel_cpl_ready_i,
      .rel_cpl_o      (gate.rel_cpl),
      .release_done_o (gate.release_done)
  );

  // Registers without a reset start from one arbitrary value shared by both units, as eqy matches
  // them. Otherwise power-up contents that no output ever shows would count as a difference.
  always_comb begin
    if (first_q) begin
      for (int unsigned t = 0; t < WriteTags; t++) begin
        assume (u_gold.u_table.g_flops.mem_q[t] == u_gate.u_table.g_flops.mem_q[t]);
      end
      for (int unsigned i = 0; i < InvalDepth; i++) begin
        assume (u_gold.u_inval.mem_q[i] == u_gate.u_inval.mem_q[i]);
      end
      for (int unsigned i = 0; i < StrayDepth; i++) begin
        assume (u_gold.g_stray.u_stray.mem_q[i] == u_gate.g_stray.u_stray.mem_q[i]);
      end
      assume (u_gold.u_table.g_flops.rdata_q == u_gate.u_table.g_flops.rdata_q);
      assume (u_gold.rel_cpl_o == u_gate.rel_cpl_o);
    end
  end

  // every output of the unit, in every cycle
  always_comb begin
    assert (gate == gold);
  end

  // Outside reset, a release reaches C only as a valid front-side op. In reset the valid bits
  // clear at once while the op registers hold, which the two reset edges then flush.
  always_comb begin
    if (rst_ni) begin
      if (u_pipe.t_op_q.op == OP_RELEASE) begin
        assert (u_pipe.t_valid_q && u_pipe.t_op_q.src == SRC_FRONT);
      end
      if (u_pipe.c_op_q.op == OP_RELEASE) begin
        assert (u_pipe.c_valid_q && u_pipe.c_op_q.src == SRC_FRONT);
      end
    end
  end

  // Every register matches, except the entries of the stray FIFO outside its occupied range, which
  // a release decoded in reset can write. These close the induction step.
  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      assert (u_gate.count_q[w][0] == u_gold.count_q[w][0]);
      assert (u_gate.count_q[w][1] == u_gold.count_q[w][1]);
      assert (u_gate.occupancy_q[w] == u_gold.occupancy_q[w]);
      for (int unsigned i = 0; i < RelQueueDepth; i++) begin
        assert (u_gate.rel_q[w][i] == u_gold.rel_q[w][i]);
      end
    end
    for (int unsigned t = 0; t < WriteTags; t++) begin
      assert (u_gate.u_table.g_flops.mem_q[t] == u_gold.u_table.g_flops.mem_q[t]);
    end
    for (int unsigned i = 0; i < InvalDepth; i++) begin
      assert (u_gate.u_inval.mem_q[i] == u_gold.u_inval.mem_q[i]);
    end
    assert (32'(u_gold.g_stray.u_stray.count_q) <= StrayDepth);
    assert (32'(u_gold.g_stray.u_stray.write_ptr_q) == (32'(u_gold.g_stray.u_stray.read_ptr_q)
            + 32'(u_gold.g_stray.u_stray.count_q)) % StrayDepth);
    for (int unsigned i = 0; i < StrayDepth; i++) begin
      if ((i + StrayDepth - 32'(u_gold.g_stray.u_stray.read_ptr_q)) % StrayDepth
          < 32'(u_gold.g_stray.u_stray.count_q)) begin
        assert (u_gate.g_stray.u_stray.mem_q[i] == u_gold.g_stray.u_stray.mem_q[i]);
      end
    end
    assert (u_gate.phase_q == u_gold.phase_q);
    assert (u_gate.err_q == u_gold.err_q);
    assert (u_gate.relflip_busy_q == u_gold.relflip_busy_q);
    assert (u_gate.ack_valid_q == u_gold.ack_valid_q);
    assert (u_gate.ack_error_q == u_gold.ack_error_q);
    assert (u_gate.ack_index_q == u_gold.ack_index_q);
    assert (u_gate.u_table.g_flops.rdata_q == u_gold.u_table.g_flops.rdata_q);
    assert (u_gate.u_inval.write_ptr_q == u_gold.u_inval.write_ptr_q);
    assert (u_gate.u_inval.read_ptr_q == u_gold.u_inval.read_ptr_q);
    assert (u_gate.u_inval.count_q == u_gold.u_inval.count_q);
    assert (u_gate.g_stray.stray_occupancy_q == u_gold.g_stray.stray_occupancy_q);
    assert (u_gate.g_stray.u_stray.write_ptr_q == u_gold.g_stray.u_stray.write_ptr_q);
    assert (u_gate.g_stray.u_stray.read_ptr_q == u_gold.g_stray.u_stray.read_ptr_q);
    assert (u_gate.g_stray.u_stray.count_q == u_gold.g_stray.u_stray.count_q);
    assert (u_gate.rel_cpl_valid_o == u_gold.rel_cpl_valid_o);
    assert (u_gate.rel_cpl_o == u_gold.rel_cpl_o);
    assert (u_gate.lane_ptr_q == u_gold.lane_ptr_q);
    assert (u_gate.relflip_ptr_q == u_gold.relflip_ptr_q);
    assert (u_gate.sysrel_ptr_q == u_gold.sysrel_ptr_q);
  end

endmodule
