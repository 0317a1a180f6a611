// link fault tests

localparam int unsigned ErrLinkBeat = 12;
localparam int unsigned LinkWaiters = (Waves >= 6) ? 3 : 1;
localparam int unsigned LinkWriteTags = al1_cfg_pkg::WriteTags;
localparam logic [ApbDataW-1:0] LinkBeatBit = 1 << ErrLinkBeat;
localparam logic [ApbDataW-1:0] LinkTagBit = 1 << ERR_LINK_TAG;
localparam logic [ApbDataW-1:0] LinkCreditBit = 1 << ERR_LINK_CREDIT;

typedef enum int unsigned {
  FAULT_CUT_DATA,
  FAULT_CUT_ACK,
  FAULT_CUT_UNKNOWN,
  FAULT_CUT_SAME,
  FAULT_LONE_UNKNOWN,
  FAULT_LONE_KNOWN
} link_fault_e;

// error responses per wave, and the lines whose response lost a beat
int unsigned link_error_rsp[MaxWaves] = '{default: 0};
bit link_rel_flags[MaxWaves][$];
int unsigned link_cuts_seen = 0;
int unsigned link_beyond_seen = 0;
longint link_req_valid_cycles = 0;
longint link_req_taken_cycles = 0;
bit link_background_on = 0;
line_addr_t link_pool[$];
line_addr_t link_cut_lines[$];
bit link_storing = 0;
int unsigned link_inval_fill_cycles = 0;

// A lost beat makes its line's waiting loads fail. The strict load error check of the reference
// model is told about it as if an error fill had arrived.
always @(posedge clk) begin
  if (u_l2.cuts_injected != link_cuts_seen) begin
    link_cuts_seen = u_l2.cuts_injected;
    u_ref.error_fill_at[u_l2.last_cut_line] = u_ref.cycle;
    link_cut_lines.push_back(u_l2.last_cut_line);
  end
  if (u_l2.overcredits_injected != link_beyond_seen) begin
    link_beyond_seen = u_l2.overcredits_injected;
    if (u_ref.read_tag_line.exists(u_l2.last_beyond_tag)) begin
      u_ref.error_fill_at[u_ref.read_tag_line[u_l2.last_beyond_tag]] = u_ref.cycle;
    end
  end
  if (rst_n && rsp_valid && rsp_ready && rsp.error) link_error_rsp[rsp.wave]++;
  if (rst_n && rel_cpl_valid && rel_cpl_ready) begin
    link_rel_flags[rel_cpl.wave].push_back(rel_cpl.error);
  end
  if (rst_n && req_valid) link_req_valid_cycles++;
  if (rst_n && req_valid && req_ready) link_req_taken_cycles++;
`ifndef AL1_GATES
  if (rst_n && u_dut.u_tag_pipe.store_int_valid_i && u_dut.u_tag_pipe.store_int_i.src == SRC_INVAL
      && u_dut.u_tag_pipe.fill_valid_i) begin
    link_inval_fill_cycles++;
  end
`endif
end

task automatic link_wait_waves_done(int unsigned waves, string what);
  longint unsigned start = u_ref.cycle;
  bit busy = 1'b1;
  while (busy && u_ref.cycle - start < 4000) begin
    @(posedge clk);
    busy = 1'b0;
    for (int unsigned w = 0; w < waves; w++) busy |= u_ref.load_q[w].size() != 0;
  end
  if (busy) u_ref.fail($sformatf("%s: loads of the waiting waves never returned", what));
endtask

// status bits, recorded cause and line, and the interrupt level
task automatic link_check_status(logic [ApbDataW-1:0] expected_status, int unsigned cause,
                                 line_addr_t line, string what);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  logic [ApbDataW-1:0] lo;
  logic [ApbDataW-1:0] hi;
  logic [ApbDataW-1:0] ctrl;
  line_addr_t recorded;
  apb_read(ApbErrStatus, status);
  apb_read(ApbErrInfo, info);
  apb_read(ApbErrLineLo, lo);
  apb_read(ApbErrLineHi, hi);
  apb_read(ApbCtrl, ctrl);
  recorded = line_addr_t'({hi[8:0], lo});
  if (status != expected_status || info != ApbDataW'(cause) || recorded != line) begin
    u_ref.fail($sformatf("%s: ERR_STATUS %h ERR_INFO %h line %h, expected %h %0d %h", what, status,
                         info, recorded, expected_status, cause, line));
  end
  if (hi[31:9] != 0) u_ref.fail($sformatf("%s: ERR_LINE_HI %h has reserved bits set", what, hi));
  @(posedge clk);
  if (irq !== (ctrl[0] && status != 0)) begin
    u_ref.fail($sformatf("%s: irq %b with IRQ_EN %b and ERR_STATUS %h", what, irq, ctrl[0], status
               ));
  end
endtask

// Status of one link fault round. Each beat reports one cause, and the cut-off's LINK_BEAT is
// recorded with its line even when the cutting beat reports a cause of its own. A beat of the
// cut tag with a nonzero index reports LINK_BEAT again, with line 0, because the tag is no
// longer outstanding.
task automatic link_check_fault(link_fault_e fault, line_addr_t x, string what);
  case (fault)
    FAULT_CUT_UNKNOWN: link_check_status(LinkBeatBit | LinkTagBit, ErrLinkBeat, x, what);
    FAULT_LONE_UNKNOWN: link_check_status(LinkBeatBit, ErrLinkBeat, '0, what);
    default: link_check_status(LinkBeatBit, ErrLinkBeat, x, what);
  endcase
endtask

// loads, stores and releases from the waves above the waiters, until told to stop
task automatic link_background();
  while (link_background_on) begin
    int unsigned w = $urandom_range(Waves - 1, LinkWaiters);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = link_pool[$urandom_range(link_pool.size()-1, 0)];
    if (u_coal.queued() > 3) begin
      @(posedge clk);
      continue;
    end
    if (kind < 30) void'(send_load(w, fresh_line(), random_mask()));
    else if (kind < 55) void'(send_load(w, line, random_mask()));
    else if (kind < 85) void'(send_store(w, line, random_mask()));
    else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 94) void'(send_acquire(w));
    else wait_cycles($urandom_range(6, 1));
  end
endtask

task automatic link_beat_round(link_fault_e fault, int unsigned round);
  line_addr_t x = fresh_line();
  int unsigned waiters = (fault == FAULT_LONE_UNKNOWN) ? 0 : 1 + round % LinkWaiters;
  bit cut = fault <= FAULT_CUT_SAME;
  int unsigned errors_before[LinkWaiters];
  int unsigned cuts_before = u_l2.cuts_injected;
  int unsigned lone_before = u_l2.lone_beats_injected;
  int unsigned reads_before;
  longint unsigned start;
  longint unsigned last;
  link_tag_t tag;
  string what = $sformatf("round %0d fault %s", round, fault.name());

  apb_write(ApbCtrl, 32'(round % 2));
  regs_clear_errors();
  foreach (errors_before[w]) errors_before[w] = link_error_rsp[w];

  // the four cut faults are numbered as the L2 model's cut modes
  if (cut) u_l2.cut_response(x, int'(fault), $urandom_range(LinkBeats - 1, 1));
  if (fault == FAULT_LONE_UNKNOWN) u_l2.send_lone_beat(1'b0, '0, $urandom_range(MaxLinkBeats - 1, 1));
  for (int unsigned w = 0; w < waiters; w++) begin
    last = send_load(w, x, w == 0 ? '1 : lane_bytes(lane_mask_t'($urandom()) | 1));
  end
  if (fault == FAULT_LONE_KNOWN) begin
    start = u_ref.cycle;
    while (!u_l2.outstanding_read(x, tag) && u_ref.cycle - start < 2000) @(posedge clk);
    u_l2.send_lone_beat(1'b1, x, $urandom_range(MaxLinkBeats - 1, 1));
  end

  // the fault goes out, then every waiter returns
  start = u_ref.cycle;
  while ((cut ? u_l2.cuts_injected == cuts_before : u_l2.lone_beats_injected == lone_before) &&
         u_ref.cycle - start < 3000) begin
    @(posedge clk);
  end
  if (cut ? u_l2.cuts_injected == cuts_before : u_l2.lone_beats_injected == lone_before) begin
    u_ref.fail($sformatf("%s: the L2 model never sent the faulty beat", what));
    return;
  end
  if (waiters != 0) wait_accepted(last);
  link_wait_waves_done(waiters, what);
  for (int unsigned w = 0; w < waiters; w++) begin
    int unsigned got = link_error_rsp[w] - errors_before[w];
    if (got != (cut ? 1 : 0)) begin
      u_ref.fail($sformatf("%s: wave %0d waiting on line %h got %0d error responses, expected %0d",
                           what, w, x, got, cut ? 1 : 0));
    end
  end

  // status, cause and line
  wait_cycles(8);
  link_check_fault(fault, x, what);
  regs_clear_errors();

  // A cut line was installed nowhere, so the next load reads L2 again. Each load is waited for
  // until accepted, because the reference model queues it only then.
  if (waiters == 0) return;
  reads_before = regs_reads_to(x);
  last = send_load(0, x);
  if (waiters > 1) last = send_load(1, x, lane_bytes(32'h8000_0001));
  wait_accepted(last);
  link_wait_waves_done(waiters, what);
  if (cut && regs_reads_to(x) == reads_before) begin
    u_ref.fail($sformatf("%s: the load after the cut response of %h did not read L2", what, x));
  end
  for (int unsigned w = 0; w < waiters; w++) begin
    if (link_error_rsp[w] != errors_before[w] + (cut ? 1 : 0)) begin
      u_ref.fail($sformatf("%s: a later load of %h from wave %0d returned an error", what, x, w));
    end
  end
endtask

// data responses cut by a beat that does not continue them, and lone beats, under traffic
task automatic link_test_beat_break();
  int unsigned rounds = 24;
  for (int unsigned i = 0; i < 8; i++) link_pool.push_back(line_at(24 + i % 4, i));
  u_l2.set_random_latency(30, 70);
  u_l2.set_credit_delay(0, 2);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  link_background_on = 1;
  fork
    link_background();
  join_none
  for (int unsigned round = 0; round < rounds; round++) begin
    link_beat_round(link_fault_e'(round % 6), round);
  end
  link_background_on = 0;
  regs_settle();
  apb_write(ApbCtrl, 0);
  $display("%0d cut responses, %0d lone beats, %0d load responses with error", u_l2.cuts_injected,
           u_l2.lone_beats_injected, u_ref.error_responses);
  if (u_l2.cuts_injected != rounds / 6 * 4 || u_l2.lone_beats_injected != rounds / 6 * 2) begin
    u_ref.fail("not every fault was injected");
  end
  if (u_l2.rsp_credits_held() != RspCredits) begin
    u_ref.fail($sformatf("the L2 holds %0d response credits at the end, granted %0d",
                         u_l2.rsp_credits_held(), RspCredits));
  end

  // traffic goes on without faults
  for (int unsigned n = 0; n < 300; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (n % 3 == 0) void'(send_store(w, link_pool[n%link_pool.size()], random_mask()));
    else void'(send_load(w, n % 2 ? fresh_line() : link_pool[n%link_pool.size()]));
  end
  regs_settle();
  apb_expect(ApbErrStatus, 0, " after the faults");
  u_ref.strict_load_errors = 0;
endtask

// partial stores to two resident lines, until told to stop
task automatic link_store_stream(line_addr_t first, line_addr_t second);
  for (int unsigned n = 0; link_storing; n++) begin
    if (u_coal.queued() > 3) begin
      @(posedge clk);
      continue;
    end
    void'(send_store(n % Waves, n % 2 == 1 ? second : first,
                     lane_bytes(lane_mask_t'($urandom()) | 1)));
  end
endtask

// One load waits on each line of a burst of misses. Their responses are held until all are
// ready, and then each of the first ones is cut off after one beat by beat 0 of the next, in
// consecutive cycles. Stores to resident lines keep stage A busy meanwhile, so the fills of the
// cut lines are still waiting when the next cuts arrive and a later response starts.
task automatic link_test_beat_break_double();
  int unsigned chain = 2 * RspLines + 4;
  int unsigned misses = chain + 2;
  line_addr_t warm[$];
  line_addr_t lines[$];
  int unsigned reads_before[$];
  int unsigned errors_before;
  int unsigned cuts_before;
  longint unsigned start;
  longint unsigned last;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  logic [ApbDataW-1:0] lo;
  logic [ApbDataW-1:0] hi;
  line_addr_t recorded;
  bit cut_seen;
  string what;

  for (int unsigned i = 0; i < 2; i++) warm.push_back(line_at(28 + i, 1));
  u_l2.set_fixed_latency(10);
  foreach (warm[i]) void'(send_load(0, warm[i]));
  wait_quiet();
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;

  for (int unsigned round = 0; round < 3; round++) begin
    what = $sformatf("round %0d", round);
    regs_clear_errors();
    lines.delete();
    link_cut_lines.delete();
    errors_before = u_ref.error_responses;
    cuts_before = u_l2.cuts_injected;

    // misses held at the L2 until every response is ready
    u_l2.set_fixed_latency(20 + 10 * round);
    u_l2.pause_responses(1'b1);
    for (int unsigned i = 0; i < misses; i++) begin
      lines.push_back(fresh_line());
      last = send_load(i % Waves, lines[i]);
    end
    wait_accepted(last);
    start = u_ref.cycle;
    while (u_l2.ready_read_responses() < misses && u_ref.cycle - start < 2000) @(posedge clk);
    if (u_l2.ready_read_responses() < misses) begin
      u_ref.fail($sformatf("%s: only %0d of %0d read responses ready at the L2", what,
                           u_l2.ready_read_responses(), misses));
    end

    // the chain of cuts under a stream of stores
    link_storing = 1'b1;
    fork
      link_store_stream(warm[0], warm[1]);
    join_none
    wait_cycles(4);
    u_l2.cut_chain(chain);
    u_l2.pause_responses(1'b0);
    start = u_ref.cycle;
    while (u_l2.chain_pending() && u_ref.cycle - start < 2000) @(posedge clk);
    link_storing = 1'b0;
    if (u_l2.chain_pending()) begin
      u_ref.fail($sformatf("%s: the L2 model did not finish the cuts", what));
    end
    link_wait_waves_done(Waves, what);

    // one error for each cut line, and nothing else
    if (u_l2.cuts_injected - cuts_before != chain) begin
      u_ref.fail($sformatf("%s: %0d cuts, expected %0d", what, u_l2.cuts_injected - cuts_before,
                           chain));
    end
    if (u_ref.error_responses - errors_before != chain) begin
      u_ref.fail($sformatf("%s: %0d load responses with error for %0d cut lines", what,
                           u_ref.error_responses - errors_before, chain));
    end
    regs_settle();
    apb_read(ApbErrStatus, status);
    apb_read(ApbErrInfo, info);
    apb_read(ApbErrLineLo, lo);
    apb_read(ApbErrLineHi, hi);
    recorded = line_addr_t'({hi[8:0], lo});
    cut_seen = 1'b0;
    foreach (link_cut_lines[i]) if (link_cut_lines[i] == recorded) cut_seen = 1'b1;
    if (status != LinkBeatBit || info != ErrLinkBeat || !cut_seen) begin
      u_ref.fail($sformatf("%s: ERR_STATUS %h ERR_INFO %h line %h, expected a cut line", what,
                           status, info, recorded));
    end
    regs_clear_errors();
    if (u_l2.rsp_credits_held() != RspCredits) begin
      u_ref.fail($sformatf("%s: the L2 holds %0d response credits, granted %0d", what,
                           u_l2.rsp_credits_held(), RspCredits));
    end

    // every cut line reads the L2 again, without an error
    errors_before = u_ref.error_responses;
    reads_before.delete();
    foreach (link_cut_lines[i]) reads_before.push_back(regs_reads_to(link_cut_lines[i]));
    foreach (link_cut_lines[i]) last = send_load(i % Waves, link_cut_lines[i]);
    wait_accepted(last);
    link_wait_waves_done(Waves, what);
    foreach (link_cut_lines[i]) begin
      if (regs_reads_to(link_cut_lines[i]) == reads_before[i]) begin
        u_ref.fail($sformatf("%s: the load after the cut response of %h did not read L2", what,
                             link_cut_lines[i]));
      end
    end
    if (u_ref.error_responses != errors_before) begin
      u_ref.fail($sformatf("%s: a later load returned an error", what));
    end
    wait_quiet();
  end
  u_ref.strict_load_errors = 0;
endtask

// A store to a resident line fails while the fills of earlier misses arrive, and loads of the
// line follow in every cycle from before the failed write is sent until well after its
// acknowledgement. The reference model holds every load accepted five or more cycles after the
// acknowledgement to the L2's data.
task automatic link_ack_near();
  int unsigned near_before = u_ref.dead_near_loads;
  int unsigned misses = Large ? 8 : 6;
  u_l2.set_fixed_latency(40);
  for (int unsigned round = 0; round < 32; round++) begin
    int unsigned w = round % Waves;
    int unsigned reader = (round + 1) % Waves;
    int unsigned acks = u_l2.ack_errors_injected;
    line_addr_t x = fresh_line();
    longint unsigned start;
    void'(send_load(reader, x));
    wait_quiet();

    // reads ahead of the write, so their fills arrive with its acknowledgement
    for (int unsigned i = 0; i < misses; i++) void'(send_load((reader + i) % Waves, fresh_line()));
    void'(send_store(w, x, random_mask()));
    void'(send_release(w));
    start = u_ref.cycle;
    while (u_l2.ack_errors_injected == acks && u_ref.cycle - start < 1000) begin
      if (u_coal.queued() < 4) void'(send_load(reader, x, random_mask()));
      @(posedge clk);
    end
    if (u_l2.ack_errors_injected == acks) begin
      u_ref.fail($sformatf("round %0d: the write was never acknowledged with an error", round));
    end
    repeat (60) begin
      if (u_coal.queued() < 4) begin
        int unsigned other = $urandom_range(Waves - 1, 0);
        if ($urandom_range(3, 0) == 0) void'(send_load(other, fresh_line()));
        else void'(send_load(reader, x, random_mask()));
      end
      @(posedge clk);
    end
    wait_quiet();
  end
  $display("%0d loads accepted 5 to 15 cycles after an error acknowledgement of their line",
           u_ref.dead_near_loads - near_before);
  $display("%0d cycles with an invalidate and a fill offered at stage A", link_inval_fill_cycles);
  if (u_ref.dead_near_loads == near_before) begin
    u_ref.fail("no load was accepted 5 to 15 cycles after an error acknowledgement of its line");
  end
endtask

// Every write is acknowledged with an error while the front side offers a request in every
// cycle, most of them stores to many lines, so invalidates compete with fills and stores at A.
task automatic link_test_ack_storm();
  line_addr_t pool[$];
  int unsigned requests = Large ? 9000 : 6000;
  int unsigned acks_before;
  int unsigned writes_before;
  int unsigned storm_acks;
  longint valid_before;
  longint taken_before;
  real offered;
  for (int unsigned i = 0; i < 4 * Sets; i++) pool.push_back(line_at(i % Sets, 30 + i / Sets));
  u_l2.set_random_latency(30, 90);
  u_l2.set_credit_delay(0, 2);
  for (int unsigned i = 0; i < pool.size(); i += 2) void'(send_load(i % Waves, pool[i]));
  wait_quiet();

  u_l2.set_ack_error_rate(1000);
  acks_before  = u_l2.ack_errors_injected;
  valid_before = link_req_valid_cycles;
  taken_before = link_req_taken_cycles;
  for (int unsigned n = 0; n < requests; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 6) @(posedge clk);
    if (kind < 55) void'(send_store(w, line, random_mask()));
    else if (kind < 80) void'(send_load(w, line, random_mask()));
    else if (kind < 85) void'(send_load(w, fresh_line()));
    else if (kind < 96) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else void'(send_acquire(w));
  end
  wait_quiet();
  storm_acks = u_l2.ack_errors_injected - acks_before;
  offered = real'(link_req_valid_cycles - valid_before);
  $display("%0d acknowledgements with error, front side valid in %0d cycles, taken in %0d",
           storm_acks, link_req_valid_cycles - valid_before, link_req_taken_cycles - taken_before);
  if (storm_acks <= 4 * LinkWriteTags) begin
    u_ref.fail($sformatf("only %0d acknowledgements with error for %0d write tags", storm_acks,
                         LinkWriteTags));
  end
  link_ack_near();
  if (link_inval_fill_cycles == 0) u_ref.fail("no invalidate met a fill at stage A");
  u_l2.set_ack_error_rate(0);
  u_l2.set_random_latency(30, 90);

  // later loads of every line read what L2 holds
  wait_cycles(40);
  foreach (pool[i]) void'(send_load(i % Waves, pool[i]));
  wait_quiet();

  // each wave takes its owed error, then writes flow again without one
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
  wait_quiet();
  writes_before = u_l2.writes_performed;
  for (int unsigned w = 0; w < Waves; w++) begin
    void'(send_store(w, pool[w%pool.size()], lane_bytes(32'h0000_0001 << (w % 32))));
    void'(send_release(w, w % 3 == 0 ? SCOPE_SYS : SCOPE_DEV));
  end
  wait_quiet();
  if (u_l2.writes_performed == writes_before) u_ref.fail("no write was performed after the storm");
  regs_clear_errors();
endtask

// A write of the wave's newer phase fails while an older release still waits for its own
// write. The older release is the first to complete after the failure, so it reports it, and the
// releases behind it, deferred or new, report nothing.
task automatic link_test_release_error();
  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned w = round % Waves;
    int unsigned other = (round + 1) % Waves;
    int unsigned releases = round % 2 ? 3 : 2;
    line_addr_t x = fresh_line();
    line_addr_t y = fresh_line();
    int unsigned taken = u_l2.requests_taken;
    int unsigned acks = u_l2.ack_errors_injected;
    longint unsigned start;
    string what = $sformatf("round %0d wave %0d", round, w);
    link_rel_flags[w].delete();

    // the older write stays unacknowledged for a long time
    u_l2.set_random_latency(150, 150);
    void'(send_store(w, x, lane_bytes(32'h0000_000f)));
    void'(send_release(w));
    start = u_ref.cycle;
    while (u_l2.requests_taken == taken && u_ref.cycle - start < 500) @(posedge clk);

    // a write of the new phase fails at once, and another wave's load sends it
    u_l2.set_random_latency(4, 4);
    u_l2.set_ack_error_rate(1000);
    void'(send_store(w, y, lane_bytes(32'h0000_00f0)));
    void'(send_load(other, y));
    start = u_ref.cycle;
    while (u_l2.ack_errors_injected == acks && u_ref.cycle - start < 500) @(posedge clk);
    u_l2.set_ack_error_rate(0);
    if (u_l2.ack_errors_injected != acks + 1) begin
      u_ref.fail($sformatf("%s: %0d acknowledgement errors, expected 1", what,
                           u_l2.ack_errors_injected - acks));
    end
    if (link_rel_flags[w].size() != 0) u_ref.fail({what, ": the first release completed early"});
    if (releases == 3) void'(send_release(w));
    wait_quiet();
    void'(send_release(w));
    wait_quiet();

    if (link_rel_flags[w].size() != releases) begin
      u_ref.fail($sformatf("%s: %0d release completions, expected %0d", what,
                           link_rel_flags[w].size(), releases));
    end else begin
      foreach (link_rel_flags[w][i]) begin
        if (link_rel_flags[w][i] != (i == 0)) begin
          u_ref.fail($sformatf("%s: release %0d completed with error %0d", what, i,
                               link_rel_flags[w][i]));
        end
      end
    end
    regs_clear_errors();
  end
endtask

// beyond the credits: status and cause, and the credits the L2 ends with
task automatic link_check_beyond(int unsigned errors_before);
  regs_settle();
  if (u_ref.error_responses == errors_before) begin
    u_ref.fail("no load completed with error after a beat beyond the credits");
  end
  link_check_status(LinkCreditBit, ERR_LINK_CREDIT, '0, "beat beyond the credits");
  regs_clear_errors();
  if (u_l2.rsp_credits_held() > RspCredits) begin
    u_ref.fail($sformatf("the L2 holds %0d response credits, granted %0d", u_l2.rsp_credits_held(),
                         RspCredits));
  end
endtask

// System messages on the link and their acknowledgements with the error flag at the L1, by
// kind (0 acquire, 1 release), and the release completions with the error flag.
link_kind_e link_sys_kind[link_tag_t];
int unsigned link_sys_error_acks[2] = '{default: 0};
int unsigned link_rel_errors = 0;

always @(posedge clk) begin
  if (rst_n && link_req_valid && link_req.kind inside {LINK_SYS_ACQ, LINK_SYS_REL}) begin
    link_sys_kind[link_req.tag] = link_req.kind;
  end
  if (rst_n && link_rsp_valid && link_rsp.kind == LINK_RSP_ACK &&
      link_sys_kind.exists(link_rsp.tag)) begin
    if (link_rsp.error) link_sys_error_acks[link_sys_kind[link_rsp.tag] == LINK_SYS_REL]++;
    link_sys_kind.delete(link_rsp.tag);
  end
  if (rst_n && rel_cpl_valid && rel_cpl_ready && rel_cpl.error) link_rel_errors++;
end

function automatic int unsigned link_sys_msgs(bit is_release);
  return is_release ? u_ref.sys_rel_msgs : u_ref.sys_acq_msgs;
endfunction

function automatic int unsigned link_sys_injected(bit is_release);
  return is_release ? u_l2.sys_rel_errors_injected : u_l2.sys_acq_errors_injected;
endfunction

task automatic link_expect_flags(int unsigned wave, bit expected[$], string what);
  string seen = "";
  string wanted = "";
  bit same;
  foreach (link_rel_flags[wave][i]) seen = {seen, $sformatf(" %0d", link_rel_flags[wave][i])};
  foreach (expected[i]) wanted = {wanted, $sformatf(" %0d", expected[i])};
  same = link_rel_flags[wave].size() == expected.size();
  foreach (expected[i]) if (same && link_rel_flags[wave][i] != expected[i]) same = 1'b0;
  if (!same) begin
    u_ref.fail($sformatf("%s: release completions of wave %0d carried error flags%s, expected%s",
                         what, wave, seen, wanted));
  end
endtask

// One system acquire or release of wave w whose message the L2 acknowledges with the error flag,
// among other traffic of its own variant. Only the system release completes with the flag, on
// the release lane, and ERR_STATUS gains LINK_ACK with line 0, or keeps the record of an error
// that came first.
task automatic link_sys_ack_round(int unsigned round);
  int unsigned w = (3 * round) % Waves;
  int unsigned other = (w + 1) % Waves;
  int unsigned third = (w + 2) % Waves;
  bit is_release = round[0];
  int unsigned variant = (round / 2) % 4;
  bit prior = round % 8 >= 6;
  bit irq_on = ((round / 2) % 2 == 0) ^ (round >= 8);
  link_kind_e kind = is_release ? LINK_SYS_REL : LINK_SYS_ACQ;
  int unsigned failing = (!is_release && variant == 3) ? 2 : 1;
  line_addr_t x = fresh_line();
  line_addr_t y = fresh_line();
  line_addr_t bad = fresh_line();
  int unsigned msgs;
  int unsigned injected = link_sys_injected(is_release);
  int unsigned acks = link_sys_error_acks[is_release];
  logic [ApbDataW-1:0] earlier = prior ? ApbDataW'(1) << ERR_BAD_SCOPE : '0;
  logic [ApbDataW-1:0] status;
  bit flags_w[$];
  bit flags_other[$];
  longint unsigned start;
  string what = $sformatf("round %0d, %s variant %0d of wave %0d", round, kind.name(), variant, w);

  apb_write(ApbCtrl, 32'(irq_on));
  regs_clear_errors();
  if (prior) begin
    void'(issue(regs_bad(OP_STORE, third, bad, 1)));
    regs_settle();
    link_check_status(earlier, ERR_BAD_SCOPE, bad, {what, ", earlier error"});
  end
  link_rel_flags[w].delete();
  link_rel_flags[other].delete();
  msgs = link_sys_msgs(is_release);

  // the failing message and the traffic around it
  u_l2.set_sys_ack_error(8'(1) << kind, 1000);
  if (is_release) begin
    case (variant)
      0: begin
        void'(send_release(w, SCOPE_SYS));
        flags_w.push_back(1);
      end
      1: begin
        void'(send_store(w, x, random_mask()));
        void'(send_store(other, y, random_mask()));
        void'(send_release(w, SCOPE_SYS));
        void'(send_release(other, SCOPE_DEV));
        void'(send_release(w, SCOPE_DEV));
        flags_w = '{1, 0};
        flags_other.push_back(0);
      end
      2: begin
        void'(send_store(w, x, random_mask()));
        void'(send_release(w, SCOPE_SYS));
        void'(send_load(other, x));
        flags_w.push_back(1);
      end
      default: begin
        void'(send_release(w, SCOPE_SYS));
        void'(send_acquire(w, SCOPE_SYS));
        void'(send_load(w, x));
        flags_w.push_back(1);
      end
    endcase
  end else begin
    case (variant)
      0: begin
        void'(send_acquire(w, SCOPE_SYS));
        void'(send_load(w, x));
      end
      1: begin
        void'(send_store(other, y, random_mask()));
        void'(send_acquire(w, SCOPE_SYS));
        void'(send_release(other, SCOPE_DEV));
        void'(send_acquire(other, SCOPE_DEV));
        void'(send_load(other, x));
        flags_other.push_back(0);
      end
      2: begin
        void'(send_store(w, x, random_mask()));
        void'(send_acquire(w, SCOPE_SYS));
        void'(send_release(w, SCOPE_SYS));
        void'(send_load(w, y));
        flags_w.push_back(0);
      end
      default: begin
        void'(send_acquire(w, SCOPE_SYS));
        void'(send_acquire(other, SCOPE_SYS));
        void'(send_load(other, x));
      end
    endcase
  end

  // Disarm once the failing messages are on the link. The acknowledgement comes at least 30
  // cycles later, so the status read here must not hold LINK_ACK yet.
  start = u_ref.cycle;
  while (link_sys_msgs(is_release) < msgs + failing && u_ref.cycle - start < 2000) begin
    @(posedge clk);
    #0.1;
  end
  u_l2.set_sys_ack_error('0, 0);
  if (link_sys_msgs(is_release) != msgs + failing) begin
    u_ref.fail($sformatf("%s: %0d %s messages, expected %0d", what,
                         link_sys_msgs(is_release) - msgs, kind.name(), failing));
    return;
  end
  if (irq !== (irq_on && prior)) begin
    u_ref.fail($sformatf("%s: irq %b before the acknowledgement", what, irq));
  end
  apb_read(ApbErrStatus, status);
  if (status != earlier) begin
    u_ref.fail($sformatf("%s: ERR_STATUS %h before the acknowledgement, expected %h", what, status,
                         earlier));
  end

  // a system release of the other wave sent after the failing one is acknowledged without error
  if (is_release && variant == 2) begin
    void'(send_store(other, y, random_mask()));
    void'(send_release(other, SCOPE_SYS));
    flags_other.push_back(0);
  end
  start = u_ref.cycle;
  while (link_sys_error_acks[is_release] < acks + failing && u_ref.cycle - start < 2000) begin
    @(posedge clk);
  end
  if (link_sys_error_acks[is_release] != acks + failing) begin
    u_ref.fail($sformatf("%s: %0d acknowledgements with the error flag reached the L1, expected %0d",
                         what, link_sys_error_acks[is_release] - acks, failing));
  end

  // later requests of the wave are not affected
  void'(send_store(w, x, random_mask()));
  void'(send_release(w, SCOPE_SYS));
  void'(send_acquire(w, SCOPE_SYS));
  void'(send_load(w, x));
  void'(send_load(other, x));
  void'(send_release(w, SCOPE_DEV));
  flags_w.push_back(0);
  flags_w.push_back(0);
  regs_settle();

  if (link_sys_injected(is_release) != injected + failing) begin
    u_ref.fail($sformatf("%s: the L2 model failed %0d messages, expected %0d", what,
                         link_sys_injected(is_release) - injected, failing));
  end
  $display("%s: %0d failed, release flags of wave %0d and %0d checked", what, failing, w, other);
  link_expect_flags(w, flags_w, what);
  link_expect_flags(other, flags_other, what);
  link_check_status(earlier | (ApbDataW'(1) << ERR_LINK_ACK), prior ? ERR_BAD_SCOPE : ERR_LINK_ACK,
                    prior ? bad : '0, what);
  regs_clear_errors();
endtask

task automatic link_test_sys_ack_error();
  line_addr_t pool[$];
  logic [ApbDataW-1:0] acquires;
  logic [ApbDataW-1:0] releases;
  int unsigned acq_acks;
  int unsigned rel_acks;
  int unsigned rel_errors;
  int unsigned sys_pushed;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(40 + i % 3, i));
  u_l2.set_random_latency(30, 60);
  foreach (pool[i]) void'(send_load(i % Waves, pool[i]));
  wait_quiet();
  for (int unsigned round = 0; round < 16; round++) link_sys_ack_round(round);

  // Random traffic in which a quarter of the system messages fail. A system release is sent
  // only while no other waits for its message, so that the owner of each message is known.
  apb_write(ApbCtrl, 32'h1);
  u_l2.set_random_latency(4, 60);
  u_l2.set_credit_delay(0, 3);
  u_coal.set_backpressure(50, 100, 100, 100);
  acq_acks = link_sys_error_acks[0];
  rel_acks = link_sys_error_acks[1];
  rel_errors = link_rel_errors;
  sys_pushed = u_ref.sys_rel_msgs;
  u_l2.set_sys_ack_error((8'(1) << LINK_SYS_ACQ) | (8'(1) << LINK_SYS_REL), 250);
  for (int unsigned n = 0; n < 1500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t line = pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 35) begin
      void'(send_load(w, line, random_mask(), kind < 3 ? SCOPE_SYS : SCOPE_DEV));
    end else if (kind < 58) begin
      void'(send_store(w, line, random_mask()));
    end else if (kind < 74) begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 94) begin
      if (kind >= 84 && sys_pushed == u_ref.sys_rel_msgs) begin
        void'(send_release(w, SCOPE_SYS));
        sys_pushed++;
      end else begin
        void'(send_release(w, scope_e'($urandom_range(1, 0))));
      end
    end else if (kind < 97) begin
      remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    end else begin
      wait_cycles($urandom_range(8, 1));
    end
  end
  wait_quiet();
  u_l2.set_sys_ack_error('0, 0);
  u_coal.set_backpressure(0, 0, 0, 0);
  regs_settle();
  acq_acks = link_sys_error_acks[0] - acq_acks;
  rel_acks = link_sys_error_acks[1] - rel_acks;
  rel_errors = link_rel_errors - rel_errors;
  $display("random traffic: %0d SYS_ACQ and %0d SYS_REL acknowledged with the error flag, %0d release completions with it",
           acq_acks, rel_acks, rel_errors);
  if (acq_acks == 0 || rel_acks == 0) begin
    u_ref.fail("random traffic failed no system acquire or no system release");
  end
  if (rel_errors != rel_acks) begin
    u_ref.fail($sformatf("%0d release completions with the error flag for %0d failed SYS_REL messages",
                         rel_errors, rel_acks));
  end
  link_check_status(ApbDataW'(1) << ERR_LINK_ACK, ERR_LINK_ACK, '0, "random traffic");
  regs_clear_errors();
  apb_write(ApbCtrl, 0);

  // the model saw every failed message, and the lanes counted every completion
  if (u_ref.sys_acq_errors != link_sys_error_acks[0] ||
      u_ref.sys_rel_errors != link_sys_error_acks[1]) begin
    u_ref.fail($sformatf("the reference model saw %0d and %0d failed system messages, the ports %0d and %0d",
                         u_ref.sys_acq_errors, u_ref.sys_rel_errors, link_sys_error_acks[0],
                         link_sys_error_acks[1]));
  end
  apb_read(ApbCntAcquire, acquires);
  apb_read(ApbCntRelease, releases);
  if (acquires != u_ref.acq_completed || releases != u_ref.rel_completed) begin
    u_ref.fail($sformatf("CNT_ACQUIRE %0d and CNT_RELEASE %0d, model %0d and %0d", acquires,
                         releases, u_ref.acq_completed, u_ref.rel_completed));
  end
endtask

`TB_TEST("link_beat_break", link_test_beat_break())
`TB_TEST("link_beat_break_double", link_test_beat_break_double())
`TB_TEST("link_ack_storm", link_test_ack_storm())
`TB_TEST("link_release_error", link_test_release_error())
`TB_TEST("sys_ack_error", link_test_sys_ack_error())
