module epoch_release_harness
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 2,
    parameter int unsigned WcEntries = 1,
    parameter int unsigned CmbEntries = 1,
    parameter int unsigned WriteTags = 2,
    parameter int unsigned RelQueueDepth = 2,
    parameter int unsigned InvalDepth = 2,
    parameter int unsigned Bound = 9
) (
    input logic clk_i,

    // what stage A admits this cycle
    input logic [1:0] a_kind_i,
    input logic       a_wave_i,
    input logic       a_illegal_i,
    input scope_e     a_scope_i,

    // link events
    input logic send_i,
    input logic send_tag_i,
    input logic send_wave_i,
    input logic send_phase_i,
    input logic ack_i,
    input logic ack_tag_i,
    input logic ack_error_i,
    input logic inval_ready_i
);

  localparam logic [1:0] KindNone = 2'd0;
  localparam logic [1:0] KindRelease = 2'd1;
  localparam logic [1:0] KindFlip = 2'd2;
  localparam logic [1:0] KindStore = 2'd3;
  localparam int unsigned CountMax = WcEntries + CmbEntries + WriteTags;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // stages T and C of the pipe
  logic        [         1:0] t_kind_q;
  logic        [         1:0] c_kind_q;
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
    a_op.src = a_kind_i == KindFlip ? SRC_RELFLIP : SRC_FRONT;
    a_op.op = a_kind_i == KindStore ? OP_STORE : OP_RELEASE;
    a_op.wave = a_kind_i == KindFlip ? relflip_wave : wave_t'(a_wave_i);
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
    sent_entry.kind = LINK_WRITE;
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
      .sent_waves_i(Waves'(1) << send_wave_i),
      .sent_phases_i(Waves'(send_phase_i) << send_wave_i),
      .ack_valid_i(ack_i),
      .ack_tag_i(write_tag(LinkIdxW'(ack_tag_i))),
      .ack_error_i,
      .relflip_valid_o(relflip_valid),
      .relflip_wave_o(relflip_wave),
      .relflip_ready_i(a_kind_i == KindFlip),
      .sysrel_valid_o(sysrel_valid),
      .sysrel_wave_o(sysrel_wave),
      .sysrel_ready_i(1'b0),
      .inval_valid_o(inval_valid),
      .inval_line_o(inval_line),
      .inval_ready_i,
      .rel_cpl_valid_o(rel_cpl_valid),
      .rel_cpl_ready_i(1'b1),
      .rel_cpl_o(rel_cpl),
      .release_done_o(release_done)
  );

  // writes of each wave: joined and not sent per phase, then sent and not acknowledged by tag
  logic [2:0] unsent_q   [Waves][2];
  logic       tag_busy_q [WriteTags];
  logic       tag_wave_q [WriteTags];
  logic [2:0] outstanding[Waves];
  logic [2:0] releases_q [Waves];
  logic [7:0] quiet_q    [Waves];

  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      outstanding[w] = unsent_q[w][0] + unsent_q[w][1];
      for (int unsigned t = 0; t < WriteTags; t++) begin
        outstanding[w] = outstanding[w] + 3'(tag_busy_q[t] && tag_wave_q[t] == w[0]);
      end
    end
  end

  // legal stage A and link
  always_comb begin
    if (rst_n) begin
      // a deferred flip is admitted when offered, and nothing else then
      assume ((a_kind_i == KindFlip) == relflip_valid);
      // device and workgroup releases, each with a free queue place
      assume (a_kind_i != KindRelease
              || (!rel_full[a_wave_i] && a_scope_i inside {SCOPE_WG, SCOPE_DEV}));
      // the counters hold every write of a wave
      assume (a_kind_i != KindStore || 32'(outstanding[a_wave_i]) < CountMax - 1);
      // a write is sent on a free tag for a wave and phase that joined it
      assume (!send_i || (!tag_busy_q[send_tag_i] && unsent_q[send_wave_i][send_phase_i] != '0));
      // an acknowledgement comes once, after its write was sent
      assume (!ack_i || tag_busy_q[ack_tag_i]);
      assume (!inval_ready_i || inval_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < Waves; w++) begin
        unsent_q[w][0] <= '0;
        unsent_q[w][1] <= '0;
        releases_q[w]  <= '0;
        quiet_q[w]     <= '0;
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        tag_busy_q[t] <= 1'b0;
        tag_wave_q[t] <= 1'b0;
      end
    end else begin
      for (int unsigned w = 0; w < Waves; w++) begin
        logic c_hit;
        c_hit = c_op_q.wave == wave_t'(w);
        for (int unsigned p = 0; p < 2; p++) begin
          unsent_q[w][p] <= unsent_q[w][p]
              + 3'(c_kind_q == KindStore && c_hit && phase[w] == p[0])
              - 3'(send_i && send_wave_i == w[0] && send_phase_i == p[0]);
        end
        releases_q[w] <= releases_q[w] + 3'(c_kind_q == KindRelease && c_hit)
            - 3'(rel_cpl_valid && rel_cpl.wave == wave_t'(w));
        if (outstanding[w] != '0 || (c_hit && c_kind_q inside {KindRelease, KindStore})) begin
          quiet_q[w] <= '0;
        end else if (quiet_q[w] != '1) begin
          quiet_q[w] <= quiet_q[w] + 1'b1;
        end
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        if (ack_i && ack_tag_i == t[0]) tag_busy_q[t] <= 1'b0;
        if (send_i && send_tag_i == t[0]) begin
          tag_busy_q[t] <= 1'b1;
          tag_wave_q[t] <= send_wave_i;
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // every release completes within the bound after its last counted write is acknowledged,
      // or after it reached C when nothing was left to acknowledge
      for (int unsigned w = 0; w < Waves; w++) begin
        assert (32'(quiet_q[w]) < Bound || releases_q[w] == '0);
      end
      assert (!rel_cpl_valid || 32'(rel_cpl.wave) < Waves);
      assert (!sysrel_valid);
    end
  end

  logic unused;
  assign unused = ^{sysrel_wave, inval_line, release_done};

endmodule
