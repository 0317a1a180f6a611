module tb_al1_atomic_case
  import al1_pkg::*;
  import tb_al1_atomic_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned RandomOps = 8000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned messages_o
);

  localparam int unsigned LinkBits = LinkBytes * 8;
  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned NoTimeout = 16'hffff;
  localparam int unsigned IdleLimit = 3000;

  // The timeout counts from the opening of an entry. Merges this close to it may see the
  // entry either open or closed, because the count may start at C or one stage later.
  localparam int unsigned TimeoutSlack = 2;

  typedef struct packed {
    logic       valid;
    pipe_op_t   op;
    line_data_t data;
    logic       inplace;
  } stage_t;

  // operations of one line merged since its last message
  typedef struct packed {
    amo_e                amo;
    logic                wide;
    byte_mask_t          bytes;
    line_data_t          data;
    logic [MaxWaves-1:0] waves;
    logic [MaxWaves-1:0] phases;
    longint              opened;
    logic                closed;
    logic                pressure;
  } run_t;

  // a message pushed and not yet read by the link
  typedef struct packed {
    outq_entry_t         entry;
    byte_mask_t          bytes;
    line_data_t          data;
    logic [MaxWaves-1:0] waves;
    logic [MaxWaves-1:0] phases;
    ret_idx_t            slot;
    longint              ready_at;
  } message_t;

  typedef struct packed {
    line_addr_t line;
    wave_t      wave;
    ret_idx_t   slot;
    longint     due;
  } ret_t;

  typedef enum logic [1:0] {
    LINK_IDLE  = 2'd0,
    LINK_SENT  = 2'd1,
    LINK_BEATS = 2'd2
  } link_state_e;

  // design ports
  logic                        rst_n;
  logic                        avail;
  logic                        a_take;
  logic                        t_valid;
  pipe_op_t                    t_op;
  logic                        c_valid;
  pipe_op_t                    c_op;
  line_data_t                  c_data;
  logic                        c_inplace;
  logic        [    Waves-1:0] phase;
  logic                        c_push_valid;
  outq_entry_t                 c_push;
  logic                        c_amo_push_valid;
  outq_entry_t                 c_amo_push;
  logic                        c_join;
  logic                        int_valid;
  logic                        int_urgent;
  logic                        int_ready;
  int_req_t                    int_req;
  logic        [ LinkIdxW-1:0] wd_index;
  logic        [LinkBeatW-1:0] wd_beat;
  logic        [ LinkBits-1:0] wd_data;
  logic        [LinkBytes-1:0] wd_mask;
  logic                        wd_pending;
  logic                        wd_take;
  logic                        sent_valid;
  link_tag_t                   sent_tag;
  outq_entry_t                 sent_entry;
  logic        [    Waves-1:0] sent_waves;
  logic        [    Waves-1:0] sent_phases;
  logic        [ LinkIdxW-1:0] a_ret_tag;
  line_addr_t                  a_ret_line;
  ret_idx_t                    c_ret_slot;
  logic                        tag_free;
  logic        [ LinkIdxW-1:0] tag_free_index;
  ctrl_t                       ctrl;
  perf_event_t                 perf;

  al1_atomic #(
      .Waves     (Waves),
      .CmbEntries(CmbEntries),
      .WriteTags (WriteTags),
      .LinkBytes (LinkBytes)
  ) u_atomic (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .avail_o           (avail),
      .a_take_i          (a_take),
      .t_valid_i         (t_valid),
      .t_op_i            (t_op),
      .c_valid_i         (c_valid),
      .c_op_i            (c_op),
      .c_data_i          (c_data),
      .c_inplace_i       (c_inplace),
      .phase_i           (phase),
      .c_push_valid_o    (c_push_valid),
      .c_push_o          (c_push),
      .c_amo_push_valid_o(c_amo_push_valid),
      .c_amo_push_o      (c_amo_push),
      .c_join_o          (c_join),
      .int_valid_o       (int_valid),
      .int_urgent_o      (int_urgent),
      .int_ready_i       (int_ready),
      .int_o             (int_req),
      .wd_index_i        (wd_index),
      .wd_beat_i         (wd_beat),
      .wd_data_o         (wd_data),
      .wd_mask_o         (wd_mask),
      .wd_pending_o      (wd_pending),
      .wd_take_i         (wd_take),
      .sent_valid_i      (sent_valid),
      .sent_tag_i        (sent_tag),
      .sent_entry_i      (sent_entry),
      .sent_waves_o      (sent_waves),
      .sent_phases_o     (sent_phases),
      .a_ret_tag_i       (a_ret_tag),
      .a_ret_line_o      (a_ret_line),
      .c_ret_slot_o      (c_ret_slot),
      .tag_free_o        (tag_free),
      .tag_free_index_o  (tag_free_index),
      .ctrl_i            (ctrl),
      .perf_o            (perf)
  );

  // stimulus and model state
  stage_t                     front_q          [          $];
  stage_t                     t_stage;
  stage_t                     c_stage;
  logic                       front_offer_q;
  logic                       front_atomic_q;
  logic                       amoret_offer_q;
  logic        [LinkIdxW-1:0] amoret_tag_q;
  logic                       want_drain_q;
  int unsigned                gap_permille;
  int unsigned                drain_permille;
  int unsigned                link_delay_max;
  logic        [MaxWaves-1:0] phase_model;

  run_t                       runs             [line_addr_t];
  message_t                   inflight         [int unsigned];
  int unsigned                link_q           [          $];
  link_state_e                link_state;
  int unsigned                link_index;
  int unsigned                link_tag;
  int unsigned                link_beat;
  message_t                   link_message;
  ret_t                       returns          [int unsigned];
  ret_t                       in_pipe          [int unsigned];
  bit                         tag_busy         [int unsigned];
  int unsigned                next_tag;

  longint                     cycle;
  logic                       reset_req;
  int unsigned                reset_left;
  longint                     lanes_expected;
  longint                     lanes_counted;
  longint                     reduces_expected;
  longint                     reduces_counted;
  int unsigned                holds;
  int unsigned                pending_waits;
  int unsigned                closes_seen      [string];
  int unsigned                front_issued;
  longint                     last_progress;

  // drain, returning atomic and front operation share stage A in that order
  assign int_ready = int_valid && (int_urgent || want_drain_q || (!front_offer_q && !amoret_offer_q));
  assign a_take = front_offer_q && front_atomic_q && !amoret_offer_q && !int_ready && avail;
  assign a_ret_tag = amoret_tag_q;

  // the link sends a beat as soon as its entry's data are no longer pending
  assign wd_take = link_state != LINK_IDLE && !wd_pending;

  function automatic void error(string what);
    errors_o++;
    if (errors_o <= MaxReports) begin
      $display("ERROR %m CmbEntries=%0d cycle %0d: %s", CmbEntries, cycle, what);
    end
  endfunction

  function automatic bit chance(int unsigned permille);
    return permille != 0 && $urandom_range(999, 0) < permille;
  endfunction

  function automatic int unsigned elements(byte_mask_t mask, logic wide);
    int unsigned size = lane_bytes_of(wide);
    int unsigned n = 0;
    for (int unsigned e = 0; e < LineBytes / size; e++) n += mask[size*e] ? 1 : 0;
    return n;
  endfunction

  function automatic bit is_reduction(stage_t s);
    return s.op.src == SRC_FRONT && s.op.op == OP_ATOMIC && !s.inplace && !s.op.amo_return;
  endfunction

  // model of the combining buffer, one run of merged operations per line
  function automatic void open_run(stage_t s);
    run_t r;
    r = '0;
    r.amo = s.op.amo;
    r.wide = s.op.amo_wide;
    r.bytes = s.op.mask;
    r.data = amo_merge(s.op.amo, s.op.amo_wide, s.op.mask, '0, '0, s.data);
    r.waves[s.op.wave] = 1'b1;
    r.phases[s.op.wave] = phase_model[s.op.wave];
    r.opened = cycle;
    runs[s.op.line] = r;
  endfunction

  function automatic void merge_run(stage_t s);
    run_t r = runs[s.op.line];
    r.data = amo_merge(r.amo, r.wide, s.op.mask, r.bytes, r.data, s.data);
    r.bytes |= s.op.mask;
    if (!r.waves[s.op.wave]) begin
      r.waves[s.op.wave]  = 1'b1;
      r.phases[s.op.wave] = phase_model[s.op.wave];
    end
    runs[s.op.line] = r;
    lanes_expected += elements(s.op.mask, s.op.amo_wide);
  endfunction

  function automatic bit early(run_t r);
    return !r.closed && !r.pressure && cycle - r.opened + TimeoutSlack <= longint'(ctrl.cmb_timeout);
  endfunction

  function automatic bit timed_out(run_t r);
    return cycle - r.opened >= longint'(ctrl.cmb_timeout) + TimeoutSlack;
  endfunction

  function automatic void queue_message(outq_entry_t entry, byte_mask_t bytes, line_data_t data,
                                        logic [MaxWaves-1:0] waves, logic [MaxWaves-1:0] phases,
                                        ret_idx_t slot);
    message_t m;
    if (entry.data_src != DATA_CMB) error($sformatf("push with data source %0d", entry.data_src));
    if (entry.index >= CmbEntries) error($sformatf("push of entry %0d", entry.index));
    if (inflight.exists(entry.index)) begin
      error($sformatf("entry %0d pushed again before the link sent its data", entry.index));
    end
    m = '{
        entry: entry,
        bytes: bytes,
        data: data,
        waves: waves,
        phases: phases,
        slot: slot,
        ready_at: cycle + $urandom_range(link_delay_max, 0)
    };
    inflight[entry.index] = m;
    link_q.push_back(entry.index);
    messages_o++;
  endfunction

  // the line's run leaves as one message
  function automatic void consume(outq_entry_t entry, string cause);
    run_t r;
    if (!runs.exists(entry.line)) begin
      error($sformatf("push of line %h, which has no merged operation", entry.line));
      return;
    end
    r = runs[entry.line];
    if (entry.kind != LINK_REDUCE || entry.amo != r.amo || entry.amo_wide != r.wide) begin
      error($sformatf(
            "push of line %h as kind %0d amo %0d wide %0b, expected REDUCE amo %0d wide %0b",
            entry.line,
            entry.kind,
            entry.amo,
            entry.amo_wide,
            r.amo,
            r.wide
            ));
    end
    queue_message(entry, r.bytes, r.data, r.waves, r.phases, '0);
    runs.delete(entry.line);
    if (closes_seen.exists(cause)) closes_seen[cause]++;
    else closes_seen[cause] = 1;
  endfunction

  // an access that must push the line's unpushed entry ahead of itself
  function automatic void flush_line(line_addr_t line, string cause, inout bit push_used);
    if (!runs.exists(line)) return;
    if (c_push_valid && c_push.line == line && !push_used) begin
      consume(c_push, cause);
      push_used = 1'b1;
    end else begin
      error($sformatf("%s to line %h at C did not push the line's entry", cause, line));
      runs.delete(line);
    end
  endfunction

  function automatic void stage_c(stage_t s);
    bit push_used = 1'b0;
    bit amo_used = 1'b0;
    bit join_known = 1'b0;
    bit join_expected = 1'b0;
    line_addr_t line = s.op.line;

    if (!s.valid) begin
      // nothing at C
    end else if (is_reduction(s)) begin
      join_known = 1'b1;
      if (!runs.exists(line)) begin
        open_run(s);
        join_expected = 1'b1;
      end else begin
        run_t r = runs[line];
        bit   compatible = r.amo == s.op.amo && r.wide == s.op.amo_wide;
        if (c_push_valid && c_push.line == line) begin
          if (compatible && early(r))
            error($sformatf("entry of line %h closed without a cause", line));
          consume(c_push,
                  !compatible ? "opcode or width" : (r.closed ? "release" : "timeout or full"));
          push_used = 1'b1;
          open_run(s);
          join_expected = 1'b1;
        end else if (!compatible || r.closed || timed_out(r)) begin
          error($sformatf(
                "reduction to line %h met a %s entry and did not push it",
                line,
                !compatible ? "different-opcode" : (r.closed ? "released" : "timed-out")
                ));
          runs.delete(line);
          open_run(s);
          join_expected = 1'b1;
        end else begin
          join_expected = !r.waves[s.op.wave];
          merge_run(s);
        end
      end
    end else if (s.op.src == SRC_FRONT && s.op.op == OP_ATOMIC && !s.inplace) begin
      flush_line(line, "returning atomic", push_used);
      if (!c_amo_push_valid) begin
        error($sformatf("returning atomic to line %h made no LINK_ATOMIC push", line));
      end else begin
        logic [MaxWaves-1:0] waves = '0;
        logic [MaxWaves-1:0] phases = '0;
        if (c_amo_push.kind != LINK_ATOMIC || c_amo_push.line != line ||
            c_amo_push.amo != s.op.amo || c_amo_push.amo_wide != s.op.amo_wide) begin
          error($sformatf(
                "atomic push kind %0d line %h amo %0d wide %0b, expected line %h amo %0d",
                c_amo_push.kind,
                c_amo_push.line,
                c_amo_push.amo,
                c_amo_push.amo_wide,
                line,
                s.op.amo
                ));
        end
        waves[s.op.wave]  = 1'b1;
        phases[s.op.wave] = phase_model[s.op.wave];
        queue_message(c_amo_push, s.op.mask, amo_merge(
                      s.op.amo, s.op.amo_wide, s.op.mask, '0, '0, s.data), waves, phases,
                      s.op.ret_slot);
        amo_used = 1'b1;
      end
    end else if (s.op.src == SRC_FRONT &&
                 (s.op.op == OP_LOAD || s.op.op == OP_STORE || s.op.op == OP_ATOMIC)) begin
      flush_line(line,
                 s.op.op == OP_LOAD ? "load" : (s.op.op == OP_STORE ? "store" : "in-place atomic"),
                 push_used);
      join_known = 1'b1;
    end else if ((s.op.src == SRC_FRONT && s.op.op == OP_RELEASE) || s.op.src == SRC_RELFLIP) begin
      foreach (runs[l]) begin
        if (runs[l].waves[s.op.wave]) begin
          run_t r = runs[l];
          r.closed = 1'b1;
          runs[l]  = r;
        end
      end
      phase_model[s.op.wave] = ~phase_model[s.op.wave];
      join_known = 1'b1;
    end else if (s.op.src == SRC_CMB_DRAIN) begin
      if (c_push_valid) begin
        if (runs.exists(c_push.line) && early(runs[c_push.line])) begin
          error($sformatf("drain pushed the open entry of line %h", c_push.line));
        end
        consume(c_push, runs.exists(c_push.line
                ) && runs[c_push.line].closed ? "release" : "timeout or full");
        push_used = 1'b1;
      end
      join_known = 1'b1;
    end else if (s.op.src == SRC_AMORET) begin
      int unsigned tag = s.op.link_index;
      if (!in_pipe.exists(tag)) begin
        error($sformatf("returning atomic with tag %0d at C that the testbench never sent", tag));
      end else begin
        if (c_ret_slot != in_pipe[tag].slot) begin
          error($sformatf(
                "tag %0d returns to slot %0d, expected %0d", tag, c_ret_slot, in_pipe[tag].slot));
        end
        if (!tag_free || tag_free_index != tag) begin
          error($sformatf(
                "tag %0d not freed at C (free %0b index %0d)", tag, tag_free, tag_free_index));
        end
        in_pipe.delete(tag);
        tag_busy.delete(tag);
      end
      join_known = 1'b1;
    end

    if (tag_free && !(s.valid && s.op.src == SRC_AMORET)) begin
      error($sformatf("tag %0d freed without a returning atomic at C", tag_free_index));
    end
    if (c_push_valid && !push_used) begin
      error($sformatf("push of line %h entry %0d without a cause at C", c_push.line, c_push.index));
    end
    if (c_amo_push_valid && !amo_used) error("LINK_ATOMIC push without a returning atomic at C");
    if (join_known && c_join != join_expected) begin
      error($sformatf(
            "join %0b at C, expected %0b (wave %0d line %h)", c_join, join_expected, s.op.wave, line
            ));
    end
  endfunction

  // link: sends messages in push order, reads each entry's beats once its data are ready
  function automatic void link_start();
    message_t m;
    if (link_state != LINK_IDLE || link_q.size() == 0) return;
    if (cycle < inflight[link_q[0]].ready_at || tag_busy.num() >= WriteTags) return;
    link_index = link_q.pop_front();
    m = inflight[link_index];
    do begin
      link_tag = next_tag;
      next_tag = (next_tag + 1) % WriteTags;
    end while (tag_busy.exists(
        link_tag
    ));
    sent_valid <= 1'b1;
    sent_tag   <= write_tag(LinkIdxW'(link_tag));
    sent_entry <= m.entry;
    link_message = m;
    link_beat = 0;
    wd_index <= LinkIdxW'(link_index);
    wd_beat  <= '0;
    link_state = LINK_SENT;
  endfunction

  function automatic void link_step();
    message_t m = link_message;
    sent_valid <= 1'b0;
    if (link_state == LINK_IDLE) return;

    // the request goes out together with the first attempt at beat 0
    if (link_state == LINK_SENT) begin
      if (sent_waves != m.waves[Waves-1:0] ||
          (sent_phases & sent_waves) != (m.phases[Waves-1:0] & m.waves[Waves-1:0])) begin
        error($sformatf(
              "entry %0d sent with waves %h phases %h, expected %h %h",
              link_index,
              sent_waves,
              sent_phases & sent_waves,
              m.waves[Waves-1:0],
              m.phases[Waves-1:0] & m.waves[Waves-1:0]
              ));
      end
      if (m.entry.kind == LINK_REDUCE) reduces_expected++;
      else begin
        tag_busy[link_tag] = 1'b1;
        returns[link_tag] = '{
            line: m.entry.line,
            wave: m.entry.wave,
            slot: m.slot,
            due: cycle + $urandom_range(30, 2)
        };
      end
      link_state = LINK_BEATS;
    end

    if (wd_pending) begin
      pending_waits++;
    end else begin
      logic [LinkBytes-1:0] bytes = m.bytes[link_beat*LinkBytes+:LinkBytes];
      logic [ LinkBits-1:0] data = m.data[link_beat*LinkBits+:LinkBits];
      // the first beat copies the line to the staging register and frees the entry
      if (link_beat == 0) inflight.delete(link_index);
      if (wd_mask != bytes) begin
        error($sformatf(
              "entry %0d beat %0d mask %h, expected %h", link_index, link_beat, wd_mask, bytes));
      end
      for (int unsigned b = 0; b < LinkBytes; b++) begin
        if (bytes[b] && wd_data[8*b+:8] != data[8*b+:8]) begin
          error($sformatf(
                "entry %0d line %h byte %0d is %h, expected %h",
                link_index,
                m.entry.line,
                link_beat * LinkBytes + b,
                wd_data[8*b+:8],
                data[8*b+:8]
                ));
          break;
        end
      end
      link_beat++;
      if (link_beat == LinkBeats) link_state = LINK_IDLE;
      else wd_beat <= LinkBeatW'(link_beat);
    end
  endfunction

  // entries the design can hold now, as far as the testbench can tell
  function automatic void note_pressure();
    int unsigned used = runs.num() + inflight.num();
    if (t_stage.valid && t_stage.op.src == SRC_FRONT && t_stage.op.op == OP_ATOMIC) used++;
    if (c_stage.valid && c_stage.op.src == SRC_FRONT && c_stage.op.op == OP_ATOMIC) used++;
    if (front_offer_q && front_atomic_q) used++;
    if (used + 3 >= CmbEntries) begin
      foreach (runs[l]) begin
        run_t r = runs[l];
        r.pressure = 1'b1;
        runs[l] = r;
      end
    end
  endfunction

  function automatic void clear_model();
    front_q.delete();
    runs.delete();
    inflight.delete();
    link_q.delete();
    returns.delete();
    in_pipe.delete();
    tag_busy.delete();
    t_stage = '0;
    c_stage = '0;
    link_state = LINK_IDLE;
    phase_model = '0;
  endfunction

  always @(posedge clk_i) begin
    stage_t entered;
    cycle++;
    entered = '0;

    if (reset_req || reset_left != 0) begin
      // reset in mid-traffic: everything in flight is dropped
      if (reset_req) begin
        reset_req  = 1'b0;
        reset_left = 3;
      end
      reset_left--;
      clear_model();
      rst_n <= reset_left == 0;
      t_valid <= 1'b0;
      c_valid <= 1'b0;
      sent_valid <= 1'b0;
      front_offer_q <= 1'b0;
      amoret_offer_q <= 1'b0;
      want_drain_q <= 1'b0;
      phase <= '0;
      if (!rst_n && (int_valid || c_push_valid || c_amo_push_valid || tag_free)) begin
        error("output active during reset");
      end
      lanes_expected = 0;
      lanes_counted = 0;
      reduces_expected = 0;
      reduces_counted = 0;
    end else begin
      // what entered stage A this cycle
      if (int_ready) begin
        entered.valid   = 1'b1;
        entered.op.src  = int_req.src;
        entered.op.wave = int_req.wave;
        entered.op.line = int_req.line;
        if (int_req.src != SRC_CMB_DRAIN)
          error($sformatf("drain offered with source %0d", int_req.src));
      end else if (amoret_offer_q) begin
        automatic int unsigned tag = amoret_tag_q;
        automatic ret_t r = returns[tag];
        if (a_ret_line != r.line) begin
          error($sformatf("tag %0d looks up line %h, expected %h", tag, a_ret_line, r.line));
        end
        entered.valid = 1'b1;
        entered.op.src = SRC_AMORET;
        entered.op.line = r.line;
        entered.op.wave = r.wave;
        entered.op.link_index = LinkIdxW'(tag);
        in_pipe[tag] = r;
        returns.delete(tag);
      end else if (front_offer_q && (!front_atomic_q || avail)) begin
        entered = front_q.pop_front();
        front_issued++;
      end else if (front_offer_q) begin
        holds++;
      end

      if (entered.valid || wd_take || quiet()) last_progress = cycle;
      if (cycle - last_progress > IdleLimit) begin
        $display(
            "ERROR %m CmbEntries=%0d cycle %0d: no progress for %0d cycles (%0d queued, avail %0b, link state %0d, pending %0b, %0d entries in flight)",
            CmbEntries, cycle, IdleLimit, front_q.size(), avail, link_state, wd_pending,
            inflight.num());
        $fatal(1, "TEST FAILED");
      end

      // an entry whose last beat the link takes in this cycle may be pushed again at once
      link_step();
      stage_c(c_stage);
      link_start();
      lanes_counted += perf.lanes_combined;
      reduces_counted += perf.reduce_sent;
      note_pressure();

      c_stage = t_stage;
      t_stage = entered;
      c_valid <= c_stage.valid;
      c_op <= c_stage.op;
      c_data <= c_stage.data;
      c_inplace <= c_stage.inplace;
      t_valid <= t_stage.valid;
      t_op <= t_stage.op;
      phase <= phase_model[Waves-1:0];

      // offers for the next cycle
      front_offer_q <= front_q.size() != 0 && !chance(gap_permille);
      front_atomic_q <= front_q.size() != 0 && front_q[0].op.op == OP_ATOMIC;
      want_drain_q <= chance(drain_permille);
      amoret_offer_q <= 1'b0;
      foreach (returns[tag]) begin
        if (returns[tag].due <= cycle && !chance(300)) begin
          amoret_offer_q <= 1'b1;
          amoret_tag_q   <= LinkIdxW'(tag);
          break;
        end
      end
    end
  end

  // operation builders
  function automatic stage_t front_op(op_e op, int unsigned wave, line_addr_t line,
                                      byte_mask_t mask, line_data_t data);
    stage_t s;
    s = '0;
    s.valid = 1'b1;
    s.op.src = SRC_FRONT;
    s.op.op = op;
    s.op.scope = SCOPE_DEV;
    s.op.wave = wave_t'(wave);
    s.op.line = line;
    s.op.mask = mask;
    s.data = data;
    return s;
  endfunction

  function automatic void reduce(int unsigned wave, line_addr_t line, amo_e amo, logic wide,
                                 byte_mask_t mask = '0, bit random_mask = 1'b1);
    stage_t s = front_op(
        OP_ATOMIC, wave, line, random_mask ? random_lane_mask(wide) : mask, random_operands(wide)
    );
    s.op.amo = amo;
    s.op.amo_wide = wide;
    s.op.scope = scope_e'($urandom_range(2, 0));
    front_q.push_back(s);
  endfunction

  function automatic void returning(int unsigned wave, line_addr_t line, amo_e amo, logic wide);
    stage_t s = front_op(OP_ATOMIC, wave, line, random_lane_mask(wide), random_operands(wide));
    s.op.amo = amo;
    s.op.amo_wide = wide;
    s.op.amo_return = 1'b1;
    s.op.scope = scope_e'($urandom_range(2, 0));
    s.op.ret_slot = ret_idx_t'($urandom());
    s.op.ret_entry = ret_idx_t'($urandom());
    front_q.push_back(s);
  endfunction

  function automatic void in_place(int unsigned wave, line_addr_t line, bit ret);
    stage_t s = front_op(OP_ATOMIC, wave, line, random_lane_mask(1'b0), random_operands(1'b0));
    s.op.scope = SCOPE_WG;
    s.op.amo = amo_e'($urandom_range(7, 0));
    s.op.amo_return = ret;
    s.inplace = 1'b1;
    front_q.push_back(s);
  endfunction

  function automatic void access (op_e op, int unsigned wave, line_addr_t line);
    front_q.push_back(front_op(op, wave, line, '1, {LineWords{$urandom()}}));
  endfunction

  function automatic void release_op(int unsigned wave, bit flip = 1'b0);
    stage_t s = front_op(OP_RELEASE, wave, '0, '0, '0);
    if (flip) s.op.src = SRC_RELFLIP;
    front_q.push_back(s);
  endfunction

  function automatic bit quiet();
    return front_q.size() == 0 && !t_stage.valid && !c_stage.valid && link_q.size() == 0 &&
        link_state == LINK_IDLE && returns.num() == 0 && in_pipe.num() == 0 && !amoret_offer_q;
  endfunction

  task automatic wait_quiet();
    longint start = cycle;
    do @(posedge clk_i); while (!quiet() && cycle - start < IdleLimit);
    if (!quiet()) error("operations still in flight after the idle limit");
    repeat (2) @(posedge clk_i);
  endtask

  // every wave released, every entry sent
  task automatic drain_all();
    longint start;
    for (int unsigned w = 0; w < Waves; w++) release_op(w, w % 3 == 0);
    wait_quiet();
    start = cycle;
    while ((runs.num() != 0 || !quiet()) && cycle - start < IdleLimit) @(posedge clk_i);
    foreach (runs[l])
      error($sformatf("entry of line %h never sent after a release of every wave", l));
    runs.delete();
    repeat (4) @(posedge clk_i);
  endtask

  task automatic set_timeout(int unsigned cycles);
    wait_quiet();
    ctrl.cmb_timeout <= 16'(cycles);
    @(posedge clk_i);
  endtask

  function automatic line_addr_t line_of(int unsigned n);
    return line_addr_t'(41'h0_0020_0000) + line_addr_t'(n);
  endfunction

  task automatic throttle(int unsigned depth = 4);
    while (front_q.size() > depth) @(posedge clk_i);
  endtask

  // back-to-back merges into one entry
  task automatic phase_hot();
    int unsigned ops = 400;
    int unsigned holds_before = holds;
    int unsigned messages_before = messages_o;
    set_timeout(NoTimeout);
    gap_permille   = 0;
    drain_permille = 0;
    for (int unsigned n = 0; n < ops; n++) begin
      reduce($urandom_range(Waves - 1, 0), line_of(0), AMO_ADD, 1'b0);
      throttle(8);
    end
    wait_quiet();
    $display("%m: %0d merges, %0d cycles held at A, %0d messages before the releases", ops,
             holds - holds_before, messages_o - messages_before);
    if (CmbEntries >= 8 && holds != holds_before) error("back-to-back merges were held at A");
    if (CmbEntries >= 8 && messages_o != messages_before)
      error("a hot entry closed without a cause");
    drain_all();
  endtask

  // every opcode and width, closed by each cause in turn
  task automatic phase_opcodes();
    int unsigned cause = 0;
    set_timeout(NoTimeout);
    gap_permille   = 200;
    drain_permille = 100;
    for (int unsigned amo = 0; amo < 8; amo++) begin
      for (int unsigned wide = 0; wide < 2; wide++) begin
        for (int unsigned round = 0; round < 9; round++) begin
          line_addr_t  line = line_of(16 + cause % 3);
          int unsigned member = $urandom_range(Waves - 1, 0);
          int unsigned count = $urandom_range(6, 1);
          reduce(member, line, amo_e'(amo), wide[0]);
          for (int unsigned n = 1; n < count; n++) begin
            reduce($urandom_range(Waves - 1, 0), line, amo_e'(amo), wide[0]);
          end
          case (cause % 9)
            0: release_op(member);
            1: release_op(member, 1'b1);
            2: access (OP_LOAD, $urandom_range(Waves - 1, 0), line);
            3: access (OP_STORE, member, line);
            4: in_place(member, line, cause % 2);
            5: returning($urandom_range(Waves - 1, 0), line, amo_e'($urandom_range(7, 0)), wide[0]);
            6: reduce(member, line, amo_e'((amo + 1) % 8), wide[0]);
            7: reduce(member, line, amo_e'(amo), !wide[0]);
            default: begin
              // a release of a wave outside the entry leaves it open
              int unsigned other = (member + 1) % Waves;
              for (int unsigned w = 0; w < Waves; w++) begin
                if (w != member) other = w;
              end
              release_op(other);
              reduce(member, line, amo_e'(amo), wide[0]);
              release_op(member);
            end
          endcase
          reduce(member, line, amo_e'(amo), wide[0]);
          cause++;
          throttle();
        end
        wait_quiet();
      end
    end
    drain_all();
  endtask

  // entries close on their timeout while merges keep coming
  task automatic phase_timeout();
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned timeout = k == 0 ? 1 : (k == 1 ? 3 : (k == 2 ? 8 : 20));
      int unsigned holds_before = holds;
      set_timeout(timeout);
      gap_permille   = k == 3 ? 300 : 0;
      drain_permille = 0;
      for (int unsigned n = 0; n < 150; n++) begin
        reduce($urandom_range(Waves - 1, 0), line_of(32 + k), k == 2 ? AMO_XOR : AMO_ADD, k == 1);
        throttle(8);
      end
      wait_quiet();
      if (CmbEntries >= 8 && k != 0 && holds != holds_before) begin
        error($sformatf("merges held at A while entries drain at timeout %0d", timeout));
      end
      drain_all();
    end
    set_timeout(NoTimeout);
  endtask

  // more lines than entries
  task automatic phase_full();
    set_timeout(NoTimeout);
    gap_permille   = 0;
    drain_permille = 50;
    for (int unsigned n = 0; n < 40 * CmbEntries; n++) begin
      reduce($urandom_range(Waves - 1, 0), line_of(64 + n % (CmbEntries + 3)), AMO_OR, 1'b0);
      throttle(8);
    end
    wait_quiet();
    drain_all();
  endtask

  // everything mixed over a few lines
  task automatic phase_random(int unsigned ops, bit with_reset);
    int unsigned lines = CmbEntries / 2 + 2;
    for (int unsigned n = 0; n < ops; n++) begin
      line_addr_t  line = line_of(128 + $urandom_range(lines - 1, 0));
      int unsigned wave = $urandom_range(Waves - 1, 0);
      int unsigned kind = $urandom_range(99, 0);
      if (n % 500 == 0) begin
        // a new timeout only applies to entries opened after it
        drain_all();
        ctrl.cmb_timeout <= 16'((n / 500) % 3 == 0 ? NoTimeout : $urandom_range(40, 2));
        gap_permille   = $urandom_range(400, 0);
        drain_permille = $urandom_range(300, 0);
        link_delay_max = $urandom_range(6, 0);
      end
      if (with_reset && n == ops / 2) begin
        reset_req = 1'b1;
        @(posedge clk_i);
        while (reset_req || reset_left != 0) @(posedge clk_i);
        repeat (2) @(posedge clk_i);
      end
      if (kind < 55)
        reduce(wave, line, amo_e'($urandom_range(2, 0) * 3), $urandom_range(4, 0) == 0);
      else if (kind < 62) returning(wave, line, amo_e'($urandom_range(7, 0)), $urandom_range(1, 0));
      else if (kind < 68) in_place(wave, line, $urandom_range(1, 0));
      else if (kind < 76) access (OP_LOAD, wave, line);
      else if (kind < 82) access (OP_STORE, wave, line);
      else if (kind < 94) release_op(wave, $urandom_range(3, 0) == 0);
      else repeat ($urandom_range(8, 1)) @(posedge clk_i);
      throttle();
    end
    wait_quiet();
    drain_all();
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    messages_o = 0;
    cycle = 0;
    rst_n = 1'b0;
    reset_req = 1'b0;
    reset_left = 0;
    t_valid = 1'b0;
    t_op = '0;
    c_valid = 1'b0;
    c_op = '0;
    c_data = '0;
    c_inplace = 1'b0;
    phase = '0;
    wd_index = '0;
    wd_beat = '0;
    sent_valid = 1'b0;
    sent_tag = '0;
    sent_entry = '0;
    ctrl = '0;
    ctrl.cmb_timeout = 16'(NoTimeout);
    ctrl.wc_timeout = 16'd64;
    front_offer_q = 1'b0;
    front_atomic_q = 1'b0;
    amoret_offer_q = 1'b0;
    amoret_tag_q = '0;
    want_drain_q = 1'b0;
    gap_permille = 0;
    drain_permille = 0;
    link_delay_max = 3;
    next_tag = 0;
    lanes_expected = 0;
    lanes_counted = 0;
    reduces_expected = 0;
    reduces_counted = 0;
    holds = 0;
    pending_waits = 0;
    front_issued = 0;
    last_progress = 0;
    clear_model();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    repeat (2) @(posedge clk_i);

    phase_hot();
    phase_opcodes();
    phase_timeout();
    phase_full();
    phase_random(RandomOps, 1'b0);
    phase_random(RandomOps / 2, 1'b1);

    // counters, over the part after the reset
    repeat (4) @(posedge clk_i);
    $display(
        "%m: %0d messages, %0d cycles waiting on pending data, lanes combined %0d (model %0d), reduce messages %0d (model %0d)",
        messages_o, pending_waits, lanes_counted, lanes_expected, reduces_counted,
        reduces_expected);
    foreach (closes_seen[c]) $display("%m: %0d entries sent after close by %s", closes_seen[c], c);
    if (pending_waits == 0) error("the link never met a data-pending entry");
    if (lanes_counted != lanes_expected) begin
      error($sformatf("lanes_combined adds up to %0d, expected %0d", lanes_counted, lanes_expected
            ));
    end
    if (reduces_counted != reduces_expected) begin
      error($sformatf("reduce_sent adds up to %0d, expected %0d", reduces_counted, reduces_expected
            ));
    end
    done_o = 1'b1;
  end

endmodule
