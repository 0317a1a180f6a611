// corner tests: errors of the pipeline and the link in one cycle, credits spent and returned in
// one cycle

localparam logic [ApbDataW-1:0] CornerScopeBit = 1 << ERR_BAD_SCOPE;

// edges counted out of reset, and what the ports did at each
longint corner_edge = 0;
longint corner_accept_edge[line_addr_t];
longint corner_req_edge = -1;
longint corner_beat_edge = -1;
longint corner_irq_first = -1;
logic [2:0] corner_watch_kind = LINK_READ;
line_addr_t corner_watch_line = '0;
bit corner_rel_flags[MaxWaves][$];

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

`TB_TEST("corner_err_same_cycle", corner_test_err_same_cycle())
`TB_TEST("corner_credit_same_cycle", corner_test_credit_same_cycle())
