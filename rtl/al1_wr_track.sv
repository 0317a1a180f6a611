`include "al1_assert.svh"

module al1_wr_track
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned WcEntries = 8,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned RelQueueDepth = 4,
    parameter int unsigned InvalDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // release reservation at A
    output logic  [MaxWaves-1:0] rel_full_o,
    input  logic                 a_rel_take_i,
    input  wave_t                a_rel_wave_i,

    // stage C
    input  logic                 c_valid_i,
    input  pipe_op_t             c_op_i,
    input  logic                 c_join_i,
    output logic     [Waves-1:0] phase_o,

    // link events
    input logic                    sent_valid_i,
    input link_tag_t               sent_tag_i,
    input outq_entry_t             sent_entry_i,
    input logic        [Waves-1:0] sent_waves_i,
    input logic        [Waves-1:0] sent_phases_i,
    input logic                    ack_valid_i,
    input link_tag_t               ack_tag_i,
    input logic                    ack_error_i,

    // internal operations offered to A
    output logic                      relflip_valid_o,
    output wave_t                     relflip_wave_o,
    input  logic                      relflip_ready_i,
    output logic                      sysrel_valid_o,
    output wave_t                     sysrel_wave_o,
    input  logic                      sysrel_ready_i,
    output logic                      inval_valid_o,
    output line_addr_t                inval_line_o,
    output logic       [LinkIdxW-1:0] inval_tag_o,
    input  logic                      inval_ready_i,

    // release lane
    output logic rel_cpl_valid_o,
    input  logic rel_cpl_ready_i,
    output cpl_t rel_cpl_o,
    output logic release_done_o
);

  // a wave is counted at most once per message, and a message holds an entry or a write tag
  localparam int unsigned CountMax = WcEntries + CmbEntries + WriteTags;
  localparam int unsigned CountW = $clog2(CountMax + 1);
  localparam int unsigned TagIdxW = WriteTags > 1 ? $clog2(WriteTags) : 1;
  localparam int unsigned Phases = 2;
  localparam int unsigned OccupancyW = $clog2(RelQueueDepth + 1);
  localparam int unsigned SlotW = RelQueueDepth > 1 ? $clog2(RelQueueDepth) : 1;
  localparam int unsigned WaveIdxW = Waves > 1 ? $clog2(Waves) : 1;
  localparam int unsigned Lanes = Waves + 1;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned LanePtrW = $clog2(Lanes + 1);
  localparam int unsigned WavePtrW = $clog2(Waves + 1);

  typedef enum logic [2:0] {
    REL_DEFER      = 3'd0,
    REL_DRAIN      = 3'd1,
    REL_SYS_ISSUED = 3'd2,
    REL_SYS_ACK    = 3'd3,
    REL_DONE       = 3'd4
  } rel_state_e;

  typedef struct packed {
    logic       valid;
    rel_state_e state;
    logic       sys;
    logic       illegal;
    logic       error;
    logic       old_phase;
  } rel_entry_t;

  typedef enum logic [1:0] {
    TRACK_NONE   = 2'd0,
    TRACK_WRITE  = 2'd1,
    TRACK_SYSREL = 2'd2
  } track_kind_e;

  typedef struct packed {
    track_kind_e      kind;
    logic [Waves-1:0] waves;
    logic [Waves-1:0] phases;
    line_addr_t       line;
  } track_rec_t;

  // round-robin pick starting at ptr, over the first n bits of req
  function automatic logic [LaneW-1:0] rr_pick(logic [Lanes-1:0] req, int unsigned ptr,
                                               int unsigned n);
    logic found;
    logic [LaneW-1:0] pick;
    found = 1'b0;
    pick  = '0;
    for (int unsigned i = 0; i < n; i++) begin
      if (!found && req[i] && i >= ptr) begin
        found = 1'b1;
        pick  = LaneW'(i);
      end
    end
    for (int unsigned i = 0; i < n; i++) begin
      if (!found && req[i]) begin
        found = 1'b1;
        pick  = LaneW'(i);
      end
    end
    return pick;
  endfunction

  // stage C decode
  logic                                  c_front;
  logic                                  c_release;
  logic                                  c_release_legal;
  logic                                  c_relflip;
  logic                                  c_sysrel;
  logic                                  c_wave_in_range;
  logic       [               Waves-1:0] c_wave_hit;

  // per-wave state
  logic       [               Waves-1:0] phase_q;
  logic       [               Waves-1:0] phase_d;
  logic       [              CountW-1:0] count_q            [ Waves] [       Phases];
  logic       [              CountW-1:0] count_d            [ Waves] [       Phases];
  logic       [               Waves-1:0] count_zero         [Phases];
  logic       [               Waves-1:0] err_q;
  logic       [               Waves-1:0] err_d;
  logic       [               Waves-1:0] flip;
  logic       [               Waves-1:0] relflip_busy_q;
  logic       [          OccupancyW-1:0] occupancy_q        [ Waves];
  logic       [          OccupancyW-1:0] occupancy_d        [ Waves];
  rel_entry_t                            rel_q              [ Waves] [RelQueueDepth];
  rel_entry_t                            rel_d              [ Waves] [RelQueueDepth];

  // per-wave views of the release queue
  logic       [               Waves-1:0] pending;
  logic       [               SlotW-1:0] work_slot          [ Waves];
  logic       [               SlotW-1:0] tail_slot          [ Waves];
  logic       [               Waves-1:0] head_done;
  logic       [               Waves-1:0] relflip_want;
  logic       [               Waves-1:0] sysrel_want;
  logic       [               Waves-1:0] relflip_admit;
  logic       [               Waves-1:0] sysrel_admit;
  logic       [               Waves-1:0] pop;
  logic       [               Waves-1:0] report;

  // acknowledgement stage
  track_rec_t                            sent_rec;
  track_rec_t                            ack_rec;
  logic                                  ack_valid_q;
  logic                                  ack_error_q;
  logic       [            LinkIdxW-1:0] ack_index_q;
  logic                                  ack_write;
  logic                                  ack_sysrel;
  logic                                  inval_push;
  logic                                  inval_full;
  logic                                  inval_empty;
  logic       [$clog2(InvalDepth+1)-1:0] inval_count_unused;

  // arbiters and the lane
  logic       [            WavePtrW-1:0] relflip_ptr_q;
  logic       [            WavePtrW-1:0] sysrel_ptr_q;
  logic       [            LanePtrW-1:0] lane_ptr_q;
  logic       [               Lanes-1:0] lane_req;
  logic       [               LaneW-1:0] lane_pick;
  logic                                  lane_load;
  logic                                  lane_fire;
  logic       [               LaneW-1:0] relflip_pick;
  logic       [               LaneW-1:0] sysrel_pick;
  cpl_t                                  lane_next;

  // waves outside the build
  logic                                  stray_push;
  logic                                  stray_pop;
  logic                                  stray_full;
  logic                                  stray_empty;
  wave_t                                 stray_wave;

  always_comb begin
    c_front = c_valid_i && c_op_i.src == SRC_FRONT;
    c_release = c_front && c_op_i.op == OP_RELEASE;
    c_release_legal = c_release && !c_op_i.illegal;
    c_relflip = c_valid_i && c_op_i.src == SRC_RELFLIP;
    c_sysrel = c_valid_i && c_op_i.src == SRC_SYSREL;
    c_wave_in_range = 32'(c_op_i.wave) < Waves;
    for (int unsigned w = 0; w < Waves; w++) begin
      c_wave_hit[w] = c_op_i.wave == wave_t'(w);
    end
  end

  assign phase_o = phase_q;

  // queue views from flops
  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      pending[w]   = 1'b0;
      work_slot[w] = '0;
      tail_slot[w] = SlotW'(RelQueueDepth - 1);
      for (int i = RelQueueDepth - 1; i >= 0; i--) begin
        if (rel_q[w][i].valid && rel_q[w][i].state != REL_DONE) begin
          pending[w]   = 1'b1;
          work_slot[w] = SlotW'(i);
        end
        if (!rel_q[w][i].valid) tail_slot[w] = SlotW'(i);
      end
      head_done[w] = rel_q[w][0].valid && rel_q[w][0].state == REL_DONE;
    end
    for (int unsigned p = 0; p < Phases; p++) begin
      for (int unsigned w = 0; w < Waves; w++) begin
        count_zero[p][w] = count_q[w][p] == '0;
      end
    end
    for (int unsigned w = 0; w < Waves; w++) begin
      rel_state_e work_state;
      logic       work_sys;
      logic       work_phase;
      work_state = rel_q[w][work_slot[w]].state;
      work_sys = rel_q[w][work_slot[w]].sys;
      work_phase = rel_q[w][work_slot[w]].old_phase;
      relflip_want[w] = pending[w] && work_state == REL_DEFER && !relflip_busy_q[w];
      sysrel_want[w] = pending[w] && work_state == REL_DRAIN && work_sys
          && count_zero[work_phase][w];
    end
  end

  // deferred flips and system releases offered to A
  always_comb begin
    logic [Lanes-1:0] req;
    req = '0;
    req[Waves-1:0] = relflip_want;
    relflip_pick = rr_pick(req, 32'(relflip_ptr_q), Waves);
    req[Waves-1:0] = sysrel_want;
    sysrel_pick = rr_pick(req, 32'(sysrel_ptr_q), Waves);
  end

  assign relflip_valid_o = |relflip_want;
  assign relflip_wave_o  = wave_t'(relflip_pick);
  assign sysrel_valid_o  = |sysrel_want;
  assign sysrel_wave_o   = wave_t'(sysrel_pick);

  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      relflip_admit[w] = relflip_ready_i && relflip_pick == LaneW'(w);
      sysrel_admit[w]  = sysrel_ready_i && sysrel_pick == LaneW'(w);
    end
  end

  // release queues, phases and counters
  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      rel_entry_t queue   [RelQueueDepth];
      rel_entry_t work;
      rel_entry_t fresh;
      logic       enqueue;

      for (int unsigned i = 0; i < RelQueueDepth; i++) queue[i] = rel_q[w][i];

      // oldest release still working
      work = queue[work_slot[w]];
      if (pending[w]) begin
        case (work.state)
          REL_DRAIN: begin
            if (count_zero[work.old_phase][w]) begin
              if (!work.sys) begin
                work.state = REL_DONE;
              end else if (sysrel_admit[w]) begin
                work.state = REL_SYS_ISSUED;
              end
            end
          end
          REL_SYS_ISSUED: begin
            if (c_sysrel && c_wave_hit[w]) work.state = REL_SYS_ACK;
          end
          REL_SYS_ACK: begin
            if (ack_sysrel && ack_rec.waves[w]) begin
              work.state = REL_DONE;
              work.error = work.error | ack_error_q;
            end
          end
          default: ;
        endcase
      end
      queue[work_slot[w]] = work;

      // a deferred flip is shared by every release deferred so far
      if (c_relflip && c_wave_hit[w]) begin
        for (int unsigned i = 0; i < RelQueueDepth; i++) begin
          if (queue[i].valid && queue[i].state == REL_DEFER) begin
            queue[i].state = REL_DRAIN;
            queue[i].old_phase = phase_q[w];
          end
        end
      end

      // new release at C
      enqueue = c_release && c_wave_hit[w] && c_wave_in_range;
      fresh.valid = 1'b1;
      fresh.sys = c_op_i.scope == SCOPE_SYS;
      fresh.old_phase = phase_q[w];
      fresh.illegal = c_op_i.illegal;
      fresh.error = c_op_i.illegal;
      if (c_op_i.illegal) begin
        fresh.state = REL_DONE;
        fresh.sys   = 1'b0;
      end else if (pending[w]) begin
        fresh.state = REL_DEFER;
      end else if (!fresh.sys && count_zero[phase_q[w]][w]) begin
        fresh.state = REL_DONE;
      end else begin
        fresh.state = REL_DRAIN;
      end
      if (enqueue) queue[tail_slot[w]] = fresh;

      // completion leaves for the lane
      if (pop[w]) begin
        for (int unsigned i = 0; i + 1 < RelQueueDepth; i++) queue[i] = queue[i+1];
        queue[RelQueueDepth-1] = '0;
      end

      for (int unsigned i = 0; i < RelQueueDepth; i++) rel_d[w][i] = queue[i];

      // phase flip at C
      flip[w] = c_wave_hit[w] && ((c_release_legal && !pending[w]) || c_relflip);
      phase_d[w] = phase_q[w] ^ flip[w];

      // outstanding counters per phase
      // The join comes after the in-place decision at C, late in the cycle, so both next counts
      // are formed ahead of it and the join only selects one.
      for (int unsigned p = 0; p < Phases; p++) begin
        logic              inc;
        logic              dec;
        logic [CountW-1:0] count_held;
        logic [CountW-1:0] count_joined;
        inc = c_join_i && c_wave_hit[w] && phase_q[w] == p[0];
        dec = ack_write && ack_rec.waves[w] && ack_rec.phases[w] == p[0];
        count_held = count_q[w][p] - CountW'(dec);
        count_joined = count_q[w][p] + CountW'(!dec);
        count_d[w][p] = inc ? count_joined : count_held;
      end

      // A write error goes to the next legal release of the wave to leave on the lane, whatever
      // its phase, because a release older than the failed write can be the first to complete.
      err_d[w] = (err_q[w] && !report[w]) || (ack_write && ack_error_q && ack_rec.waves[w]);

      // reservations, released when the completion is accepted
      occupancy_d[w] = occupancy_q[w] + OccupancyW'(a_rel_take_i && a_rel_wave_i == wave_t'(w))
          - OccupancyW'(lane_fire && rel_cpl_o.wave == wave_t'(w));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      relflip_busy_q <= '0;
      err_q <= '0;
      for (int unsigned w = 0; w < Waves; w++) begin
        count_q[w][0]  <= '0;
        count_q[w][1]  <= '0;
        occupancy_q[w] <= '0;
        for (int unsigned i = 0; i < RelQueueDepth; i++) rel_q[w][i] <= '0;
      end
    end else begin
      phase_q <= phase_d;
      err_q   <= err_d;
      for (int unsigned w = 0; w < Waves; w++) begin
        count_q[w][0]  <= count_d[w][0];
        count_q[w][1]  <= count_d[w][1];
        occupancy_q[w] <= occupancy_d[w];
        for (int unsigned i = 0; i < RelQueueDepth; i++) rel_q[w][i] <= rel_d[w][i];
        if (relflip_admit[w]) relflip_busy_q[w] <= 1'b1;
        else if (c_relflip && c_wave_hit[w]) relflip_busy_q[w] <= 1'b0;
      end
    end
  end

  // tracking table by write tag
  always_comb begin
    sent_rec.kind   = TRACK_NONE;
    sent_rec.waves  = '0;
    sent_rec.phases = sent_phases_i;
    sent_rec.line   = sent_entry_i.line;
    if (sent_entry_i.kind inside {LINK_WRITE, LINK_REDUCE, LINK_ATOMIC}) begin
      sent_rec.kind  = TRACK_WRITE;
      sent_rec.waves = sent_waves_i;
    end else if (sent_entry_i.kind == LINK_SYS_REL) begin
      sent_rec.kind = TRACK_SYSREL;
      for (int unsigned w = 0; w < Waves; w++) begin
        sent_rec.waves[w] = sent_entry_i.wave == wave_t'(w);
      end
    end
  end

  al1_ram_1r1w #(
      .Depth(WriteTags),
      .Width($bits(track_rec_t))
  ) u_table (
      .clk_i,
      .re_i   (ack_valid_i),
      .raddr_i(ack_tag_i[TagIdxW-1:0]),
      .rdata_o(ack_rec),
      .we_i   (sent_valid_i),
      .waddr_i(sent_tag_i[TagIdxW-1:0]),
      .wdata_i(sent_rec)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_error_q <= 1'b0;
      ack_index_q <= '0;
    end else begin
      ack_valid_q <= ack_valid_i;
      ack_error_q <= ack_valid_i && ack_error_i;
      if (ack_valid_i) ack_index_q <= ack_tag_i[LinkIdxW-1:0];
    end
  end

  assign ack_write  = ack_valid_q && ack_rec.kind == TRACK_WRITE;
  assign ack_sysrel = ack_valid_q && ack_rec.kind == TRACK_SYSREL;

  // Lines to invalidate after a failed write, with the write tag that the link holds until the
  // invalidate is admitted. Stage A takes each one in the cycle after its push, so the queue holds
  // one entry between cycles. The second place lets a push on the next acknowledgement meet that
  // pop, because the FIFO reports full at its depth whether or not it pops.
  assign inval_push = ack_write && ack_error_q;

  al1_fifo #(
      .Depth(InvalDepth),
      .Width(LinkIdxW + LineAddrW)
  ) u_inval (
      .clk_i,
      .rst_ni,
      .push_i (inval_push && !inval_full),
      .data_i ({ack_index_q, ack_rec.line}),
      .full_o (inval_full),
      .pop_i  (inval_ready_i),
      .data_o ({inval_tag_o, inval_line_o}),
      .empty_o(inval_empty),
      .count_o(inval_count_unused)
  );

  assign inval_valid_o = !inval_empty;

  // releases from waves outside the build complete with an error, in order
  if (Waves < MaxWaves) begin : g_stray
    logic [OccupancyW-1:0] stray_occupancy_q;
    logic [OccupancyW-1:0] stray_count_unused;
    logic                  stray_take;
    logic                  stray_done;

    assign stray_push = c_release && !c_wave_in_range;
    assign stray_take = a_rel_take_i && 32'(a_rel_wave_i) >= Waves;
    assign stray_done = lane_fire && 32'(rel_cpl_o.wave) >= Waves;

    al1_fifo #(
        .Depth(RelQueueDepth),
        .Width(WaveW)
    ) u_stray (
        .clk_i,
        .rst_ni,
        .push_i (stray_push),
        .data_i (c_op_i.wave),
        .full_o (stray_full),
        .pop_i  (stray_pop),
        .data_o (stray_wave),
        .empty_o(stray_empty),
        .count_o(stray_count_unused)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stray_occupancy_q <= '0;
      end else begin
        stray_occupancy_q <= stray_occupancy_q + OccupancyW'(stray_take) - OccupancyW'(stray_done);
      end
    end

    always_comb begin
      rel_full_o = '1;
      for (int unsigned w = 0; w < Waves; w++) begin
        rel_full_o[w] = occupancy_q[w] >= OccupancyW'(RelQueueDepth);
      end
      for (int unsigned w = Waves; w < MaxWaves; w++) begin
        rel_full_o[w] = stray_occupancy_q >= OccupancyW'(RelQueueDepth);
      end
    end

    `AL1_ASSERT_NEVER(StrayOverflow, stray_push && stray_full)
    `AL1_ASSERT_NEVER(StrayTakeWhenFull,
                      stray_take && stray_occupancy_q >= OccupancyW'(RelQueueDepth))
  end else begin : g_no_stray
    logic unused_stray;
    assign stray_full   = 1'b1;
    assign stray_empty  = 1'b1;
    assign stray_wave   = '0;
    assign stray_push   = 1'b0;
    assign unused_stray = ^{stray_pop, stray_full, stray_push};
    always_comb begin
      for (int unsigned w = 0; w < MaxWaves; w++) begin
        rel_full_o[w] = occupancy_q[w] >= OccupancyW'(RelQueueDepth);
      end
    end
  end

  // release lane, round-robin across waves
  always_comb begin
    lane_req = '0;
    lane_req[Waves-1:0] = head_done;
    lane_req[Waves] = !stray_empty;
    lane_pick = rr_pick(lane_req, 32'(lane_ptr_q), Lanes);
    lane_load = |lane_req && (!rel_cpl_valid_o || rel_cpl_ready_i);
    stray_pop = lane_load && lane_pick == LaneW'(Waves);
    for (int unsigned w = 0; w < Waves; w++) begin
      pop[w] = lane_load && lane_pick == LaneW'(w);
      report[w] = pop[w] && !rel_q[w][0].illegal;
    end
    if (lane_pick == LaneW'(Waves)) begin
      lane_next.wave  = stray_wave;
      lane_next.error = 1'b1;
    end else begin
      lane_next.wave = wave_t'(lane_pick);
      lane_next.error = rel_q[lane_pick[WaveIdxW-1:0]][0].error
          || (err_q[lane_pick[WaveIdxW-1:0]] && !rel_q[lane_pick[WaveIdxW-1:0]][0].illegal);
    end
  end

  assign lane_fire = rel_cpl_valid_o && rel_cpl_ready_i;
  assign release_done_o = lane_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_cpl_valid_o <= 1'b0;
      lane_ptr_q <= '0;
      relflip_ptr_q <= '0;
      sysrel_ptr_q <= '0;
    end else begin
      if (lane_load) begin
        rel_cpl_valid_o <= 1'b1;
        lane_ptr_q <= LanePtrW'(lane_pick) + 1'b1;
      end else if (rel_cpl_ready_i) begin
        rel_cpl_valid_o <= 1'b0;
      end
      if (relflip_ready_i) relflip_ptr_q <= WavePtrW'(relflip_pick) + 1'b1;
      if (sysrel_ready_i) sysrel_ptr_q <= WavePtrW'(sysrel_pick) + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_load) rel_cpl_o <= lane_next;
  end

  // checks
  logic [Waves-1:0] count_underflow;
  logic [Waves-1:0] count_overflow;
  logic [Waves-1:0] flip_undrained;
  logic [Waves-1:0] queue_overflow;
  logic [Waves-1:0] occupancy_bad;
  logic [Waves-1:0] relflip_stray;
  logic [Waves-1:0] sysrel_stray;
  logic [Waves-1:0] ack_stray;
  logic [Waves-1:0] queue_gap;

  always_comb begin
    for (int unsigned w = 0; w < Waves; w++) begin
      rel_state_e work_state;
      work_state = rel_q[w][work_slot[w]].state;
      count_underflow[w] = 1'b0;
      count_overflow[w] = 1'b0;
      for (int unsigned p = 0; p < Phases; p++) begin
        logic inc;
        logic dec;
        inc = c_join_i && c_wave_hit[w] && phase_q[w] == p[0];
        dec = ack_write && ack_rec.waves[w] && ack_rec.phases[w] == p[0];
        if (dec && !inc && count_q[w][p] == '0) count_underflow[w] = 1'b1;
        if (inc && !dec && count_q[w][p] == CountW'(CountMax)) count_overflow[w] = 1'b1;
      end
      flip_undrained[w] = flip[w] && !count_zero[!phase_q[w]][w];
      queue_overflow[w] = c_release && c_wave_hit[w] && c_wave_in_range
          && rel_q[w][RelQueueDepth-1].valid;
      occupancy_bad[w] = occupancy_q[w] > OccupancyW'(RelQueueDepth) || (a_rel_take_i
          && a_rel_wave_i == wave_t'(w) && occupancy_q[w] >= OccupancyW'(RelQueueDepth));
      relflip_stray[w] = c_relflip && c_wave_hit[w] && !(pending[w] && work_state == REL_DEFER);
      sysrel_stray[w] = c_sysrel && c_wave_hit[w] && !(pending[w] && work_state == REL_SYS_ISSUED);
      ack_stray[w] = ack_sysrel && ack_rec.waves[w] && !(pending[w] && work_state == REL_SYS_ACK);
      queue_gap[w] = 1'b0;
      for (int unsigned i = 0; i + 1 < RelQueueDepth; i++) begin
        if (!rel_q[w][i].valid && rel_q[w][i+1].valid) queue_gap[w] = 1'b1;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{c_op_i, sent_entry_i};

  `AL1_ASSERT_NEVER(CountUnderflow, |count_underflow)
  `AL1_ASSERT_NEVER(CountOverflow, |count_overflow)
  `AL1_ASSERT_NEVER(FlipBeforeDrain, |flip_undrained)
  `AL1_ASSERT_NEVER(ReleaseQueueOverflow, |queue_overflow)
  `AL1_ASSERT_NEVER(ReservationBroken, |occupancy_bad)
  `AL1_ASSERT_NEVER(RelflipWithoutDeferred, |relflip_stray)
  `AL1_ASSERT_NEVER(SysrelOutOfTurn, |sysrel_stray)
  `AL1_ASSERT_NEVER(SysrelAckOutOfTurn, |ack_stray)
  `AL1_ASSERT_NEVER(ReleaseQueueGap, |queue_gap)
  `AL1_ASSERT_NEVER(InvalOverflow, inval_push && inval_full)

  // Stage A takes an invalidate at once, so each one is admitted in the cycle after its push,
  // four cycles after its acknowledgement beat arrived (five when it waited behind a cut-off
  // atomic). The cycle count after which a load no longer sees a failed write rests on this.
  `AL1_ASSERT(InvalNextCycle, inval_push |=> inval_ready_i && inval_tag_o == $past(ack_index_q))

  `AL1_ASSERT_NEVER(RelflipReadyIdle, relflip_ready_i && !relflip_valid_o)
  `AL1_ASSERT_NEVER(SysrelReadyIdle, sysrel_ready_i && !sysrel_valid_o)
  `AL1_ASSERT_NEVER(InvalReadyIdle, inval_ready_i && !inval_valid_o)
  `AL1_ASSERT(SentTagIsWrite, sent_valid_i |-> sent_tag_i[LinkTagW-1])
  `AL1_ASSERT(SentTagInRange, sent_valid_i |-> 32'(sent_tag_i[LinkIdxW-1:0]) < WriteTags)
  `AL1_ASSERT(AckTagIsWrite, ack_valid_i |-> ack_tag_i[LinkTagW-1])
  `AL1_ASSERT(LaneHoldsUntilReady,
              rel_cpl_valid_o && !rel_cpl_ready_i |=> rel_cpl_valid_o && $stable(rel_cpl_o))
  `AL1_ASSERT_KNOWN(LaneValidKnown, rel_cpl_valid_o)
  `AL1_ASSERT_INIT(TagsPowerOfTwo, (WriteTags & (WriteTags - 1)) == 0 && WriteTags <= 64)
  `AL1_ASSERT_INIT(WavesInRange, Waves >= 2 && Waves <= MaxWaves)
  `AL1_ASSERT_INIT(QueueDepthLegal, RelQueueDepth >= 2)
  `AL1_ASSERT_INIT(InvalTakesBackToBack, InvalDepth >= 2)

`ifndef SYNTHESIS
  // release completion bound
  // Every release counts the cycles since it reached C, and its count restarts while it or an
  // earlier release of its wave waits on a write. A deferred release waits on no write of its own
  // before its flip, so a wave that keeps writing cannot hold the flip off unseen. A system release
  // waits on its own message until the acknowledgement. Cycles in which a finished release of the
  // wave waits for the lane, or its deferred flip waits at A, are not counted, because other waves
  // and the front side set them. The longest case is a drain on the last acknowledgement with a
  // full queue of deferred releases behind it, which leave one per cycle after their shared flip.
  localparam int unsigned ReleaseBound = RelQueueDepth + 4;
  localparam int unsigned WaitW = $clog2(ReleaseBound + 2);

  logic [        WaitW-1:0] release_wait_q [Waves] [RelQueueDepth];
  logic [        WaitW-1:0] release_wait_d [Waves] [RelQueueDepth];
  logic [        WaitW-1:0] lane_wait_q;
  logic [        WaitW-1:0] lane_wait_d;
  logic [RelQueueDepth-1:0] release_blocked[Waves];
  logic [        Waves-1:0] release_held;
  logic [        Waves-1:0] release_late;

  always_comb begin
    lane_wait_d = lane_wait_q;
    if (lane_load) lane_wait_d = '0;
    for (int unsigned w = 0; w < Waves; w++) begin
      logic             blocked;
      logic             lane_own;
      logic [WaitW-1:0] waits    [RelQueueDepth];

      // own writes or system message, and those of every earlier release
      blocked = 1'b0;
      for (int unsigned i = 0; i < RelQueueDepth; i++) begin
        if (rel_q[w][i].valid && rel_q[w][i].state == REL_DRAIN
            && (!count_zero[rel_q[w][i].old_phase][w] || rel_q[w][i].sys)) begin
          blocked = 1'b1;
        end
        if (rel_q[w][i].valid && rel_q[w][i].state inside {REL_SYS_ISSUED, REL_SYS_ACK}) begin
          blocked = 1'b1;
        end
        release_blocked[w][i] = blocked;
      end

      lane_own = rel_cpl_valid_o && rel_cpl_o.wave == wave_t'(w);
      release_held[w] = (head_done[w] && !pop[w]) || (relflip_want[w] && !relflip_admit[w])
          || (lane_own && !rel_cpl_ready_i);

      release_late[w] = lane_own && 32'(lane_wait_q) > ReleaseBound;
      for (int unsigned i = 0; i < RelQueueDepth; i++) begin
        waits[i] = release_wait_q[w][i];
        if (release_blocked[w][i]) begin
          waits[i] = '0;
        end else if (!release_held[w] && 32'(waits[i]) <= ReleaseBound) begin
          waits[i] = waits[i] + 1'b1;
        end
        if (rel_q[w][i].valid && 32'(release_wait_q[w][i]) > ReleaseBound) release_late[w] = 1'b1;
      end

      if (c_release && c_wave_hit[w] && c_wave_in_range) waits[tail_slot[w]] = '0;

      // the count goes with the completion into the lane register
      if (pop[w]) begin
        lane_wait_d = waits[0];
        for (int unsigned i = 0; i + 1 < RelQueueDepth; i++) waits[i] = waits[i+1];
        waits[RelQueueDepth-1] = '0;
      end

      for (int unsigned i = 0; i < RelQueueDepth; i++) release_wait_d[w][i] = waits[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q <= '0;
      for (int unsigned w = 0; w < Waves; w++) begin
        for (int unsigned i = 0; i < RelQueueDepth; i++) release_wait_q[w][i] <= '0;
      end
    end else begin
      lane_wait_q <= lane_wait_d;
      for (int unsigned w = 0; w < Waves; w++) begin
        for (int unsigned i = 0; i < RelQueueDepth; i++) begin
          release_wait_q[w][i] <= release_wait_d[w][i];
        end
      end
    end
  end

  `AL1_ASSERT_NEVER(ReleaseWithinBound, |release_late)
`endif

endmodule
