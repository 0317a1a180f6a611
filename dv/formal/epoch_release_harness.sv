module epoch_release_harness
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 2,
    parameter int unsigned WcEntries = 1,
    parameter int unsigned CmbEntries = 1,
    parameter int unsigned WriteTags = 2,
    parameter int unsigned RelQueueDepth = 2,
    parameter int unsigned InvalDepth = 2,
    parameter int unsigned Bound = RelQueueDepth + 6
) (
    input logic clk_i,

    // what stage A admits this cycle
    input logic   [2:0] a_kind_i,
    input logic         a_wave_i,
    input logic         a_illegal_i,
    input scope_e       a_scope_i,

    // link events
    input logic send_i,
    input logic send_system_i,
    input logic send_tag_i,
    input logic send_wave_i,
    input logic send_phase_i,
    input logic ack_i,
    input logic ack_tag_i,
    input logic ack_error_i,
    input logic inval_ready_i,

    // release lane
    input logic cpl_ready_i
);

  localparam logic [2:0] KindNone = 3'd0;
  localparam logic [2:0] KindRelease = 3'd1;
  localparam logic [2:0] KindFlip = 3'd2;
  localparam logic [2:0] KindStore = 3'd3;
  localparam logic [2:0] KindSystem = 3'd4;
  localparam int unsigned CountMax = WcEntries + CmbEntries + WriteTags;
  localparam int unsigned Depth = RelQueueDepth;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // stages T and C of the pipe
  logic        [         2:0] t_kind_q;
  logic        [         2:0] c_kind_q;
  pipe_op_t                   t_op_q;
  pipe_op_t                   c_op_q;
  pipe_op_t                   a_op;

  logic        [MaxWaves-1:0] rel_full;
  logic        [   Waves-1:0] phase;
  logic                       relflip_valid;
  wave_t                      relflip_wave;
  logic                       sysrel_valid;
  wave_t                      sysrel_wave;
  logic                       inval_valid;
  line_addr_t                 inval_line;
  logic                       rel_cpl_valid;
  cpl_t                       rel_cpl;
  logic                       release_done;
  outq_entry_t                sent_entry;

  always_comb begin
    a_op = '0;
    case (a_kind_i)
      KindFlip: begin
        a_op.src  = SRC_RELFLIP;
        a_op.wave = relflip_wave;
      end
      KindSystem: begin
        a_op.src  = SRC_SYSREL;
        a_op.wave = sysrel_wave;
      end
      default: begin
        a_op.src  = SRC_FRONT;
        a_op.wave = wave_t'(a_wave_i);
      end
    endcase
    a_op.op = a_kind_i == KindStore ? OP_STORE : OP_RELEASE;
    a_op.scope = a_scope_i;
    a_op.illegal = a_kind_i == KindRelease && a_illegal_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t_kind_q <= KindNone;
      c_kind_q <= KindNone;
    end else begin
      t_kind_q <= a_kind_i;
      c_kind_q <= t_kind_q;
    end
    t_op_q <= a_op;
    c_op_q <= t_op_q;
  end

  always_comb begin
    sent_entry = '0;
    sent_entry.kind = send_system_i ? LINK_SYS_REL : LINK_WRITE;
    sent_entry.wave = wave_t'(send_wave_i);
  end

  al1_wr_track #(
      .Waves(Waves),
      .WcEntries(WcEntries),
      .CmbEntries(CmbEntries),
      .WriteTags(WriteTags),
      .RelQueueDepth(RelQueueDepth),
      .InvalDepth(InvalDepth)
  ) u_track (
      .clk_i,
      .rst_ni(rst_n),
      .rel_full_o(rel_full),
      .a_rel_take_i(a_kind_i == KindRelease),
      .a_rel_wave_i(wave_t'(a_wave_i)),
      .c_valid_i(c_kind_q != KindNone),
      .c_op_i(c_op_q),
      .c_join_i(c_kind_q == KindStore),
      .phase_o(phase),
      .sent_valid_i(send_i),
      .sent_tag_i(write_tag(LinkIdxW'(send_tag_i))),
      .sent_entry_i(sent_entry),
      .sent_waves_i(send_system_i ? '0 : Waves'(1) << send_wave_i),
      .sent_phases_i(send_system_i ? '0 : Waves'(send_phase_i) << send_wave_i),
      .ack_valid_i(ack_i),
      .ack_tag_i(write_tag(LinkIdxW'(ack_tag_i))),
      .ack_error_i,
      .relflip_valid_o(relflip_valid),
      .relflip_wave_o(relflip_wave),
      .relflip_ready_i(a_kind_i == KindFlip),
      .sysrel_valid_o(sysrel_valid),
      .sysrel_wave_o(sysrel_wave),
      .sysrel_ready_i(a_kind_i == KindSystem),
      .inval_valid_o(inval_valid),
      .inval_line_o(inval_line),
      .inval_ready_i,
      .rel_cpl_valid_o(rel_cpl_valid),
      .rel_cpl_ready_i(cpl_ready_i),
      .rel_cpl_o(rel_cpl),
      .release_done_o(release_done)
  );

  // writes of each wave: joined and not sent per phase, then sent and not acknowledged by tag
  logic [2:0] unsent_q       [    Waves] [2];
  logic       system_unsent_q[    Waves];
  logic       tag_busy_q     [WriteTags];
  logic       tag_system_q   [WriteTags];
  logic       tag_wave_q     [WriteTags];
  logic       tag_phase_q    [WriteTags];
  logic [2:0] outstanding    [    Waves];
  logic [2:0] phase_writes   [    Waves] [2];

  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        phase_writes[w][p] = unsent_q[w][p];
        for (int unsigned t = 0; t < WriteTags; t++) begin
          phase_writes[w][p] = phase_writes[w][p] + 3'(tag_busy_q[t] && !tag_system_q[t]
              && tag_wave_q[t] == w[0] && tag_phase_q[t] == p[0]);
        end
      end
      outstanding[w] = phase_writes[w][0] + phase_writes[w][1];
    end
  end

  // legal stage A, link and lane
  always_comb begin
    if (rst_n) begin
      // internal operations only when offered, but not necessarily at once
      assume (a_kind_i != KindFlip || relflip_valid);
      assume (a_kind_i != KindSystem || sysrel_valid);
      assume (a_kind_i <= KindSystem);
      // releases of each scope, each with a free queue place, where workgroup and device scope
      // are sequenced alike
      assume (a_kind_i != KindRelease
              || (!rel_full[a_wave_i] && a_scope_i inside {SCOPE_DEV, SCOPE_SYS}));
      // the counters hold every write of a wave
      assume (a_kind_i != KindStore || 32'(outstanding[a_wave_i]) < CountMax - 1);
      // a write is sent on a free tag for a wave and phase that joined it, and a system release
      // message after its operation passed C
      assume (!send_i || !tag_busy_q[send_tag_i]);
      assume (!send_i || send_system_i || unsent_q[send_wave_i][send_phase_i] != '0);
      assume (!send_i || !send_system_i || system_unsent_q[send_wave_i]);
      // an acknowledgement comes once, after its message was sent
      assume (!ack_i || tag_busy_q[ack_tag_i]);
      // stage A takes an invalidate at once
      assume (inval_ready_i == inval_valid);
      // fields that nothing reads are held at zero, which keeps the search small
      assume (a_kind_i == KindRelease || (!a_illegal_i && a_scope_i == SCOPE_WG));
      assume (a_kind_i inside {KindRelease, KindStore} || !a_wave_i);
      assume (send_i || (!send_system_i && !send_tag_i && !send_wave_i && !send_phase_i));
      assume (!send_system_i || !send_phase_i);
      assume (ack_i || (!ack_tag_i && !ack_error_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < Waves; w++) begin
        unsent_q[w][0] <= '0;
        unsent_q[w][1] <= '0;
        system_unsent_q[w] <= 1'b0;
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        tag_busy_q[t]   <= 1'b0;
        tag_system_q[t] <= 1'b0;
        tag_wave_q[t]   <= 1'b0;
        tag_phase_q[t]  <= 1'b0;
      end
    end else begin
      for (int unsigned w = 0; w < Waves; w++) begin
        logic c_hit;
        c_hit = c_op_q.wave == wave_t'(w);
        for (int unsigned p = 0; p < 2; p++) begin
          unsent_q[w][p] <= unsent_q[w][p]
              + 3'(c_kind_q == KindStore && c_hit && phase[w] == p[0])
              - 3'(send_i && !send_system_i && send_wave_i == w[0] && send_phase_i == p[0]);
        end
        if (c_kind_q == KindSystem && c_hit) system_unsent_q[w] <= 1'b1;
        else if (send_i && send_system_i && send_wave_i == w[0]) system_unsent_q[w] <= 1'b0;
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        if (ack_i && ack_tag_i == t[0]) tag_busy_q[t] <= 1'b0;
        if (send_i && send_tag_i == t[0]) begin
          tag_busy_q[t]   <= 1'b1;
          tag_system_q[t] <= send_system_i;
          tag_wave_q[t]   <= send_wave_i;
          tag_phase_q[t]  <= send_phase_i;
        end
      end
    end
  end

  // Releases of each wave from C until the lane takes their completion, oldest first. A release
  // is cut by its own flip at C, seen as a change of the phase in the next cycle, or by the
  // deferred flip at C. From then on it waits on the writes of the phase it left and, for a
  // system release, on the acknowledgement of its own message. Before that it waits on nothing
  // of its own, only behind the releases ahead of it.
  logic             rel_valid_q   [Waves][Depth];
  logic             rel_legal_q   [Waves][Depth];
  logic             rel_system_q  [Waves][Depth];
  logic             rel_new_q     [Waves][Depth];
  logic             rel_cut_q     [Waves][Depth];
  logic             rel_phase_q   [Waves][Depth];
  logic             rel_acked_q   [Waves][Depth];
  logic             rel_drained_q [Waves][Depth];
  logic [      3:0] rel_wait_q    [Waves][Depth];
  logic [Waves-1:0] phase_last_q;
  logic [      2:0] c_kind_last_q;
  logic             c_wave_last_q;

  logic             rel_cut       [Waves][Depth];
  logic             rel_phase     [Waves][Depth];
  logic             rel_drained   [Waves][Depth];
  logic             rel_blocked   [Waves][Depth];
  logic [Waves-1:0] toggle;
  logic [Waves-1:0] flip_now;
  logic [Waves-1:0] released_by;
  logic [Waves-1:0] held;
  logic [Waves-1:0] system_ack;

  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      logic blocked;
      toggle[w] = phase[w] != phase_last_q[w];
      flip_now[w] = c_kind_q == KindFlip && c_op_q.wave == wave_t'(w);
      released_by[w] = c_kind_last_q == KindRelease && c_wave_last_q == w[0];
      system_ack[w] = ack_i && tag_system_q[ack_tag_i] && tag_wave_q[ack_tag_i] == w[0];
      // the lane, or the flip at A, is taken by another wave or not ready
      held[w] = (u_track.head_done[w] && !u_track.pop[w])
          || (u_track.relflip_want[w] && !u_track.relflip_admit[w])
          || (rel_cpl_valid && rel_cpl.wave == wave_t'(w) && !cpl_ready_i);
      blocked = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        logic cut_release;
        logic cut_flip;
        cut_release = rel_valid_q[w][i] && rel_legal_q[w][i] && !rel_cut_q[w][i] && toggle[w]
            && released_by[w] && rel_new_q[w][i];
        cut_flip = rel_valid_q[w][i] && rel_legal_q[w][i] && !rel_cut_q[w][i] && flip_now[w];
        rel_cut[w][i] = rel_cut_q[w][i] || cut_release || cut_flip;
        rel_phase[w][i] = rel_phase_q[w][i];
        if (cut_release) rel_phase[w][i] = phase_last_q[w];
        if (cut_flip) rel_phase[w][i] = phase[w];
        // a phase is reused only once drained, so a drained release stays drained
        rel_drained[w][i] = rel_drained_q[w][i] || (rel_cut[w][i]
            && phase_writes[w][rel_phase[w][i]] == '0 && (!rel_system_q[w][i] || rel_acked_q[w][i]));
        blocked = blocked
            || (rel_valid_q[w][i] && rel_legal_q[w][i] && rel_cut[w][i] && !rel_drained[w][i]);
        rel_blocked[w][i] = blocked;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_last_q  <= '0;
      c_kind_last_q <= KindNone;
      c_wave_last_q <= 1'b0;
      for (int unsigned w = 0; w < Waves; w++) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          rel_valid_q[w][i]  <= 1'b0;
          rel_legal_q[w][i]  <= 1'b0;
          rel_system_q[w][i] <= 1'b0;
          rel_new_q[w][i]    <= 1'b0;
          rel_cut_q[w][i]    <= 1'b0;
          rel_phase_q[w][i]  <= 1'b0;
          rel_acked_q[w][i]  <= 1'b0;
          rel_drained_q[w][i] <= 1'b0;
          rel_wait_q[w][i]   <= '0;
        end
      end
    end else begin
      phase_last_q  <= phase;
      c_kind_last_q <= c_kind_q;
      c_wave_last_q <= c_op_q.wave[0];
      for (int unsigned w = 0; w < Waves; w++) begin
        logic       valid  [Depth];
        logic       legal  [Depth];
        logic       system [Depth];
        logic       fresh  [Depth];
        logic       cut    [Depth];
        logic       phases [Depth];
        logic       acked  [Depth];
        logic       drained[Depth];
        logic [3:0] waits  [Depth];
        logic       acking;
        logic       placed;

        // counts and acknowledgements
        acking = system_ack[w];
        for (int unsigned i = 0; i < Depth; i++) begin
          valid[i] = rel_valid_q[w][i];
          legal[i] = rel_legal_q[w][i];
          system[i] = rel_system_q[w][i];
          fresh[i] = 1'b0;
          cut[i] = rel_cut[w][i];
          phases[i] = rel_phase[w][i];
          acked[i] = rel_acked_q[w][i];
          drained[i] = rel_drained[w][i];
          if (acking && valid[i] && system[i] && cut[i] && !acked[i]) begin
            acked[i] = 1'b1;
            acking   = 1'b0;
          end
          if (rel_blocked[w][i]) waits[i] = '0;
          else if (held[w] || rel_wait_q[w][i] == '1) waits[i] = rel_wait_q[w][i];
          else waits[i] = rel_wait_q[w][i] + 1'b1;
        end

        // completion taken by the lane
        if (rel_cpl_valid && cpl_ready_i && rel_cpl.wave == wave_t'(w)) begin
          for (int unsigned i = 0; i + 1 < Depth; i++) begin
            valid[i] = valid[i+1];
            legal[i] = legal[i+1];
            system[i] = system[i+1];
            cut[i] = cut[i+1];
            phases[i] = phases[i+1];
            acked[i] = acked[i+1];
            drained[i] = drained[i+1];
            waits[i] = waits[i+1];
          end
          valid[Depth-1] = 1'b0;
        end

        // release at C
        placed = 1'b0;
        for (int unsigned i = 0; i < Depth; i++) begin
          if (!placed && !valid[i] && c_kind_q == KindRelease && c_op_q.wave == wave_t'(w)) begin
            placed = 1'b1;
            valid[i] = 1'b1;
            legal[i] = !c_op_q.illegal;
            system[i] = c_op_q.scope == SCOPE_SYS;
            fresh[i] = 1'b1;
            cut[i] = 1'b0;
            phases[i] = 1'b0;
            acked[i] = 1'b0;
            drained[i] = 1'b0;
            waits[i] = '0;
          end
        end

        for (int unsigned i = 0; i < Depth; i++) begin
          rel_valid_q[w][i]  <= valid[i];
          rel_legal_q[w][i]  <= legal[i];
          rel_system_q[w][i] <= system[i];
          rel_new_q[w][i]    <= fresh[i];
          rel_cut_q[w][i]    <= cut[i];
          rel_phase_q[w][i]  <= phases[i];
          rel_acked_q[w][i]  <= acked[i];
          rel_drained_q[w][i] <= drained[i];
          rel_wait_q[w][i]   <= waits[i];
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      for (int unsigned w = 0; w < Waves; w++) begin
        // every release completes within the bound after the acknowledgement of the last write
        // it waits on, or after it reached C
        for (int unsigned i = 0; i < Depth; i++) begin
          assert (!rel_valid_q[w][i] || 32'(rel_wait_q[w][i]) < Bound);
        end
      end
      assert (!rel_cpl_valid || 32'(rel_cpl.wave) < Waves);
    end
  end

  logic unused;
  assign unused = ^{inval_line, release_done};

endmodule
