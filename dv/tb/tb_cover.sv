module tb_cover
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned Mshrs = 64,
    parameter int unsigned EpochW = 12
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned RelQueueDepth = 4;
  localparam int unsigned CmbEntries = al1_cfg_pkg::CmbEntries;

  typedef enum logic [1:0] {
    OUT_HIT     = 2'd0,
    OUT_MISS    = 2'd1,
    OUT_MERGE   = 2'd2,
    OUT_INPLACE = 2'd3
  } outcome_e;

  // stage C of the main pipeline
  logic     c_valid;
  pipe_op_t c_op;
  logic     c_front;
  logic     c_legal;
  logic     c_release;

  assign c_valid = tb_top.u_dut.u_tag_pipe.c_valid_q;
  assign c_op = tb_top.u_dut.u_tag_pipe.c_op_q;
  assign c_front = c_valid && c_op.src == SRC_FRONT;
  assign c_legal = c_front && !c_op.illegal;
  assign c_release = c_legal && c_op.op == OP_RELEASE;

  // outcome of every legal front operation
  logic     access_valid;
  outcome_e outcome;

  always_comb begin
    access_valid = c_legal;
    outcome = OUT_MISS;
    case (c_op.op)
      OP_LOAD: begin
        if (tb_top.u_dut.u_tag_pipe.c_hit) outcome = OUT_HIT;
        else if (tb_top.u_dut.u_mshr.merge) outcome = OUT_MERGE;
      end
      OP_STORE: begin
        if (tb_top.u_dut.u_store_path.store_merge) outcome = OUT_MERGE;
        else if (|tb_top.u_dut.u_tag_pipe.c_resident) outcome = OUT_HIT;
      end
      OP_ATOMIC: begin
        if (tb_top.u_dut.u_tag_pipe.c_inplace) outcome = OUT_INPLACE;
        else if (tb_top.u_dut.u_atomic.u_ctrl.merge) outcome = OUT_MERGE;
      end
      default: outcome = OUT_HIT;
    endcase
  end

  covergroup cg_access;
    access: coverpoint {c_op.op, c_op.scope, outcome} {
      bins load_wg_hit = {{OP_LOAD, SCOPE_WG, OUT_HIT}};
      bins load_wg_miss = {{OP_LOAD, SCOPE_WG, OUT_MISS}};
      bins load_wg_merge = {{OP_LOAD, SCOPE_WG, OUT_MERGE}};
      bins load_dev_hit = {{OP_LOAD, SCOPE_DEV, OUT_HIT}};
      bins load_dev_miss = {{OP_LOAD, SCOPE_DEV, OUT_MISS}};
      bins load_dev_merge = {{OP_LOAD, SCOPE_DEV, OUT_MERGE}};
      bins load_sys_miss = {{OP_LOAD, SCOPE_SYS, OUT_MISS}};
      bins store_wg_hit = {{OP_STORE, SCOPE_WG, OUT_HIT}};
      bins store_wg_miss = {{OP_STORE, SCOPE_WG, OUT_MISS}};
      bins store_wg_merge = {{OP_STORE, SCOPE_WG, OUT_MERGE}};
      bins store_dev_hit = {{OP_STORE, SCOPE_DEV, OUT_HIT}};
      bins store_dev_miss = {{OP_STORE, SCOPE_DEV, OUT_MISS}};
      bins store_dev_merge = {{OP_STORE, SCOPE_DEV, OUT_MERGE}};
      bins store_sys_hit = {{OP_STORE, SCOPE_SYS, OUT_HIT}};
      bins store_sys_miss = {{OP_STORE, SCOPE_SYS, OUT_MISS}};
      bins store_sys_merge = {{OP_STORE, SCOPE_SYS, OUT_MERGE}};
      bins atomic_wg_inplace = {{OP_ATOMIC, SCOPE_WG, OUT_INPLACE}};
      bins atomic_wg_miss = {{OP_ATOMIC, SCOPE_WG, OUT_MISS}};
      bins atomic_wg_merge = {{OP_ATOMIC, SCOPE_WG, OUT_MERGE}};
      bins atomic_dev_miss = {{OP_ATOMIC, SCOPE_DEV, OUT_MISS}};
      bins atomic_dev_merge = {{OP_ATOMIC, SCOPE_DEV, OUT_MERGE}};
      bins atomic_sys_miss = {{OP_ATOMIC, SCOPE_SYS, OUT_MISS}};
      bins atomic_sys_merge = {{OP_ATOMIC, SCOPE_SYS, OUT_MERGE}};
      bins acquire_wg = {{OP_ACQUIRE, SCOPE_WG, OUT_HIT}};
      bins acquire_dev = {{OP_ACQUIRE, SCOPE_DEV, OUT_HIT}};
      bins acquire_sys = {{OP_ACQUIRE, SCOPE_SYS, OUT_HIT}};
      bins release_wg = {{OP_RELEASE, SCOPE_WG, OUT_HIT}};
      bins release_dev = {{OP_RELEASE, SCOPE_DEV, OUT_HIT}};
      bins release_sys = {{OP_RELEASE, SCOPE_SYS, OUT_HIT}};
    }
  endgroup

  cg_access access_cov = new;

  always @(posedge clk_i) begin
    if (rst_ni && access_valid) access_cov.sample();
  end

  // error causes seen at C and from the link
  err_event_t link_err;
  logic       c_illegal;

  assign link_err = tb_top.u_dut.link_err;
  assign c_illegal = c_front && c_op.illegal;

  cov_err_bad_op: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_BAD_OP);
  cov_err_bad_scope: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_BAD_SCOPE);
  cov_err_bad_wave: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_BAD_WAVE);
  cov_err_bad_amo: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_BAD_AMO);
  cov_err_amo_mask: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_AMO_MASK);
  cov_err_amo_align: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_illegal && c_op.cause == ERR_AMO_ALIGN);
  cov_err_link_data: cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_err.valid && link_err.cause == ERR_LINK_DATA);
  cov_err_link_ack: cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_err.valid && link_err.cause == ERR_LINK_ACK);
  cov_err_link_tag: cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_err.valid && link_err.cause == ERR_LINK_TAG);
  cov_err_link_beat: cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_err.valid && link_err.cause == ERR_LINK_BEAT);

  // combining entries leaving the line lookup
  logic cmb_timeout;
  logic cmb_same_wave;

  always_comb begin
    cmb_timeout = 1'b0;
    for (int unsigned i = 0; i < CmbEntries; i++) begin
      if (tb_top.u_dut.u_atomic.u_ctrl.is_open[i] &&
          tb_top.u_dut.u_atomic.u_ctrl.age_q[i] >= tb_top.u_dut.u_atomic.ctrl_i.cmb_timeout) begin
        cmb_timeout = 1'b1;
      end
    end
    cmb_same_wave = tb_top.u_dut.u_atomic.u_ctrl.push_hit &&
        tb_top.u_dut.u_atomic.u_ctrl.waves_q[tb_top.u_dut.u_atomic.u_ctrl.hit_slot][c_op.wave];
  end

  cov_cmb_release: cover property (@(posedge clk_i) disable iff (!rst_ni)
      c_release && |tb_top.u_dut.u_atomic.u_ctrl.close_wave);
  cov_cmb_same_wave: cover property (@(posedge clk_i) disable iff (!rst_ni) cmb_same_wave);
  cov_cmb_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_atomic.u_ctrl.buffer_full);
  cov_cmb_timeout: cover property (@(posedge clk_i) disable iff (!rst_ni) cmb_timeout);

  // release states, scanned over every queue place
  logic [4:0] rel_state_seen;
  logic       rel_sys_deferred;
  logic       rel_sys_waiting;
  logic       rel_flip_shared;

  always_comb begin
    int unsigned deferred;
    rel_state_seen = '0;
    rel_sys_deferred = 1'b0;
    rel_sys_waiting = 1'b0;
    rel_flip_shared = 1'b0;
    for (int unsigned w = 0; w < Waves; w++) begin
      deferred = 0;
      for (int unsigned i = 0; i < RelQueueDepth; i++) begin
        if (tb_top.u_dut.u_store_path.u_track.rel_q[w][i].valid) begin
          rel_state_seen[tb_top.u_dut.u_store_path.u_track.rel_q[w][i].state] = 1'b1;
          if (tb_top.u_dut.u_store_path.u_track.rel_q[w][i].sys &&
              tb_top.u_dut.u_store_path.u_track.rel_q[w][i].state == 3'd0) begin
            rel_sys_deferred = 1'b1;
          end
          if (tb_top.u_dut.u_store_path.u_track.rel_q[w][i].sys &&
              tb_top.u_dut.u_store_path.u_track.rel_q[w][i].state == 3'd1 &&
              !tb_top.u_dut.u_store_path.u_track.count_zero[
                  tb_top.u_dut.u_store_path.u_track.rel_q[w][i].old_phase][w]) begin
            rel_sys_waiting = 1'b1;
          end
          if (tb_top.u_dut.u_store_path.u_track.rel_q[w][i].state == 3'd0) deferred++;
        end
      end
      if (tb_top.u_dut.u_store_path.u_track.c_relflip && c_op.wave == wave_t'(w) &&
          deferred >= 2) begin
        rel_flip_shared = 1'b1;
      end
    end
  end

  cov_rel_defer: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_state_seen[0]);
  cov_rel_drain: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_state_seen[1]);
  cov_rel_sys_issued: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_state_seen[2]);
  cov_rel_sys_ack: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_state_seen[3]);
  cov_rel_done: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_state_seen[4]);
  cov_rel_sys_deferred: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_sys_deferred);
  cov_rel_bad_wave: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.rel_cpl_valid && tb_top.rel_cpl_ready && Waves < MaxWaves &&
      32'(tb_top.rel_cpl.wave) >= Waves);

  // epoch manager
  logic advance;
  logic clamp;
  logic retire_close;

  assign advance = tb_top.u_dut.u_epoch_mgr.advance;

  always_comb begin
    clamp = 1'b0;
    for (int unsigned w = 0; w < Waves; w++) begin
      if (tb_top.u_dut.u_epoch_mgr.wave_epoch_q[w] == tb_top.u_dut.u_epoch_mgr.clamp_epoch) begin
        clamp = advance;
      end
    end
    retire_close = 1'b0;
    for (int unsigned k = 0; k < Mshrs; k++) begin
      if (tb_top.u_dut.u_mshr.open_q[k] &&
          tb_top.u_dut.u_mshr.epoch_q[k] == tb_top.u_dut.u_mshr.retire_epoch) begin
        retire_close = advance;
      end
    end
  end

  cov_sweep_idle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_epoch_mgr.sweep_take && !tb_top.u_dut.u_epoch_mgr.sweep_urgent_o);
  cov_sweep_urgent: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_epoch_mgr.sweep_take && tb_top.u_dut.u_epoch_mgr.sweep_urgent_o);
  cov_clamp: cover property (@(posedge clk_i) disable iff (!rst_ni) clamp);
  cov_mshr_retire_close: cover property (@(posedge clk_i) disable iff (!rst_ni) retire_close);
  cov_epoch_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance && &tb_top.u_dut.u_epoch_mgr.epoch_q);

  // acquire epoch carried from T to C
  logic     t_load;
  pipe_op_t t_op;

  assign t_op = tb_top.u_dut.u_tag_pipe.t_op_q;
  assign t_load = tb_top.u_dut.u_tag_pipe.t_valid_q && t_op.src == SRC_FRONT && !t_op.illegal &&
      t_op.op == OP_LOAD;

  cov_epoch_forward_acquire: cover property (@(posedge clk_i) disable iff (!rst_ni)
      t_load && tb_top.u_dut.u_epoch_mgr.c_legal && c_op.wave == t_op.wave);
  cov_epoch_forward_clamp: cover property (@(posedge clk_i) disable iff (!rst_ni)
      t_load && advance && c_op.wave != t_op.wave &&
      tb_top.u_dut.u_epoch_mgr.t_wave_epoch == tb_top.u_dut.u_epoch_mgr.clamp_epoch);

  // link credits and port backpressure
  cov_req_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_link.head_valid && tb_top.u_dut.u_link.req_credits_q == '0);
  cov_wd_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !tb_top.u_dut.u_link.wd_empty && tb_top.u_dut.u_link.wd_credits_q == '0);
  cov_rsp_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_link.u_rsp_buf.l2_credits_q == '0);
  cov_rsp_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.rsp_valid && !tb_top.rsp_ready);
  cov_acq_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.acq_cpl_valid && !tb_top.acq_cpl_ready);
  cov_rel_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.rel_cpl_valid && !tb_top.rel_cpl_ready);

  // design review cases
  logic wg_release_waits;
  logic load_pushes_pending;

  always_comb begin
    wg_release_waits = 1'b0;
    for (int unsigned w = 0; w < Waves; w++) begin
      if (c_release && c_op.scope == SCOPE_WG && c_op.wave == wave_t'(w) &&
          (tb_top.u_dut.u_store_path.u_track.pending[w] ||
           !tb_top.u_dut.u_store_path.u_track.count_zero[
               tb_top.u_dut.u_store_path.u_track.phase_q[w]][w])) begin
        wg_release_waits = 1'b1;
      end
    end
    load_pushes_pending = tb_top.u_dut.u_atomic.u_ctrl.push_hit && c_legal && c_op.op == OP_LOAD &&
        ((tb_top.u_dut.u_atomic.u_accum.d_valid_q &&
          tb_top.u_dut.u_atomic.u_accum.d_entry_q == tb_top.u_dut.u_atomic.u_ctrl.hit_slot) ||
         (tb_top.u_dut.u_atomic.u_accum.e_valid_q &&
          tb_top.u_dut.u_atomic.u_accum.e_entry_q == tb_top.u_dut.u_atomic.u_ctrl.hit_slot));
  end

  cov_dr1_write_closes_mshr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_mshr.match && tb_top.u_dut.u_mshr.c_write);
  cov_dr2_merge_on_record: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_mshr.merge && tb_top.u_dut.u_mshr.c_same_line_q &&
      tb_top.u_dut.u_mshr.rec_alloc_q);
  cov_dr3_wg_release_waits: cover property (@(posedge clk_i) disable iff (!rst_ni)
      wg_release_waits);
  cov_dr4_wc_data_pending: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !tb_top.u_dut.u_link.wd_empty && tb_top.u_dut.wd_src == DATA_WC &&
      tb_top.u_dut.wd_pending);
  cov_dr5_sys_release_drains: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rel_sys_waiting);
  cov_dr6_store_pushes_closed: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_store_path.c_write && tb_top.u_dut.u_store_path.hit_any &&
      !tb_top.u_dut.u_store_path.hit_open);
  cov_dr7_flip_closes_entry: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_store_path.c_relflip &&
      (|tb_top.u_dut.u_store_path.close_wave || |tb_top.u_dut.u_atomic.u_ctrl.close_wave));
  cov_dr8_inval_resident: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_tag_pipe.c_inval && |tb_top.u_dut.u_tag_pipe.c_holder);
  cov_dr10_acquire_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.acq_cpl_valid && tb_top.acq_cpl_ready && tb_top.acq_cpl.error);
  cov_dr10_release_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.rel_cpl_valid && tb_top.rel_cpl_ready && tb_top.rel_cpl.error);
  cov_dr11_acquire_passes_sweep: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_tag_pipe.grant_front && tb_top.u_dut.u_epoch_mgr.sweep_urgent_o &&
      tb_top.req.op == OP_ACQUIRE);
  cov_dr12_both_lanes: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.acq_cpl_valid && tb_top.rel_cpl_valid);
  cov_dr13_merge_bypass: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_atomic.u_accum.e_bypass_q);
  cov_sr1_wg_acquire_advance: cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance && c_op.op == OP_ACQUIRE && c_op.scope == SCOPE_WG);
  cov_sr2_load_pushes_pending: cover property (@(posedge clk_i) disable iff (!rst_ni)
      load_pushes_pending);
  cov_sr3_tag_bypass: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_tag_pipe.u_tag_array.g_way[0].u_ram.collide);
  cov_sr4_flip_shared: cover property (@(posedge clk_i) disable iff (!rst_ni) rel_flip_shared);

  // running-block review cases
  link_kind_e sent_kind[1 << LinkTagW];
  logic       ack_error;
  logic       cmb_open_before_reset = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && tb_top.link_req_valid) sent_kind[tb_top.link_req.tag] <= tb_top.link_req.kind;
    if (rst_ni) cmb_open_before_reset <= |tb_top.u_dut.u_atomic.u_ctrl.is_open;
  end

  assign ack_error = tb_top.link_rsp_valid && tb_top.link_rsp.kind == LINK_RSP_ACK &&
      tb_top.link_rsp.error;

  cov_rr1_cut_off: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_link.u_rsp_buf.abort);
  cov_rr2_write_tag_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |tb_top.u_dut.u_link.write_hold_q);
  cov_rr3_return_pushes_entry: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_atomic.u_ctrl.c_remote && tb_top.u_dut.u_atomic.u_ctrl.push_hit);
  cov_rr4_atomic_data_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.link_rsp_valid && tb_top.link_rsp.kind == LINK_RSP_DATA && tb_top.link_rsp.error &&
      tb_top.link_rsp.tag[LinkTagW-1]);
  cov_rr4_reduce_ack_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ack_error && sent_kind[tb_top.link_rsp.tag] == LINK_REDUCE);
  cov_rr4_reset_open_entry: cover property (@(posedge clk_i)
      !rst_ni && cmb_open_before_reset);
  cov_rr5_sweep_ahead_of_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_tag_pipe.grant_sweep && tb_top.u_dut.u_tag_pipe.front_ok &&
      tb_top.u_dut.u_tag_pipe.front_yields);
  cov_rr16_written_atomic_out: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tb_top.u_dut.u_tag_pipe.c_atomic && c_op.scope == SCOPE_WG &&
      |(tb_top.u_dut.u_tag_pipe.c_fresh & tb_top.u_dut.u_tag_pipe.c_written) &&
      !tb_top.u_dut.u_tag_pipe.c_inplace);

  // an install over a written way, then a workgroup atomic in place on that way
  bit   refilled_written[int];
  logic inplace_on_refill_q;

  always @(posedge clk_i) begin
    int slot;
    inplace_on_refill_q <= 1'b0;
    if (!rst_ni) begin
      refilled_written.delete();
    end else if (tb_top.u_dut.u_tag_pipe.c_install) begin
      slot = int'(tb_top.u_dut.u_tag_pipe.c_set) * 64 + int'(tb_top.u_dut.u_tag_pipe.c_install_way);
      if (tb_top.u_dut.u_tag_pipe.c_written[tb_top.u_dut.u_tag_pipe.c_install_way]) begin
        refilled_written[slot] = 1'b1;
      end else begin
        refilled_written.delete(slot);
      end
    end else if (tb_top.u_dut.u_tag_pipe.c_inplace) begin
      slot = int'(tb_top.u_dut.u_tag_pipe.c_set) * 64 + int'(tb_top.u_dut.u_tag_pipe.c_resident_way);
      inplace_on_refill_q <= refilled_written.exists(slot);
    end
  end

  cov_rr16_inplace_after_refill: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inplace_on_refill_q);

endmodule
