// corner tests: errors of the pipeline and the link in one cycle, credits spent and returned in
// one cycle, acquire epochs forwarded from C to T, response beats in and just before the cycle of
// the request with their tag

localparam logic [ApbDataW-1:0] CornerScopeBit = 1 << ERR_BAD_SCOPE;

// edges counted out of reset, and what the ports did at each
longint corner_edge = 0;
longint corner_accept_edge[line_addr_t];
longint corner_req_edge = -1;
longint corner_beat_edge = -1;
longint corner_irq_first = -1;
logic [2:0] corner_watch_kind = LINK_READ;
line_addr_t corner_watch_line = '0;
link_tag_t corner_req_tag = '0;
bit corner_rel_flags[MaxWaves][$];

// beats that carry the tag of the request on the request channel in their own cycle, per request
// kind, and the first data beat of a watched tag
int unsigned corner_answered[8] = '{default: 0};
link_tag_t corner_stray_tag = '0;
longint corner_stray_edge = -1;

// credits held on each channel as counted at the ports, and the cycles of interest
int corner_req_held = ReqCredits;
int corner_wd_held = WdCredits;
int corner_rsp_held = RspCredits;
longint corner_req_sent = 0;
longint corner_req_returned = 0;
longint corner_wd_sent = 0;
longint corner_wd_returned = 0;
int unsigned corner_req_meets = 0;
int unsigned corner_wd_meets = 0;
int unsigned corner_req_spent_at_return = 0;
int unsigned corner_wd_spent_at_return = 0;
int unsigned corner_ack_last = 0;
int unsigned corner_ack_meets = 0;
int unsigned corner_ack_with_return = 0;
longint corner_req_sends[$];
longint corner_wd_sends[$];

// The credit counts run in every test, but only the credit test checks them, because
// overcredit and other link tests break the credit rules on purpose.
bit corner_credit_check = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    corner_req_held = ReqCredits;
    corner_wd_held  = WdCredits;
    corner_rsp_held = RspCredits;
  end else begin
    corner_edge++;
    if (req_valid && req_ready && req.op == OP_STORE && req.scope == scope_e'(2'd3)) begin
      corner_accept_edge[req.line] = corner_edge;
    end
    if (link_req_valid && link_req.kind == corner_watch_kind && link_req.line == corner_watch_line &&
        corner_req_edge < 0) begin
      corner_req_edge = corner_edge;
      corner_req_tag  = link_req.tag;
    end
    if (link_req_valid && link_rsp_valid && link_rsp.tag == link_req.tag && link_rsp.beat == 0 &&
        (link_rsp.kind == LINK_RSP_ACK) == (link_req.kind == LINK_SYS_ACQ ||
                                            link_req.kind == LINK_SYS_REL)) begin
      corner_answered[link_req.kind]++;
    end
    if (link_rsp_valid && link_rsp.kind == LINK_RSP_DATA && link_rsp.tag == corner_stray_tag &&
        corner_stray_edge < 0) begin
      corner_stray_edge = corner_edge;
    end
    if (link_rsp_valid && link_rsp.error && corner_beat_edge < 0) corner_beat_edge = corner_edge;
    if (irq && corner_irq_first < 0) corner_irq_first = corner_edge;
    if (rel_cpl_valid && rel_cpl_ready && rel_cpl.wave < MaxWaves) begin
      corner_rel_flags[rel_cpl.wave].push_back(rel_cpl.error);
    end

    // request channel
    if (link_req_valid && corner_req_held == 0) begin
      if (link_req_credit) corner_req_spent_at_return++;
      else if (corner_credit_check)
        u_ref.fail("link request sent while the L1 held no request credit");
    end
    if (link_req_valid && link_req_credit && corner_req_held == 1) corner_req_meets++;
    corner_req_held += int'(link_req_credit) - int'(link_req_valid);
    corner_req_sent += link_req_valid;
    if (link_req_valid) corner_req_sends.push_back(corner_edge);
    corner_req_returned += link_req_credit;
    if (corner_credit_check && corner_req_held > int'(ReqCredits))
      u_ref.fail("L2 returned more request credits than it took");

    // write-data channel
    if (link_wd_valid && corner_wd_held == 0) begin
      if (link_wd_credit) corner_wd_spent_at_return++;
      else if (corner_credit_check)
        u_ref.fail("write-data beat sent while the L1 held no write-data credit");
    end
    if (link_wd_valid && link_wd_credit && corner_wd_held == 1) corner_wd_meets++;
    corner_wd_held += int'(link_wd_credit) - int'(link_wd_valid);
    corner_wd_sent += link_wd_valid;
    if (link_wd_valid) corner_wd_sends.push_back(corner_edge);
    corner_wd_returned += link_wd_credit;
    if (corner_credit_check && corner_wd_held > int'(WdCredits))
      u_ref.fail("L2 returned more write-data credits than it took");

    // response channel, where the L1 returns the credits
    if (corner_credit_check && link_rsp_valid && corner_rsp_held == 0) begin
      u_ref.fail("response beat sent while the L2 held no response credit");
    end
    if (link_rsp_valid && link_rsp.kind == LINK_RSP_ACK) begin
      if (link_rsp_credit) corner_ack_with_return++;
      if (corner_rsp_held == 1) begin
        corner_ack_last++;
        if (link_rsp_credit) corner_ack_meets++;
      end
    end
    corner_rsp_held += int'(link_rsp_credit) - int'(link_rsp_valid);
    if (corner_credit_check && corner_rsp_held > int'(RspCredits)) begin
      u_ref.fail($sformatf(
                 "the L1 returned response credits beyond the beats: %0d held, %0d granted",
                 corner_rsp_held,
                 RspCredits
                 ));
    end
  end
end

// A request pushed at the falling edge after edge n is presented from edge n + 1 and taken at
// edge n + 2 when the coalescer is empty and the front side is ready.
task automatic corner_push_at(longint target, req_t r);
  while (corner_edge < target - 2) @(negedge clk);
  if (corner_edge != target - 2) begin
    u_ref.fail($sformatf("request for edge %0d pushed too late, at edge %0d", target, corner_edge));
  end
  void'(issue(r));
endtask

function automatic req_t corner_bad_store(line_addr_t line);
  req_t r = make_req(OP_STORE, Waves - 1, line, '1, SCOPE_DEV);
  r.scope = scope_e'(2'd3);
  return r;
endfunction

// the link request of the watched line, or the first error beat
task automatic corner_wait_for(bit beat, string what);
  longint unsigned start = u_ref.cycle;
  while ((beat ? corner_beat_edge : corner_req_edge) < 0 && u_ref.cycle - start < 2000) begin
    @(negedge clk);
  end
  if ((beat ? corner_beat_edge : corner_req_edge) < 0) u_ref.fail($sformatf("%s never seen", what));
endtask

// every credit of the request and write-data channels back with the L1
task automatic corner_wait_credits();
  longint unsigned start = u_ref.cycle;
  while ((corner_req_held != ReqCredits || corner_wd_held != WdCredits) &&
         u_ref.cycle - start < 1000) begin
    @(posedge clk);
  end
endtask

typedef struct {
  longint req_edge;
  longint beat_edge;
  longint accept_edge;
  longint irq_first;
} corner_err_times_t;

// One run of the pipeline error (a scope-3 store) against a link error, a read answered with the
// error flag (LINK_DATA) or a write acknowledged with it (LINK_ACK). Mode 0 has both, mode 1 the
// link error alone, mode 2 the store alone. In mode 0 the store is aimed so that its report comes
// offset edges after that of the link error, from the delays measured in modes 1 and 2.
task automatic corner_err_run(bit ack, int unsigned mode, int offset, longint link_delay,
                              longint pipe_delay, longint beat_after, output corner_err_times_t t);
  line_addr_t x = fresh_line();
  line_addr_t p = fresh_line();
  int unsigned writer = 0;
  int unsigned reader = 1 % Waves;
  int unsigned errors_before = u_ref.error_responses;
  int unsigned flags_before = corner_rel_flags[writer].size();
  int unsigned bad_flags_before = corner_rel_flags[Waves-1].size();
  logic [ApbDataW-1:0] link_bit = ack ? 1 << ERR_LINK_ACK : 1 << ERR_LINK_DATA;
  logic [ApbDataW-1:0] expected_status;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  line_addr_t line;
  regs_counts_t counts_before;
  regs_counts_t counts_after;
  longint loads_before;
  longint releases_before;
  longint reads_before;
  longint hits;
  longint misses;
  longint merges;
  longint releases;
  longint loads;
  longint reads;
  string what = $sformatf("%s mode %0d offset %0d", ack ? "LINK_ACK" : "LINK_DATA", mode, offset);

  touch(x);
  touch(p);
  regs_settle();
  regs_read_counts(counts_before);
  loads_before = u_ref.loads_legal;
  releases_before = u_ref.rel_completed;
  reads_before = regs_reads;
  @(negedge clk);
  corner_watch_kind = ack ? LINK_WRITE : LINK_READ;
  corner_watch_line = x;
  corner_req_edge   = -1;
  corner_beat_edge  = -1;
  corner_irq_first  = -1;

  // link side: the first load misses and the second merges, or a store and its release
  if (mode != 2) begin
    if (ack) begin
      u_l2.set_ack_error_rate(1000);
      void'(send_store(writer, x, lane_bytes(32'h0000_0f0f)));
      void'(send_release(writer));
    end else begin
      u_l2.set_read_error_rate(1000);
      void'(send_load(writer, x));
      void'(send_load(reader, x, lane_bytes(32'h00ff_0000)));
    end
    corner_wait_for(1'b0, $sformatf("%s: link request of line %h", what, x));
  end

  // pipeline side
  if (mode == 2) begin
    corner_push_at(corner_edge + 6, corner_bad_store(p));
  end else if (mode == 0) begin
    corner_push_at(corner_req_edge + beat_after + link_delay - pipe_delay + offset,
                   corner_bad_store(p));
  end
  if (mode != 2) corner_wait_for(1'b1, $sformatf("%s: error beat", what));
  u_l2.set_ack_error_rate(0);
  u_l2.set_read_error_rate(0);
  regs_settle();
  t.req_edge = corner_req_edge;
  t.beat_edge = corner_beat_edge;
  t.accept_edge = corner_accept_edge.exists(p) ? corner_accept_edge[p] : -1;
  t.irq_first = corner_irq_first;
  if (corner_irq_first < 0) u_ref.fail($sformatf("%s: no interrupt", what));
  if (mode != 1 && t.accept_edge < 0) u_ref.fail($sformatf("%s: scope-3 store not taken", what));

  // status, record and interrupt
  expected_status = (mode != 1 ? CornerScopeBit : 0) | (mode != 2 ? link_bit : 0);
  release_read_error(status, info, line);
  if (status != expected_status) begin
    u_ref.fail($sformatf("%s: ERR_STATUS %h, expected %h", what, status, expected_status));
  end
  if (mode == 0) begin
    longint pipe_report = t.accept_edge + pipe_delay;
    longint link_report = t.beat_edge + link_delay;
    bit link_first = link_report < pipe_report;
    if (t.irq_first - 1 != (link_first ? link_report : pipe_report)) begin
      u_ref.fail($sformatf(
                 "%s: interrupt from edge %0d, but the lone runs put the reports at %0d (store) and %0d (link)",
                 what,
                 t.irq_first,
                 pipe_report,
                 link_report
                 ));
    end
    if (info != (link_first ? (ack ? ERR_LINK_ACK : ERR_LINK_DATA) : ERR_BAD_SCOPE) ||
        line != (link_first ? '0 : p)) begin
      u_ref.fail($sformatf(
                 "%s: store reported at edge %0d, link error at %0d: ERR_INFO %h line %h, expected %0d line %h",
                 what,
                 pipe_report,
                 link_report,
                 info,
                 line,
                 link_first ? (ack ? ERR_LINK_ACK : ERR_LINK_DATA) : ERR_BAD_SCOPE,
                 link_first ? '0 : p
                 ));
    end
  end else if (mode == 1) begin
    if (info != (ack ? ERR_LINK_ACK : ERR_LINK_DATA) || line != '0) begin
      u_ref.fail($sformatf("%s: ERR_INFO %h line %h", what, info, line));
    end
  end else if (info != ERR_BAD_SCOPE || line != p) begin
    u_ref.fail($sformatf(
               "%s: ERR_INFO %h line %h, expected %0d line %h", what, info, line, ERR_BAD_SCOPE, p
               ));
  end
  @(posedge clk);
  if (irq !== 1'b1)
    u_ref.fail($sformatf("%s: irq %b with IRQ_EN set and ERR_STATUS %h", what, irq, status));

  // sticky bits: a zero write changes nothing, each bit clears alone, the record stays
  apb_write(ApbErrStatus, 0);
  apb_expect(ApbErrStatus, expected_status, " after writing zero");
  if (mode == 0) begin
    apb_write(ApbErrStatus, link_bit);
    apb_expect(ApbErrStatus, CornerScopeBit, " after clearing the link bit");
    apb_expect(ApbErrInfo, info, " after clearing the link bit");
    apb_expect(ApbErrLineLo, line[31:0], " after clearing the link bit");
    @(posedge clk);
    if (irq !== 1'b1) u_ref.fail($sformatf("%s: irq dropped with the scope bit still set", what));
  end
  regs_clear_errors();

  // completions: every waiting load fails, the writer's release reports the failed write, the
  // scope-3 store has no effect and its wave's release carries no error
  if (mode != 2) begin
    if (ack) begin
      if (corner_rel_flags[writer].size() != flags_before + 1 ||
          corner_rel_flags[writer][flags_before] !== 1'b1) begin
        u_ref.fail($sformatf(
                   "%s: the writer's release did not complete once with the error flag", what));
      end
    end else if (u_ref.error_responses != errors_before + 2) begin
      u_ref.fail($sformatf(
                 "%s: %0d of the 2 waiting loads returned the error",
                 what,
                 u_ref.error_responses - errors_before
                 ));
    end
  end
  void'(send_release(Waves - 1));
  void'(send_load(reader, p));
  void'(send_load(writer, x));
  regs_settle();
  if (corner_rel_flags[Waves-1].size() != bad_flags_before + 1 ||
      corner_rel_flags[Waves-1][bad_flags_before] !== 1'b0) begin
    u_ref.fail($sformatf(
               "%s: the release after the scope-3 store did not complete once without error", what
               ));
  end

  // counting: legal loads only, every release, and one read per miss that did not merge
  regs_read_counts(counts_after);
  hits = counts_after.hit - counts_before.hit;
  misses = counts_after.miss - counts_before.miss;
  merges = counts_after.merge - counts_before.merge;
  releases = counts_after.releases - counts_before.releases;
  loads = u_ref.loads_legal - loads_before;
  reads = regs_reads - reads_before;
  if (hits + misses != loads || misses != merges + reads ||
      releases != u_ref.rel_completed - releases_before) begin
    u_ref.fail($sformatf(
               "%s: counters moved by hit %0d miss %0d merge %0d release %0d for %0d loads, %0d releases, %0d reads",
               what,
               hits,
               misses,
               merges,
               releases,
               loads,
               u_ref.rel_completed - releases_before,
               reads
               ));
  end
endtask

task automatic corner_test_err_same_cycle();
  int unsigned same_cycle[2] = '{0, 0};
  int unsigned link_first[2] = '{0, 0};
  int unsigned pipe_first[2] = '{0, 0};
  u_l2.set_fixed_latency(40);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  apb_write(ApbCtrl, 32'h1);
  regs_clear_errors();

  for (int unsigned kind = 0; kind < 2; kind++) begin
    corner_err_times_t t;
    longint pipe_delay;
    longint link_delay;
    longint beat_after;
    bit ack = kind == 1;

    // lone runs give the edge of each report, one edge before the interrupt rises
    corner_err_run(ack, 2, 0, 0, 0, 0, t);
    pipe_delay = t.irq_first - 1 - t.accept_edge;
    corner_err_run(ack, 1, 0, 0, 0, 0, t);
    link_delay = t.irq_first - 1 - t.beat_edge;
    beat_after = t.beat_edge - t.req_edge;
    $display(
        "%s: scope-3 store reported %0d edges after its handshake, link error %0d edges after its beat, beat %0d edges after the request",
        ack ? "LINK_ACK" : "LINK_DATA", pipe_delay, link_delay, beat_after);

    for (int offset = -3; offset <= 3; offset++) begin
      corner_err_run(ack, 0, offset, link_delay, pipe_delay, beat_after, t);
      if (t.accept_edge + pipe_delay == t.beat_edge + link_delay) same_cycle[kind]++;
      else if (t.accept_edge + pipe_delay < t.beat_edge + link_delay) pipe_first[kind]++;
      else link_first[kind]++;
    end
    $display(
        "%s: %0d runs with both errors in one cycle, %0d with the store first, %0d with the link error first",
        ack ? "LINK_ACK" : "LINK_DATA", same_cycle[kind], pipe_first[kind], link_first[kind]);
    if (same_cycle[kind] == 0 || pipe_first[kind] == 0 || link_first[kind] == 0) begin
      u_ref.fail($sformatf(
                 "%s: the sweep did not reach the same cycle and both sides of it",
                 ack ? "LINK_ACK" : "LINK_DATA"
                 ));
    end
  end
  apb_write(ApbCtrl, 0);
  u_ref.strict_load_errors = 0;
endtask

// Request and write-data credits come back at a fixed delay, swept so that one returns in the
// cycle the L1 spends its last. Then fills are held in the response buffer behind a stream of
// stores while the acknowledgements of those stores wait for response credits, so that an
// acknowledgement takes the L2's last credit in a cycle where the L1 returns one.
task automatic corner_test_credit_same_cycle();
  line_addr_t warm[$];
  int unsigned misses = (Mshrs < 48) ? Mshrs : 48;
  longint req_before;
  longint wd_before;
  longint returned_before;
  corner_credit_check = 1'b1;
  set_timeouts(2, 64);
  u_l2.set_fixed_latency(12);
  for (int unsigned i = 0; i < 8; i++) warm.push_back(line_at(24 + i, 0));
  foreach (warm[i]) void'(send_load(0, warm[i]));
  wait_quiet();

  // Request and write-data channels. The delay runs past three cycles per request over the
  // credits, because the small build does not send a request in every cycle.
  for (int unsigned delay = 0; delay <= 3 * ReqCredits + 4; delay++) begin
    if (delay > 3 * ReqCredits) u_l2.set_credit_delay(0, 16);
    else u_l2.set_credit_delay(delay, delay);
    for (int unsigned n = 0; n < 2 * ReqCredits + 4; n++) void'(send_load(n % Waves, fresh_line()));
    for (int unsigned n = 0; n < 2 * WdCredits; n++) begin
      void'(send_store(n % Waves, n % 3 == 0 ? warm[n%8] : fresh_line(),
                       lane_bytes(lane_mask_t'($urandom()) | 1)));
    end
    for (int unsigned n = 0; n < 12; n++) begin
      if (n % 2) void'(send_store(n % Waves, fresh_line(), '1));
      else void'(send_load(n % Waves, fresh_line()));
    end
    wait_quiet();
  end
  // With returns held back, the span of the sends on the credits gives the delay at which the
  // first return meets the last credit.
  for (int unsigned channel = 0; channel < 2; channel++) begin
    longint span;
    u_l2.set_credit_delay(0, 2);
    regs_settle();
    corner_wait_credits();
    u_l2.set_credit_delay(200, 200);
    corner_req_sends.delete();
    corner_wd_sends.delete();
    if (channel == 0) begin
      for (int unsigned n = 0; n < ReqCredits + 4 && n < Mshrs; n++) begin
        void'(send_load(n % Waves, fresh_line()));
      end
    end else begin
      for (int unsigned n = 0; n < 6; n++) void'(send_store(n % Waves, fresh_line(), '1));
    end
    wait_cycles(150);
    if (channel == 0 ? corner_req_sends.size() < ReqCredits :
        corner_wd_sends.size() < WdCredits) begin
      u_ref.fail($sformatf(
                 "%0d requests and %0d write-data beats sent on the credits held",
                 corner_req_sends.size(),
                 corner_wd_sends.size()
                 ));
      break;
    end
    span = channel == 0 ? corner_req_sends[ReqCredits-1] - corner_req_sends[0] :
        corner_wd_sends[WdCredits-1] - corner_wd_sends[0];
    u_l2.set_credit_delay(0, 2);
    wait_quiet();
    for (int delay = span - 2; delay <= span + 1; delay++) begin
      regs_settle();
      corner_wait_credits();
      u_l2.set_credit_delay(delay < 0 ? 0 : delay, delay < 0 ? 0 : delay);
      if (channel == 0) begin
        for (int unsigned n = 0; n < ReqCredits + 4 && n < Mshrs; n++) begin
          void'(send_load(n % Waves, fresh_line()));
        end
      end else begin
        for (int unsigned n = 0; n < 6; n++) void'(send_store(n % Waves, fresh_line(), '1));
      end
      wait_quiet();
    end
    $display("%s: %0d cycles from the first send to the last on the credits held",
             channel == 0 ? "requests" : "write-data beats", span);
  end
  u_l2.set_credit_delay(0, 1);

  $display("request credit returned as the last was spent: %0d times, write-data: %0d times",
           corner_req_meets, corner_wd_meets);
  $display("credits spent in the cycle of their return: %0d request, %0d write-data",
           corner_req_spent_at_return, corner_wd_spent_at_return);
  if (corner_req_meets == 0) u_ref.fail("no request credit came back as the L1 spent its last");
  if (corner_wd_meets == 0) u_ref.fail("no write-data credit came back as the L1 spent its last");

  // response channel
  u_l2.set_credit_delay(0, 1);
  for (int unsigned round = 0; round < 12 && corner_ack_meets < 8; round++) begin
    longint unsigned start;
    if (round % 3 == 2) u_l2.set_fixed_latency(30);
    else u_l2.set_random_latency(4, 40);
    u_coal.set_backpressure(0, round % 3 == 1 ? 0 : 1000, 0, 0);
    for (int unsigned i = 0; i < misses - (round % 2) * misses / 2; i++) begin
      void'(send_load(i % Waves, fresh_line()));
    end
    start = u_ref.cycle;
    for (int unsigned n = 0; u_ref.cycle - start < 600; n++) begin
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_store(
          n % Waves, warm[n%(round%4<2?warm.size() : 2)], lane_bytes(lane_mask_t'($urandom()) | 1)
      ));
    end
    u_coal.set_backpressure(0, 0, 0, 0);
    wait_quiet();
  end
  $display(
      "acknowledgements on the L2's last response credit: %0d, %0d of them in a cycle with a credit returned; %0d acknowledgements in such a cycle in all",
      corner_ack_last, corner_ack_meets, corner_ack_with_return);
  if (corner_ack_meets == 0) begin
    u_ref.fail(
        "no acknowledgement took the L2's last response credit in a cycle with a credit returned");
  end

  // every credit is back, and the L1 can still spend each one
  regs_settle();
  corner_wait_credits();
  if (corner_req_held != ReqCredits || corner_wd_held != WdCredits || corner_rsp_held != RspCredits) begin
    u_ref.fail($sformatf(
               "credits held at rest: %0d request, %0d write-data, %0d response",
               corner_req_held,
               corner_wd_held,
               corner_rsp_held
               ));
  end
  u_l2.set_credit_delay(300, 300);
  req_before = corner_req_sent;
  returned_before = corner_req_returned;
  for (int unsigned n = 0; n < ReqCredits + 4 && n < Mshrs; n++)
    void'(send_load(n % Waves, fresh_line()));
  wait_cycles(120);
  if (corner_req_sent - req_before != ReqCredits || corner_req_returned != returned_before) begin
    u_ref.fail($sformatf(
               "%0d read requests went out on %0d request credits (%0d returned)",
               corner_req_sent - req_before,
               ReqCredits,
               corner_req_returned - returned_before
               ));
  end
  u_l2.set_credit_delay(0, 2);
  wait_quiet();
  regs_settle();
  corner_wait_credits();
  u_l2.set_credit_delay(300, 300);
  wd_before = corner_wd_sent;
  returned_before = corner_wd_returned;
  for (int unsigned n = 0; n < 6; n++) void'(send_store(n % Waves, fresh_line(), '1));
  wait_cycles(120);
  if (corner_wd_sent - wd_before != WdCredits || corner_wd_returned != returned_before) begin
    u_ref.fail($sformatf(
               "%0d write-data beats went out on %0d credits (%0d returned)",
               corner_wd_sent - wd_before,
               WdCredits,
               corner_wd_returned - returned_before
               ));
  end
  u_l2.set_credit_delay(0, 2);
  wait_quiet();
  set_timeouts(64, 64);
endtask

// Error sources of the pair test. The first six are front-side requests that set the status,
// the rest are response beats of the link.
typedef enum int unsigned {
  SOURCE_BAD_OP,
  SOURCE_BAD_SCOPE,
  SOURCE_BAD_AMO,
  SOURCE_AMO_ALIGN,
  SOURCE_AMO_MASK,
  SOURCE_BAD_WAVE,
  SOURCE_LINK_DATA,
  SOURCE_LINK_ACK,
  SOURCE_LINK_TAG,
  SOURCE_LINK_BEAT,
  SOURCE_LINK_CREDIT
} err_source_e;

localparam int unsigned ErrSources = 11;
localparam int unsigned PipeSources = 6;

typedef enum int unsigned {
  CLEAR_NONE,
  CLEAR_FIRST,
  CLEAR_BOTH
} pair_clear_e;

// two slots, each with a source, the line of its request and the edge of its port event
longint pair_edge = 0;
err_source_e pair_source[2];
bit pair_armed[2] = '{0, 0};
line_addr_t pair_line[2];
longint pair_event[2] = '{-1, -1};
longint pair_irq_first = -1;
longint pair_clear_edge = -1;
bit pair_irq_after_clear = 1'b0;
bit pair_clear_seen = 1'b0;
bit pair_tag_armed = 1'b0;
int unsigned pair_tags_before = 0;
err_cause_e pair_shared_cause = ERR_NONE;

// edges from launch to report and from port event to report, measured on lone runs
longint pair_launch_delay[ErrSources];
longint pair_report_delay[ErrSources];

// classes reached per ordered pair of sources, the second reported one cycle before, with or
// one cycle after the first
bit pair_reached[ErrSources][ErrSources][3];
bit pair_clear_reached[ErrSources][2][3];
int unsigned pair_runs = 0;
int unsigned pair_unclassified = 0;
int unsigned pair_shared_runs = 0;

function automatic string pair_name(int source);
  err_source_e named = err_source_e'(source);
  return named.name();
endfunction

function automatic bit pair_is_pipe(err_source_e source);
  return source < PipeSources;
endfunction

function automatic logic [3:0] pair_cause(err_source_e source);
  case (source)
    SOURCE_BAD_OP: return ERR_BAD_OP;
    SOURCE_BAD_SCOPE: return ERR_BAD_SCOPE;
    SOURCE_BAD_AMO: return ERR_BAD_AMO;
    SOURCE_AMO_ALIGN: return ERR_AMO_ALIGN;
    SOURCE_AMO_MASK: return ERR_AMO_MASK;
    SOURCE_BAD_WAVE: return ERR_BAD_WAVE;
    SOURCE_LINK_DATA: return ERR_LINK_DATA;
    SOURCE_LINK_ACK: return ERR_LINK_ACK;
    SOURCE_LINK_TAG: return ERR_LINK_TAG;
    SOURCE_LINK_CREDIT: return ERR_LINK_CREDIT;
    default: return ERR_LINK_BEAT;
  endcase
endfunction

function automatic logic [ApbDataW-1:0] pair_bit(err_source_e source);
  return ApbDataW'(1) << pair_cause(source);
endfunction

// the line a source records, 0 for every link source used here
function automatic line_addr_t pair_recorded_line(int unsigned slot);
  return pair_is_pipe(pair_source[slot]) ? pair_line[slot] : '0;
endfunction

// Data responses hold the channel for all of their beats, so a beat of another response can
// only come before or after them.
function automatic int pair_beats(err_source_e source);
  return source == SOURCE_LINK_DATA ? LinkBeats : 1;
endfunction

// The beat of the injected upsets: an unknown-tag acknowledgement has no error flag, a lone
// data beat carries a write-pool tag and a nonzero index, and the L2 model marks the beat it
// sends beyond the credits.
function automatic bit pair_beat_matches(err_source_e source);
  case (source)
    SOURCE_LINK_DATA: return link_rsp.kind == LINK_RSP_DATA && link_rsp.error;
    SOURCE_LINK_ACK: return link_rsp.kind == LINK_RSP_ACK && link_rsp.error;
    SOURCE_LINK_TAG: return link_rsp.kind == LINK_RSP_ACK && !link_rsp.error && u_l2.unknown_driven;
    SOURCE_LINK_CREDIT: return u_l2.beyond_driven;
    default:
    return link_rsp.kind == LINK_RSP_DATA && !link_rsp.error && link_rsp.tag[LinkTagW-1] &&
        link_rsp.beat != 0 && !u_l2.beyond_driven;
  endcase
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    pair_edge++;
    for (int slot = 0; slot < 2; slot++) begin
      if (!pair_armed[slot] || pair_event[slot] >= 0) continue;
      if (pair_is_pipe(pair_source[slot])) begin
        if (req_valid && req_ready && req.line == pair_line[slot]) pair_event[slot] = pair_edge;
      end else if (link_rsp_valid && pair_beat_matches(pair_source[slot])) begin
        pair_event[slot] = pair_edge;
      end
    end
    if (irq && pair_irq_first < 0) pair_irq_first = pair_edge;
    if (pair_clear_edge >= 0 && pair_edge == pair_clear_edge + 1) begin
      pair_irq_after_clear = irq;
      pair_clear_seen = 1'b1;
    end
    if (apb_psel && apb_penable && apb_pwrite && apb_pready && apb_paddr == ApbErrStatus &&
        pair_clear_edge < 0) begin
      pair_clear_edge = pair_edge;
    end
  end
end

// one unknown-tag beat: the rate is dropped again once the L2 model has sent it
always @(negedge clk) begin
  if (pair_tag_armed && u_l2.unknown_tags_injected != pair_tags_before) begin
    u_l2.set_unknown_tag_rate(0);
    pair_tag_armed = 1'b0;
  end
end

function automatic req_t pair_make_illegal(req_t base, err_source_e source);
  req_t r = base;
  case (source)
    SOURCE_BAD_OP: r.op = op_e'(3'd5);
    SOURCE_BAD_SCOPE: r.scope = scope_e'(2'd3);
    SOURCE_BAD_AMO: begin
      r.op  = OP_ATOMIC;
      r.amo = amo_e'(4'd8);
    end
    SOURCE_AMO_ALIGN: begin
      r.op = OP_ATOMIC;
      r.amo_wide = 1'b1;
      r.mask = lane_bytes(32'h0000_0002);
    end
    SOURCE_AMO_MASK: begin
      r.op   = OP_ATOMIC;
      r.mask = 128'h3;
    end
    default: r.wave = wave_t'(Waves);
  endcase
  return r;
endfunction

// An unknown op code cannot also be an atomic, so it shares a request with scope and wave only.
function automatic bit pair_can_share(err_source_e first, err_source_e second);
  return first != second && pair_is_pipe(first) && pair_is_pipe(second) &&
      !(first == SOURCE_BAD_OP && second inside {SOURCE_BAD_AMO, SOURCE_AMO_ALIGN, SOURCE_AMO_MASK});
endfunction

function automatic int pair_lead(err_source_e source);
  return source == SOURCE_LINK_ACK ? 3 : 2;
endfunction

// Called at the falling edge pair_lead edges ahead of the launch edge. A front-side launch is
// the handshake of the request, a link launch is the edge at which the upset beat is seen.
task automatic pair_launch(int unsigned slot, bit shared);
  err_source_e source = pair_source[slot];
  req_t r;
  case (source)
    SOURCE_LINK_DATA: void'(send_load(0, pair_line[slot]));
    SOURCE_LINK_ACK: begin
      void'(send_store(1 % Waves, pair_line[slot], lane_bytes(32'h0000_0f0f)));
      void'(send_release(1 % Waves));
    end
    SOURCE_LINK_TAG: begin
      pair_tags_before = u_l2.unknown_tags_injected;
      pair_tag_armed   = 1'b1;
      u_l2.set_unknown_tag_rate(1000);
    end
    SOURCE_LINK_BEAT: u_l2.send_lone_beat(1'b0, '0, $urandom_range(MaxLinkBeats - 1, 1));
    SOURCE_LINK_CREDIT: u_l2.send_beyond_at(1);
    default: begin
      r = make_req(OP_STORE, 2 % Waves, pair_line[slot], '1, SCOPE_DEV);
      r = pair_make_illegal(r, source);
      if (shared) r = pair_make_illegal(r, pair_source[1]);
      pair_shared_cause = regs_first_cause(r);
      void'(issue(r));
    end
  endcase
endtask

task automatic pair_read(output logic [ApbDataW-1:0] status, output logic [ApbDataW-1:0] info,
                         output line_addr_t line);
  logic [ApbDataW-1:0] lo;
  logic [ApbDataW-1:0] hi;
  apb_read(ApbErrStatus, status);
  apb_read(ApbErrInfo, info);
  apb_read(ApbErrLineLo, lo);
  apb_read(ApbErrLineHi, hi);
  line = line_addr_t'({hi[8:0], lo});
  if (hi[31:9] != 0) u_ref.fail($sformatf("ERR_LINE_HI %h has reserved bits set", hi));
endtask

// A beat beyond the credits needs an L2 that holds no response credit, which happens only while
// the L1 keeps every line of its response buffer. The L2 model queues the reads of a burst of
// misses and then sends them back to back while a stream of stores to two resident lines takes
// stage A and the data banks, so the fills drain slower than the beats arrive. The stores stay in
// their write-combining entries under a long timeout, so that they add no acknowledgement, and
// the stream leaves the front side free in the two edges ahead of a planned front-side launch.
localparam int unsigned StarveLines = (Mshrs - 4 < 40) ? Mshrs - 4 : 40;
localparam int unsigned StreamWave = 3 % Waves;
localparam int unsigned PairAttempts = 4;

bit pair_streaming = 1'b0;
longint pair_pipe_pushes[$];
line_addr_t pair_warm[$];
logic [ApbDataW-1:0] pair_timeout_saved;
int unsigned pair_starve_runs = 0;
int unsigned pair_skew = 0;
int unsigned pair_retries = 0;
int unsigned pair_unplaced_runs = 0;

always @(negedge clk) begin
  if (pair_streaming && u_coal.queued() == 0) begin
    bit quiet;
    quiet = 1'b0;
    foreach (pair_pipe_pushes[i]) begin
      if (pair_pipe_pushes[i] >= pair_edge && pair_pipe_pushes[i] - pair_edge <= 2) quiet = 1'b1;
    end
    if (!quiet) begin
      void'(send_store(StreamWave, pair_warm[pair_edge % 2], lane_bytes(lane_mask_t'($urandom()) | 1)));
    end
  end
end

task automatic pair_starve();
  longint unsigned start;
  int unsigned zero_edges = 0;
  foreach (pair_warm[i]) void'(send_load(StreamWave, pair_warm[i]));
  wait_quiet();
  apb_read(ApbTimeout, pair_timeout_saved);
  apb_write(ApbTimeout, {pair_timeout_saved[31:16], 16'hffff});
  u_l2.pause_responses(1'b1);
  for (int unsigned i = 0; i < StarveLines; i++) begin
    void'(send_load(3 + i % (Waves > 3 ? Waves - 3 : 1), fresh_line()));
  end
  start = u_ref.cycle;
  while ((u_l2.responses.size() < StarveLines || !u_coal.idle()) && u_ref.cycle - start < 1000) begin
    @(negedge clk);
  end
  u_l2.set_starved_order(1'b1);
  u_l2.pause_responses(1'b0);
  pair_pipe_pushes.delete();
  pair_streaming = 1'b1;
  start = u_ref.cycle;
  while (zero_edges < 4 && u_ref.cycle - start < 200) begin
    @(negedge clk);
    zero_edges = u_l2.rsp_credits_held() == 0 ? zero_edges + 1 : 0;
  end
  if (zero_edges < 4) u_ref.fail("the L2 model never ran out of response credits");
  repeat (pair_skew) @(negedge clk);
  pair_starve_runs++;
endtask

task automatic pair_end_starve();
  pair_streaming = 1'b0;
  pair_pipe_pushes.delete();
  u_l2.beyond_armed = 1'b0;
  u_l2.set_starved_order(1'b0);
  void'(send_release(StreamWave));
  apb_write(ApbTimeout, pair_timeout_saved);
endtask

// One run. Slot 1 is launched so that its report comes offset edges after that of slot 0, by the
// lone delays. With shared set, slot 0's request carries both causes. With a clear, only slot 0 is
// launched, after an earlier error of slot 1's source was recorded, and ERR_STATUS is written
// offset edges ahead of slot 0's report.
task automatic pair_run(err_source_e first, err_source_e second, bit two, bit shared,
                        pair_clear_e clear, int offset, output longint launch[2],
                        output longint event_edge[2], output longint clear_edge,
                        output logic irq_after_clear);
  longint push[2];
  longint report_base;
  longint clear_push = -1;
  int unsigned slots = (two && !shared) ? 2 : 1;
  logic [ApbDataW-1:0] clear_bits;
  longint unsigned start;
  bit waiting;
  bit starved = first == SOURCE_LINK_CREDIT || (two && second == SOURCE_LINK_CREDIT);
  bit linked = starved && two && !shared && !pair_is_pipe(first) && first != second;

  if (starved) pair_starve();
  @(negedge clk);
  pair_source[0] = first;
  pair_source[1] = second;
  pair_line[0] = fresh_line();
  pair_line[1] = shared ? pair_line[0] : fresh_line();
  pair_event = '{-1, -1};
  pair_irq_first = -1;
  pair_clear_edge = -1;
  pair_clear_seen = 1'b0;
  if (first == SOURCE_LINK_DATA || (two && second == SOURCE_LINK_DATA)) begin
    u_l2.set_read_error_rate(1000);
  end
  if (first == SOURCE_LINK_ACK || (two && second == SOURCE_LINK_ACK)) begin
    u_l2.set_ack_error_rate(1000);
  end

  // launch edges from the wanted report edges, all far enough ahead
  report_base = pair_edge + 2;
  for (int slot = 0; slot < slots; slot++) begin
    longint wanted = pair_edge + 2 + pair_launch_delay[pair_source[slot]] +
        pair_lead(pair_source[slot]) - (slot == 1 ? offset : 0);
    if (wanted > report_base) report_base = wanted;
  end
  if (clear != CLEAR_NONE && report_base < pair_edge + 4 + offset) begin
    report_base = pair_edge + 4 + offset;
  end
  for (int slot = 0; slot < slots; slot++) begin
    launch[slot] = report_base + (slot == 1 ? offset : 0) - pair_launch_delay[pair_source[slot]];
    push[slot]   = launch[slot] - pair_lead(pair_source[slot]);
  end
  if (clear != CLEAR_NONE) begin
    clear_push = report_base - offset - 3;
    clear_bits = pair_bit(second) | (clear == CLEAR_BOTH ? pair_bit(first) : '0);
  end
  pair_armed[0] = 1'b1;
  pair_armed[1] = two;

  // Under a starved link the other link source waits for a credit, so the model places the two
  // beats in order instead of at the planned edges.
  if (linked) u_l2.set_partner_order(offset <= 0, offset > 0 ? offset : 0);
  for (int slot = 0; slot < slots; slot++) begin
    if (pair_is_pipe(pair_source[slot])) pair_pipe_pushes.push_back(push[slot]);
  end

  // pushes in edge order, the register write in a process of its own
  for (longint at = pair_edge; at <= push[0] || (slots == 2 && at <= push[1]) ||
       at <= clear_push; at++) begin
    while (pair_edge < at) @(negedge clk);
    for (int slot = 0; slot < slots; slot++) begin
      if (push[slot] == at && !(linked && slot == 1 && offset > 0)) pair_launch(slot, shared);
    end
    if (clear_push == at) begin
      fork
        apb_write(ApbErrStatus, clear_bits);
      join_none
    end
  end

  // every port event seen, except a beat beyond the credits that found no cycle without a credit
  // once the other link source had gone
  start = u_ref.cycle;
  do begin
    @(posedge clk);
    waiting = pair_event[0] < 0 || (two && pair_event[1] < 0) ||
        (clear != CLEAR_NONE && !pair_clear_seen);
    if (linked && pair_event[0] >= 0 && pair_edge > pair_event[0] + 400) break;
  end while (waiting && u_ref.cycle - start < 3000);
  if (waiting && !(linked && pair_event[0] >= 0)) begin
    u_ref.fail($sformatf("%s and %s offset %0d: port events %0d and %0d never all seen",
                         first.name(), second.name(), offset, pair_event[0], pair_event[1]));
  end
  u_l2.set_read_error_rate(0);
  u_l2.set_ack_error_rate(0);
  if (starved) pair_end_starve();
  pair_armed = '{0, 0};
  event_edge = pair_event;
  clear_edge = pair_clear_edge;
  irq_after_clear = pair_irq_after_clear;
  regs_settle();
endtask

// Each source alone gives its delays. The report edge is the edge before the interrupt rises.
task automatic pair_measure(err_source_e source);
  longint launch[2];
  longint event_edge[2];
  longint clear_edge;
  logic irq_after_clear;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  line_addr_t line;
  pair_launch_delay[source] = 0;
  pair_report_delay[source] = 0;
  pair_run(source, source, 1'b0, 1'b0, CLEAR_NONE, 0, launch, event_edge, clear_edge,
           irq_after_clear);
  if (pair_irq_first < 0) u_ref.fail($sformatf("%s alone: no interrupt", source.name()));
  pair_report_delay[source] = pair_irq_first - 1 - event_edge[0];
  pair_launch_delay[source] = pair_irq_first - 1 - launch[0];
  $display("%s alone: launched at edge %0d, port event at %0d, reported at %0d", source.name(),
           launch[0], event_edge[0], pair_irq_first - 1);
  pair_read(status, info, line);
  if (status != pair_bit(source) || info != pair_cause(source) || line != pair_recorded_line(0)) begin
    u_ref.fail($sformatf("%s alone: ERR_STATUS %h ERR_INFO %h line %h, expected %h %0d %h",
                         source.name(), status, info, line, pair_bit(source), pair_cause(source),
                         pair_recorded_line(0)));
  end
  regs_clear_errors();
endtask

// Registers after a run of two slots. When both are reported in one cycle and come from the same
// side of the block, the specification leaves the record open, so either error is accepted and the
// one seen is printed.
task automatic pair_check(err_source_e first, err_source_e second, bit shared, int offset,
                          longint event_edge[2]);
  logic [ApbDataW-1:0] expected_status = pair_bit(first) | pair_bit(second);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  line_addr_t line;
  longint report[2];
  longint earliest;
  longint diff;
  bit classified;
  int winner;
  bit recorded_as[2];
  string what = $sformatf("%s then %s aimed %0d", first.name(), second.name(), offset);

  for (int slot = 0; slot < 2; slot++) begin
    report[slot] = event_edge[slot] + pair_report_delay[pair_source[slot]];
  end
  earliest = report[0] < report[1] ? report[0] : report[1];
  diff = report[1] - report[0];
  classified = pair_irq_first - 1 == earliest;
  pair_runs++;
  pair_read(status, info, line);
  for (int slot = 0; slot < 2; slot++) begin
    recorded_as[slot] = info == ApbDataW'(pair_cause(pair_source[slot])) &&
        line == pair_recorded_line(slot);
  end

  if (shared) begin
    pair_shared_runs++;
    if (status != ApbDataW'(1) << pair_shared_cause || info != ApbDataW'(pair_shared_cause) ||
        line != pair_line[0]) begin
      u_ref.fail($sformatf("%s in one request: ERR_STATUS %h ERR_INFO %h line %h, expected cause %0d alone and line %h",
                           what, status, info, line, pair_shared_cause, pair_line[0]));
    end
  end else begin
    if (status != expected_status) begin
      u_ref.fail($sformatf("%s: ERR_STATUS %h, expected %h", what, status, expected_status));
    end
    if (!classified) begin
      pair_unclassified++;
      winner = -1;
      $display("%s: interrupt from edge %0d, but the lone delays put the reports at %0d and %0d",
               what, pair_irq_first, report[0], report[1]);
    end else if (diff > 0) winner = 0;
    else if (diff < 0) winner = 1;
    else if (pair_is_pipe(first) != pair_is_pipe(second)) winner = pair_is_pipe(first) ? 0 : 1;
    else winner = -1;
    if (winner >= 0 ? !recorded_as[winner] : !(recorded_as[0] || recorded_as[1])) begin
      u_ref.fail($sformatf(
                 "%s: reports at edges %0d and %0d, ERR_INFO %h line %h, expected %s",
                 what,
                 report[0],
                 report[1],
                 info,
                 line,
                 winner >= 0 ? pair_source[winner].name() : "either"
                 ));
    end
    if (classified && diff >= -1 && diff <= 1) pair_reached[first][second][diff+1] = 1'b1;
    if (second == SOURCE_LINK_CREDIT) begin
      $display("%s: port events at edges %0d and %0d, reports %0d edges apart", what,
               event_edge[0], event_edge[1], diff);
    end
    if (classified && diff == 0 && winner < 0) begin
      $display("%s: both reported at edge %0d, ERR_INFO %0d recorded", what, report[0], info);
    end
  end
  @(posedge clk);
  if (irq !== 1'b1) u_ref.fail($sformatf("%s: irq %b with IRQ_EN set", what, irq));

  // the recorded cause cleared alone leaves the other bit, the record and the interrupt
  if ((status & ~(ApbDataW'(1) << info[3:0])) != 0 && status[info[3:0]]) begin
    apb_write(ApbErrStatus, ApbDataW'(1) << info[3:0]);
    apb_expect(ApbErrStatus, status & ~(ApbDataW'(1) << info[3:0]), " after clearing the recorded bit");
    apb_expect(ApbErrInfo, info, " after clearing the recorded bit");
    apb_expect(ApbErrLineLo, line[31:0], " after clearing the recorded bit");
    @(posedge clk);
    if (irq !== 1'b1) u_ref.fail($sformatf("%s: irq dropped with a status bit still set", what));
  end
  regs_clear_errors();
  apb_expect(ApbErrInfo, info, " after clearing every bit");
endtask

// An error of source reported offset edges after the write of ERR_STATUS that clears an
// earlier error of another source, or that clears both bits. Every beat of a data response with
// the error flag reports LINK_DATA again, so a write that clears both bits while a later beat is
// reported leaves the bit set and records that beat.
task automatic pair_check_clear(err_source_e source, err_source_e earlier, pair_clear_e clear,
                                int offset, longint event_edge[2], longint clear_edge,
                                logic irq_after_clear, line_addr_t earlier_line);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  logic [ApbDataW-1:0] expected_status;
  line_addr_t line;
  line_addr_t expected_line;
  logic [3:0] expected_cause;
  longint report = event_edge[0] + pair_report_delay[source];
  longint diff = report - clear_edge;
  longint last_diff = diff + pair_beats(source) - 1;
  logic expected_irq = clear == CLEAR_FIRST ? diff <= 0 : diff <= 0 && last_diff >= 0;
  string what = $sformatf("%s against a clear of %s%s aimed %0d", source.name(), earlier.name(),
                          clear == CLEAR_BOTH ? " and its own bit" : "", offset);

  pair_runs++;
  pair_read(status, info, line);
  if (irq_after_clear !== expected_irq) begin
    pair_unclassified++;
    $display("%s: irq %b the edge after the write at %0d, but the lone delay puts the report at %0d",
             what, irq_after_clear, clear_edge, report);
    if (status != pair_bit(source) && status != 0) begin
      u_ref.fail($sformatf("%s: ERR_STATUS %h", what, status));
    end
    if (!((info == ApbDataW'(pair_cause(source)) && line == pair_recorded_line(0)) ||
          (info == ApbDataW'(pair_cause(earlier)) && line == earlier_line))) begin
      u_ref.fail($sformatf("%s: ERR_INFO %h line %h", what, info, line));
    end
  end else begin
    if (clear == CLEAR_FIRST) begin
      expected_status = pair_bit(source);
      expected_cause = diff < 0 ? pair_cause(earlier) : pair_cause(source);
      expected_line = diff < 0 ? earlier_line : pair_recorded_line(0);
    end else begin
      expected_status = last_diff < 0 ? '0 : pair_bit(source);
      expected_cause = last_diff < 0 ? pair_cause(earlier) : pair_cause(source);
      expected_line = last_diff < 0 ? earlier_line : pair_recorded_line(0);
    end
    if (status != expected_status || info != ApbDataW'(expected_cause) || line != expected_line) begin
      u_ref.fail($sformatf(
                 "%s: report at edge %0d, write at %0d: ERR_STATUS %h ERR_INFO %h line %h, expected %h %0d %h",
                 what,
                 report,
                 clear_edge,
                 status,
                 info,
                 line,
                 expected_status,
                 expected_cause,
                 expected_line
                 ));
    end
    if (diff >= -1 && diff <= 1) pair_clear_reached[source][clear-1][diff+1] = 1'b1;
  end
  @(posedge clk);
  if (irq !== (status != 0)) begin
    u_ref.fail($sformatf("%s: irq %b with IRQ_EN set and ERR_STATUS %h", what, irq, status));
  end
  regs_clear_errors();
endtask

// A data response cut off by beat 0 of an unknown tag reports both causes in one cycle.
task automatic pair_cut_with_tag();
  for (int unsigned round = 0; round < 2; round++) begin
    line_addr_t x = fresh_line();
    int unsigned cuts_before = u_l2.cuts_injected;
    longint unsigned start;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] info;
    line_addr_t line;
    u_l2.cut_response(x, 2, 1 + round % (LinkBeats - 1));
    void'(send_load(0, x));
    start = u_ref.cycle;
    while (u_l2.cuts_injected == cuts_before && u_ref.cycle - start < 2000) @(posedge clk);
    if (u_l2.cuts_injected == cuts_before) u_ref.fail("the L2 model never cut the response");
    regs_settle();
    pair_read(status, info, line);
    if (status != ((ApbDataW'(1) << ERR_LINK_BEAT) | (ApbDataW'(1) << ERR_LINK_TAG)) ||
        info != ApbDataW'(ERR_LINK_BEAT) || line != x) begin
      u_ref.fail($sformatf(
                 "cut by an unknown tag: ERR_STATUS %h ERR_INFO %h line %h, expected LINK_BEAT and LINK_TAG with LINK_BEAT of line %h recorded",
                 status, info, line, x));
    end
    regs_clear_errors();
  end
endtask

// A beat beyond the credits reports LINK_CREDIT alone, whatever its tag, kind, index or error
// flag. Each form of the L2 model's lone beat beyond the credits is sent once the L2 is starved.
task automatic pair_beyond_unknown();
  for (int unsigned form = 0; form < 5; form++) begin
    int unsigned beyond_before = u_l2.overcredits_injected;
    longint unsigned start;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] info;
    line_addr_t line;
    string what = $sformatf("lone beat beyond the credits, form %0d", form);
    regs_clear_errors();
    pair_starve();
    u_l2.send_lone_beyond(form);
    start = u_ref.cycle;
    while (u_l2.lone_beyond_pending() && u_ref.cycle - start < 400) @(posedge clk);
    pair_end_starve();
    if (u_l2.lone_beyond_pending() || u_l2.overcredits_injected != beyond_before + 1) begin
      u_ref.fail($sformatf("%s: not sent", what));
      u_l2.send_lone_beyond(-1);
    end
    regs_settle();
    pair_read(status, info, line);
    if (status != ApbDataW'(1) << ERR_LINK_CREDIT || info != ApbDataW'(ERR_LINK_CREDIT) ||
        line != '0) begin
      u_ref.fail($sformatf("%s: ERR_STATUS %h ERR_INFO %h line %h, expected LINK_CREDIT alone and line 0",
                           what, status, info, line));
    end
    regs_clear_errors();
    if (u_l2.rsp_credits_held() != RspCredits) begin
      u_ref.fail($sformatf("%s: the L2 holds %0d response credits, granted %0d", what,
                           u_l2.rsp_credits_held(), RspCredits));
    end
  end
endtask

// Two link beats cannot share a cycle, and no beat of another response comes inside a data
// response, so some reports of two link sources cannot meet. Two front-side requests cannot
// be taken in one cycle either.
function automatic bit pair_reachable(err_source_e first, err_source_e second, int diff);
  longint gap;
  if (pair_is_pipe(first) != pair_is_pipe(second)) return 1'b1;
  gap = pair_report_delay[first] - pair_report_delay[second] + diff;
  if (pair_is_pipe(first)) return gap != 0;
  return gap >= pair_beats(first) || -gap >= pair_beats(second);
endfunction

task automatic corner_test_err_pairs();
  longint launch[2];
  longint event_edge[2];
  longint clear_edge;
  logic irq_after_clear;
  int unsigned missed = 0;
  int unsigned unreachable = 0;
  int unsigned unplaced = 0;
  u_l2.set_fixed_latency(20);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  apb_write(ApbCtrl, 32'h1);
  regs_clear_errors();
  pair_warm = '{line_at(1, 40), line_at(2, 40)};

  // each source alone
  for (int source = 0; source < ErrSources; source++) pair_measure(err_source_e'(source));

  // every pair of sources, aimed from two edges apart in one order to two in the other
  for (int first = 0; first < ErrSources; first++) begin
    for (int second = first + 1; second < ErrSources; second++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        // A beat beyond the credits waits for a cycle in which the L1 returns no credit, and a
        // beat after it for one in which the L1 returns one. A run with it is therefore repeated
        // when it missed the meeting it aimed at, each time an edge later in the starved phase.
        for (int attempt = 0; attempt < PairAttempts; attempt++) begin
          pair_skew = attempt;
          if (attempt != 0) pair_retries++;
          pair_run(err_source_e'(first), err_source_e'(second), 1'b1, 1'b0, CLEAR_NONE, offset,
                   launch, event_edge, clear_edge, irq_after_clear);
          if (event_edge[1] < 0 && second == SOURCE_LINK_CREDIT) begin
            pair_runs++;
            pair_unplaced_runs++;
            $display("%s then %s aimed %0d: port event at edge %0d, and no cycle without a credit after it",
                     pair_name(first), pair_name(second), offset, event_edge[0]);
            regs_clear_errors();
          end else begin
            pair_check(err_source_e'(first), err_source_e'(second), 1'b0, offset, event_edge);
          end
          if (second != SOURCE_LINK_CREDIT || offset < -1 || offset > 1 ||
              pair_reached[first][second][offset+1] ||
              !pair_reachable(err_source_e'(first), err_source_e'(second), offset)) begin
            break;
          end
        end
        pair_skew = 0;
      end
    end
  end

  // one front-side source twice in a row, and two causes in one request
  for (int first = 0; first < PipeSources; first++) begin
    pair_run(err_source_e'(first), err_source_e'(first), 1'b1, 1'b0, CLEAR_NONE, 1, launch,
             event_edge, clear_edge, irq_after_clear);
    pair_check(err_source_e'(first), err_source_e'(first), 1'b0, 1, event_edge);
    for (int second = first + 1; second < PipeSources; second++) begin
      if (!pair_can_share(err_source_e'(first), err_source_e'(second))) continue;
      pair_run(err_source_e'(first), err_source_e'(second), 1'b1, 1'b1, CLEAR_NONE, 0, launch,
               event_edge, clear_edge, irq_after_clear);
      pair_check(err_source_e'(first), err_source_e'(second), 1'b1, 0, event_edge);
    end
  end

  // every source against the write that clears the status
  for (int source = 0; source < ErrSources; source++) begin
    err_source_e earlier = source == SOURCE_BAD_SCOPE ? SOURCE_BAD_WAVE : SOURCE_BAD_SCOPE;
    for (int clear = CLEAR_FIRST; clear <= CLEAR_BOTH; clear++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int attempt = 0; attempt < PairAttempts; attempt++) begin
          line_addr_t earlier_line = fresh_line();
          pair_skew = attempt;
          if (attempt != 0) pair_retries++;
          void'(issue(pair_make_illegal(make_req(OP_STORE, 3 % Waves, earlier_line, '1,
                                                 SCOPE_DEV), earlier)));
          regs_settle();
          apb_expect(ApbErrStatus, pair_bit(earlier), " before the clear");
          pair_run(err_source_e'(source), earlier, 1'b0, 1'b0, pair_clear_e'(clear), offset,
                   launch, event_edge, clear_edge, irq_after_clear);
          pair_check_clear(err_source_e'(source), earlier, pair_clear_e'(clear), offset,
                           event_edge, clear_edge, irq_after_clear, earlier_line);
          if (source != SOURCE_LINK_CREDIT || pair_clear_reached[source][clear-1][offset+1]) break;
        end
        pair_skew = 0;
      end
    end
  end

  pair_cut_with_tag();
  pair_beyond_unknown();

  // every reachable meeting was reached
  for (int first = 0; first < ErrSources; first++) begin
    for (int second = first + 1; second < ErrSources; second++) begin
      for (int diff = -1; diff <= 1; diff++) begin
        if (pair_reached[first][second][diff+1]) continue;
        if (diff == 0 && pair_can_share(err_source_e'(first), err_source_e'(second))) continue;
        if (!pair_reachable(err_source_e'(first), err_source_e'(second), diff)) begin
          unreachable++;
          $display("%s and %s %0d edges apart: not possible at the ports",
                   pair_name(first), pair_name(second), diff);
          continue;
        end
        // On a starved link the L2 model places a beat only where the L1 returns a credit, so
        // these meetings of two link beats are listed rather than failed.
        if (second == SOURCE_LINK_CREDIT && !pair_is_pipe(err_source_e'(first))) begin
          unplaced++;
          $display("%s and %s %0d edges apart: not placed by the L2 model", pair_name(first),
                   pair_name(second), diff);
          continue;
        end
        missed++;
        u_ref.fail($sformatf("%s reported %0d edges after %s was never reached",
                             pair_name(second), diff, pair_name(first)));
      end
    end
    for (int clear = 0; clear < 2; clear++) begin
      for (int diff = -1; diff <= 1; diff++) begin
        if (pair_clear_reached[first][clear][diff+1]) continue;
        missed++;
        u_ref.fail($sformatf("%s reported %0d edges after the %s clear was never reached",
                             pair_name(first), diff, clear ? "double" : "single"));
      end
    end
  end
  $display("%0d runs, %0d in one request, %0d outside the lone delays, %0d meetings not possible, %0d not placed, %0d missed, %0d runs with the L2 out of credits, %0d of them repeated and %0d without the beat beyond the credits",
           pair_runs, pair_shared_runs, pair_unclassified, unreachable, unplaced, missed,
           pair_starve_runs, pair_retries, pair_unplaced_runs);
  apb_write(ApbCtrl, 0);
  u_ref.strict_load_errors = 0;
endtask

// A load's acquire epoch is read at T and carried to C. These cycles have an acquire of the load's
// wave at C, or an advance at C that clamps the epoch the load has read.
int unsigned corner_acquire_forwards = 0;
int unsigned corner_clamp_forwards = 0;

// The counts and the wave age read signals inside the units, which a synthesized netlist does
// not keep, so a gate-level build leaves them out and stops the test that needs them.
`ifndef AL1_GATES
always @(posedge clk) begin
  if (rst_n && u_dut.u_tag_pipe.t_valid_q && u_dut.u_tag_pipe.t_op_q.src == SRC_FRONT &&
      !u_dut.u_tag_pipe.t_op_q.illegal && u_dut.u_tag_pipe.t_op_q.op == OP_LOAD) begin
    if (u_dut.u_epoch_mgr.c_legal &&
        u_dut.u_epoch_mgr.c_op_i.wave == u_dut.u_tag_pipe.t_op_q.wave) begin
      corner_acquire_forwards++;
    end else if (u_dut.u_epoch_mgr.advance &&
                 u_dut.u_epoch_mgr.t_wave_epoch == u_dut.u_epoch_mgr.clamp_epoch) begin
      corner_clamp_forwards++;
    end
  end
end

function automatic int corner_wave_age(int unsigned wave);
  int range = 1 << EpochW;
  return (int'(u_dut.u_epoch_mgr.epoch_q) - int'(u_dut.u_epoch_mgr.wave_epoch_q[wave]) + range) %
      range;
endfunction
`else
function automatic int corner_wave_age(int unsigned wave);
  $fatal(1, "the wave age needs the epoch manager's registers, which a netlist does not keep");
  return 0;
endfunction
`endif

// One miss and one acquire of wave v, which advance the epoch once.
task automatic corner_advance(int unsigned v);
  void'(send_load(v, fresh_line()));
  void'(send_acquire(v));
endtask

// front-side accepts, acquire completions and reads of each line while a round watches them
typedef struct {
  longint cycle;
  op_e op;
  int unsigned wave;
} corner_accept_t;

bit corner_front_trace = 1'b0;
longint corner_front_cycle = 0;
corner_accept_t corner_accepts[$];
cpl_t corner_acq_cpls[$];
int unsigned corner_line_reads[line_addr_t];

always @(posedge clk) begin
  if (rst_n) begin
    corner_front_cycle++;
    if (corner_front_trace) begin
      if (req_valid && req_ready) begin
        corner_accepts.push_back('{cycle: corner_front_cycle, op: req.op, wave: int'(req.wave)});
      end
      if (acq_cpl_valid && acq_cpl_ready) corner_acq_cpls.push_back(acq_cpl);
      if (link_req_valid && link_req.kind == LINK_READ) corner_line_reads[link_req.line]++;
    end
  end
end

typedef struct {
  logic [ApbDataW-1:0] hit;
  logic [ApbDataW-1:0] miss;
  logic [ApbDataW-1:0] advance;
  logic [ApbDataW-1:0] acquire;
  logic [ApbDataW-1:0] status;
} corner_counts_t;

int unsigned corner_pair_rounds = 0;
int unsigned corner_pair_back_to_back = 0;

task automatic corner_read_counts(output corner_counts_t counts);
  wait_cycles(2);
  apb_read(ApbCntHit, counts.hit);
  apb_read(ApbCntMiss, counts.miss);
  apb_read(ApbCntAdvance, counts.advance);
  apb_read(ApbCntAcquire, counts.acquire);
  apb_read(ApbErrStatus, counts.status);
endtask

task automatic corner_trace_start();
  corner_accepts.delete();
  corner_acq_cpls.delete();
  corner_line_reads.delete();
  corner_front_trace = 1'b1;
endtask

function automatic int unsigned corner_reads_of(line_addr_t line);
  return corner_line_reads.exists(line) ? corner_line_reads[line] : 0;
endfunction

// The load of one round must hit, as the load ahead of the remote write did, so the counters
// are compared around the pair.
function automatic void corner_check_pair(string what, int unsigned acquire_wave, bit acquire_error,
                                          int unsigned load_wave, line_addr_t line,
                                          corner_counts_t prior, corner_counts_t later,
                                          int unsigned advances);
  corner_pair_rounds++;
  if (corner_accepts.size() != 2 || corner_accepts[0].op != OP_ACQUIRE ||
      corner_accepts[0].wave != acquire_wave || corner_accepts[1].op != OP_LOAD ||
      corner_accepts[1].wave != load_wave) begin
    u_ref.fail($sformatf("%s: %0d front-side accepts, not the acquire of wave %0d and the load",
                         what, corner_accepts.size(), acquire_wave));
    return;
  end
  if (corner_accepts[1].cycle != corner_accepts[0].cycle + 1) begin
    u_ref.fail($sformatf("%s: load of wave %0d taken %0d edges after the acquire, not 1", what,
                         load_wave, corner_accepts[1].cycle - corner_accepts[0].cycle));
  end else begin
    corner_pair_back_to_back++;
  end
  if (corner_acq_cpls.size() != 1 || corner_acq_cpls[0].wave != acquire_wave ||
      corner_acq_cpls[0].error != acquire_error) begin
    u_ref.fail($sformatf("%s: %0d acquire completions, expected one for wave %0d with error %0d",
                         what, corner_acq_cpls.size(), acquire_wave, acquire_error));
  end
  if (corner_reads_of(line) != 0) begin
    u_ref.fail($sformatf("%s: load of wave %0d read line %h from L2 instead of hitting", what,
                         load_wave, line));
  end
  if (later.hit - prior.hit != 1 || later.miss != prior.miss) begin
    u_ref.fail($sformatf("%s: CNT_HIT rose by %0d and CNT_MISS by %0d, expected 1 and 0", what,
                         later.hit - prior.hit, later.miss - prior.miss));
  end
  if (later.advance - prior.advance != advances) begin
    u_ref.fail($sformatf("%s: CNT_ADVANCE rose by %0d, expected %0d", what,
                         later.advance - prior.advance, advances));
  end
  if (later.acquire - prior.acquire != 1) begin
    u_ref.fail($sformatf("%s: CNT_ACQUIRE rose by %0d, expected 1", what,
                         later.acquire - prior.acquire));
  end
  if (later.status != prior.status) begin
    u_ref.fail($sformatf("%s: ERR_STATUS went from %h to %h", what, prior.status, later.status));
  end
endfunction

// a fetch of the line by the wave, and a load of it that must hit
task automatic corner_resident(int unsigned wave, line_addr_t line, int unsigned other,
                               bit advance_after, string what);
  corner_counts_t prior;
  corner_counts_t later;
  void'(send_load(wave, line));
  wait_quiet();
  if (advance_after) epoch_acquire(other);
  corner_read_counts(prior);
  void'(send_load(wave, line));
  wait_quiet();
  corner_read_counts(later);
  if (later.hit - prior.hit != 1) begin
    u_ref.fail($sformatf("%s: line %h not a hit for wave %0d before the remote write", what, line,
                         wave));
  end
endtask

// Wave w holds line l fresh, and a remote write then changes l in L2. An acquire of w with scope
// 3 is taken with a load of w to l in the next cycle. The acquire must complete with the error
// flag and change nothing, so the load hits without a read and no epoch advance is counted. In
// the clean variant an acquire of wave u has advanced the epoch since the fetch, so an acquire
// epoch copied without an advance would make the load miss as well. A legal acquire of w and a
// load of w follow, and the reference model makes that load return the remote write.
task automatic corner_illegal_round(int unsigned w, int unsigned u, bit clean);
  string what = $sformatf("illegal acquire of wave %0d (%s)", w, clean ? "clean" : "dirty");
  line_addr_t l = fresh_line();
  req_t bad = make_req(OP_ACQUIRE, w, '0, '0, SCOPE_DEV);
  corner_counts_t prior;
  corner_counts_t later;
  bad.scope = scope_e'(2'd3);

  corner_resident(w, l, u, clean, what);
  remote(l, '1, random_line());

  corner_read_counts(prior);
  corner_trace_start();
  void'(issue(bad));
  void'(send_load(w, l));
  wait_quiet();
  corner_front_trace = 1'b0;
  corner_read_counts(later);
  corner_check_pair(what, w, 1'b1, w, l, prior, later, 0);

  void'(send_acquire(w));
  void'(send_load(w, l));
  wait_quiet();
endtask

// Wave v holds line l fresh, and a remote write then changes l in L2. A legal acquire of wave w
// advances the epoch and is taken with a load of v to l in the next cycle. The acquire epoch of v
// must not move, so the load hits without a read. A load of w to l follows, which the reference
// model makes return the remote write.
task automatic corner_other_wave_round(int unsigned w, int unsigned v, scope_e scope);
  string what = $sformatf("acquire of wave %0d, load of wave %0d", w, v);
  line_addr_t l = fresh_line();
  corner_counts_t prior;
  corner_counts_t later;

  corner_resident(v, l, w, 1'b0, what);
  remote(l, '1, random_line());

  corner_read_counts(prior);
  corner_trace_start();
  void'(send_acquire(w, scope));
  void'(send_load(v, l));
  wait_quiet();
  corner_front_trace = 1'b0;
  corner_read_counts(later);
  corner_check_pair(what, w, 1'b0, v, l, prior, later, 1);

  void'(send_load(w, l));
  wait_quiet();
endtask

// An acquire of wave w followed in the next cycle by a load of w of a line that changed in L2
// after its fetch, the same pair with an illegal acquire of w and with an acquire of another
// wave, and an advance that clamps the acquire epoch of w with a load of w right behind it. The
// reference model checks every value, and the tag pipe's WaveAgeBelowRetire fails on a clamp
// that the load does not see.
task automatic corner_test_epoch_forward();
  int retire = 1 << (EpochW - 2);
  int unsigned rounds = Large ? 3 : 4;
  u_l2.set_fixed_latency(8);

  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned w = (round * 5) % Waves;
    line_addr_t l = fresh_line();
    void'(send_load(w, l));
    wait_quiet();
    remote(l, '1, random_line());
    void'(send_acquire(w, scope_e'(round % 3)));
    void'(send_load(w, l));
    void'(send_load((w + 1) % Waves, l));
    wait_quiet();
  end

  // illegal acquires and acquires of another wave, each with a load right behind it
  for (int unsigned round = 0; round < 16; round++) begin
    int unsigned w = (round * 5 + 2) % Waves;
    corner_illegal_round(w, (w + 1) % Waves, round % 2 != 0);
  end
  for (int unsigned round = 0; round < 16; round++) begin
    int unsigned w = (round * 3) % Waves;
    int unsigned v = (w + 1 + round % (Waves - 1)) % Waves;
    corner_other_wave_round(w, v, scope_e'(round % 3));
  end
  if (corner_pair_back_to_back != corner_pair_rounds) begin
    u_ref.fail($sformatf("%0d of %0d acquire and load pairs were taken back to back",
                         corner_pair_back_to_back, corner_pair_rounds));
  end

  for (int unsigned round = 0; round < rounds; round++) begin
    int unsigned w = (round * 3 + 1) % Waves;
    int unsigned v = (w + 1) % Waves;
    line_addr_t l = fresh_line();
    void'(send_load(w, l));
    wait_quiet();
    epoch_acquire(w);

    // advances in a stream, then one at a time up to the last one before the clamp
    while (corner_wave_age(w) < retire - 8) begin
      while (u_coal.queued() > 4) @(posedge clk);
      corner_advance(v);
    end
    wait_quiet();
    while (corner_wave_age(w) < retire - 1) begin
      corner_advance(v);
      wait_quiet();
    end

    corner_advance(v);
    void'(send_load(w, l));
    wait_quiet();
    if (corner_wave_age(w) != retire - 1) begin
      u_ref.fail($sformatf("wave %0d is at age %0d after its clamp, not %0d", w,
                           corner_wave_age(w), retire - 1));
    end
  end

  $display("%0d loads at T saw an acquire of their wave at C, %0d saw a clamp of their epoch",
           corner_acquire_forwards, corner_clamp_forwards);
  $display("%0d of %0d acquire and load pairs of the illegal and other-wave rounds back to back",
           corner_pair_back_to_back, corner_pair_rounds);
  if (corner_acquire_forwards == 0) u_ref.fail("no load at T met an acquire of its wave at C");
  if (corner_clamp_forwards == 0) u_ref.fail("no load at T met a clamp of its acquire epoch");
endtask

// every request accepted and answered within a bound, or the test ends with the error status
task automatic corner_wait_done(string what);
  longint unsigned start = u_ref.cycle;
  logic [ApbDataW-1:0] status;
  @(posedge clk);
  while ((!u_coal.idle() || u_ref.outstanding() != 0) && u_ref.cycle - start < 2000) begin
    @(posedge clk);
  end
  if (u_coal.idle() && u_ref.outstanding() == 0) return;
  apb_read(ApbErrStatus, status);
  u_ref.dump();
  u_ref.fail($sformatf("%s: %0d operations outstanding 2000 cycles on (cycle %0d), ERR_STATUS %h",
                       what, u_ref.outstanding(), u_ref.cycle, status));
  $fatal(1, "TEST FAILED");
endtask

// One request answered in its own cycle, with loads of the line from other waves behind it.
task automatic corner_answer_round(logic [2:0] kind, int unsigned round);
  int unsigned w = round % Waves;
  int unsigned other = (round + 1) % Waves;
  line_addr_t x = fresh_line();
  int unsigned answered_before = corner_answered[kind];
  bit wide = round % 2;
  string what = $sformatf("round %0d kind %0d", round, kind);

  u_l2.set_answer_on_request(8'(1 << kind), 1000);
  case (kind)
    LINK_READ: begin
      void'(send_load(w, x, round % 2 ? '1 : lane_bytes(lane_mask_t'($urandom()) | 1)));
      if (round % 4 >= 2) void'(send_load(other, x, lane_bytes(lane_mask_t'($urandom()) | 1)));
    end
    LINK_ATOMIC: begin
      void'(send_atomic(w, x, atomic_mask(wide, lane_mask_t'($urandom()) | 1), amo_e'(round % 8),
                        wide, 1'b1, SCOPE_DEV, atomic_operands(wide)));
    end
    LINK_SYS_ACQ: begin
      void'(send_acquire(w, SCOPE_SYS));
    end
    default: begin
      if (round % 2) void'(send_store(w, x, lane_bytes(lane_mask_t'($urandom()) | 1)));
      void'(send_release(w, SCOPE_SYS));
    end
  endcase
  corner_wait_done(what);
  u_l2.set_answer_on_request('0, 0);

  void'(send_load(other, x));
  void'(send_load(w, x, lane_bytes(32'h8000_0001)));
  corner_wait_done(what);
  if (corner_answered[kind] == answered_before) u_ref.fail($sformatf("%s: not answered in its cycle", what));
  if (kind == LINK_SYS_REL && corner_rel_flags[w].size() != 0 && corner_rel_flags[w][$]) begin
    u_ref.fail($sformatf("%s: the system release of wave %0d completed with the error flag", what, w));
  end
endtask

// The L2 answers requests in the cycle in which they are on the request channel: reads and
// returning atomics with beat 0 of their data, system acquires and releases with their
// acknowledgement. Each must be taken as the answer to that request, with no error.
task automatic corner_test_beat_on_request();
  logic [2:0] kinds[4] = '{LINK_READ, LINK_ATOMIC, LINK_SYS_ACQ, LINK_SYS_REL};
  line_addr_t pool[$];
  int unsigned round = 0;

  u_l2.set_fixed_latency(20);
  apb_write(ApbCtrl, 32'h1);
  regs_clear_errors();
  corner_irq_first = -1;

  // each kind alone on a quiet block
  foreach (kinds[k]) begin
    for (int unsigned i = 0; i < 6; i++) begin
      corner_answer_round(kinds[k], round);
      round++;
    end
  end
  regs_expect_error(0, -1, '0, "answers on a quiet block");

  // every kind at once, answered whenever the L2 could perform the request at once
  u_l2.set_answer_on_request(8'b0011_1001, 1000);
  for (int unsigned i = 0; i < 8; i++) begin
    line_addr_t x = fresh_line();
    int unsigned w = (4 * i) % Waves;
    void'(send_store(w, fresh_line(), lane_bytes(lane_mask_t'($urandom()) | 1)));
    void'(send_release(w, SCOPE_SYS));
    void'(send_load((w + 1) % Waves, x));
    void'(send_atomic((w + 2) % Waves, fresh_line(), lane_bytes(32'hffff_ffff), AMO_ADD, 1'b0, 1'b1,
                      SCOPE_DEV, atomic_operands(1'b0)));
    void'(send_acquire((w + 3) % Waves, SCOPE_SYS));
    void'(send_load((w + 3) % Waves, x));
    corner_wait_done($sformatf("burst %0d", i));
  end

  // random traffic, half of the requests that can be answered at once answered in their cycle
  for (int unsigned i = 0; i < 8; i++) pool.push_back(line_at(24 + i % 4, i));
  u_l2.set_random_latency(4, 40);
  u_l2.set_answer_on_request(8'b0011_1001, 500);
  for (int unsigned n = 0; n < 1500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t line = kind < 20 ? fresh_line() : pool[$urandom_range(pool.size() - 1, 0)];
    bit wide = $urandom_range(1, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 40) void'(send_load(w, line, random_mask()));
    else if (kind < 60) void'(send_store(w, line, random_mask()));
    else if (kind < 72) begin
      void'(send_atomic(w, line, atomic_mask(wide, lane_mask_t'($urandom()) | 1),
                        amo_e'($urandom_range(7, 0)), wide, 1'b1, SCOPE_DEV, atomic_operands(wide)));
    end else if (kind < 80) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 94) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else wait_cycles($urandom_range(10, 1));
  end
  corner_wait_done("random traffic");
  u_l2.set_answer_on_request('0, 0);
  regs_settle();

  $display("requests answered in their own cycle: %0d reads, %0d returning atomics, %0d system acquires, %0d system releases",
           corner_answered[LINK_READ], corner_answered[LINK_ATOMIC], corner_answered[LINK_SYS_ACQ],
           corner_answered[LINK_SYS_REL]);
  foreach (kinds[k]) begin
    if (corner_answered[kinds[k]] == 0) begin
      u_ref.fail($sformatf("no request of kind %0d was answered in its own cycle", kinds[k]));
    end
  end
  if (u_l2.strays_sent != 0) u_ref.fail("a stray beat was sent");
  regs_expect_error(0, -1, '0, "answers in the request cycle");
  if (corner_irq_first >= 0) u_ref.fail($sformatf("irq_o rose at edge %0d", corner_irq_first));
  apb_write(ApbCtrl, 0);
endtask

// One read whose tag comes in a data beat offset edges ahead of the read request. Busy reads are
// held by the L2 first, so the read takes MSHR busy, the lowest free one. The lead is the count
// of edges from the handshake of a load on a quiet block to its read request.
task automatic corner_early_round(int unsigned busy, int unsigned offset, int unsigned beat,
                                  longint lead, int unsigned round);
  line_addr_t x = fresh_line();
  int unsigned w = round % Waves;
  int unsigned other = (round + 1) % Waves;
  link_tag_t tag = read_tag(LinkIdxW'(busy));
  longint target;
  longint unsigned start;
  logic [ApbDataW-1:0] status_bit = beat == 0 ? LinkTagBit : LinkBeatBit;
  string what = $sformatf("round %0d (tag %h, beat %0d, %0d edges early)", round, tag, beat, offset);

  apb_write(ApbCtrl, 32'(round % 2));
  regs_clear_errors();
  if (busy != 0) begin
    u_l2.set_fixed_latency(400);
    for (int unsigned i = 0; i < busy; i++) void'(send_load(w, fresh_line()));
    wait_cycles(40);
  end
  u_l2.set_fixed_latency(30);

  // the load, the stray beat and a load of the line from another wave one edge later
  corner_watch_kind = LINK_READ;
  corner_watch_line = x;
  corner_req_edge   = -1;
  corner_stray_tag  = tag;
  corner_stray_edge = -1;
  target = corner_edge + 3;
  corner_push_at(target, make_req(OP_LOAD, other, x, '1, SCOPE_DEV));
  u_l2.send_stray_at(int'(lead) - int'(offset) + 1, tag, beat);
  @(negedge clk);
  void'(send_load((round + 2) % Waves, x, lane_bytes(32'hf00f_0ff1)));

  corner_wait_for(1'b0, what);
  start = u_ref.cycle;
  while (u_l2.stray_pending() && u_ref.cycle - start < 100) @(posedge clk);
  if (corner_stray_edge < 0 || corner_req_tag != tag ||
      corner_req_edge - corner_stray_edge != longint'(offset)) begin
    u_ref.fail($sformatf("%s not placed: read with tag %h at edge %0d, beat at edge %0d", what,
                         corner_req_tag, corner_req_edge, corner_stray_edge));
  end
  corner_wait_done(what);
  regs_settle();
  if (u_ref.rsp_credits_returned != u_ref.rsp_beats) begin
    u_ref.fail($sformatf("%s: %0d response credits returned for %0d beats", what,
                         u_ref.rsp_credits_returned, u_ref.rsp_beats));
  end
  link_check_status(status_bit, beat == 0 ? ERR_LINK_TAG : ErrLinkBeat, '0, what);
  regs_clear_errors();
endtask

// A data beat with the tag of the next read arrives before that read is on the request channel,
// so the tag is not outstanding yet. The beat must be dropped with LINK_TAG (LINK_BEAT for a
// nonzero beat index) and line 0, and the read must be answered by the response that follows.
task automatic corner_test_beat_before_read();
  int unsigned busy_counts[3] = '{0, 1, 5};
  longint lead;
  longint target;
  line_addr_t x = fresh_line();
  int unsigned round = 0;

  u_l2.set_fixed_latency(30);
  regs_clear_errors();
  corner_watch_kind = LINK_READ;
  corner_watch_line = x;
  corner_req_edge   = -1;
  target = corner_edge + 3;
  corner_push_at(target, make_req(OP_LOAD, 0, x, '1, SCOPE_DEV));
  corner_wait_for(1'b0, "lone read");
  lead = corner_req_edge - target;
  corner_wait_done("lone read");
  $display("a load on a quiet block sends its read %0d edges after its handshake, with tag %h",
           lead, corner_req_tag);

  foreach (busy_counts[b]) begin
    for (int unsigned offset = 1; offset <= 2; offset++) begin
      corner_early_round(busy_counts[b], offset, 0, lead, round);
      round++;
      corner_early_round(busy_counts[b], offset, $urandom_range(LinkBeats - 1, 1), lead, round);
      round++;
    end
  end
  $display("%0d stray beats sent, %0d missed", u_l2.strays_sent, u_l2.strays_missed);
  if (u_l2.strays_missed != 0) u_ref.fail("a stray beat could not be sent at its edge");
endtask

`TB_TEST("corner_err_same_cycle", corner_test_err_same_cycle())
`TB_TEST("corner_credit_same_cycle", corner_test_credit_same_cycle())
`TB_TEST("corner_err_pairs", corner_test_err_pairs())
`TB_TEST("corner_epoch_forward", corner_test_epoch_forward())
`TB_TEST("corner_beat_on_request", corner_test_beat_on_request())
`TB_TEST("corner_beat_before_read", corner_test_beat_before_read())
