// returning atomics whose response completes with the error flag

localparam logic [ApbDataW-1:0] AmoerrDataBit = 1 << ERR_LINK_DATA;

// data beats with the error flag, and beats 0 of a tag the L2 model holds for nobody
int unsigned amoerr_error_beats = 0;
int unsigned amoerr_unknown_zero_beats = 0;

always @(posedge clk) begin
  if (rst_n && link_rsp_valid && !u_l2.beyond_driven) begin
    if (link_rsp.kind == LINK_RSP_DATA && link_rsp.error) amoerr_error_beats++;
    if (u_l2.unknown_driven && link_rsp.beat == 0) amoerr_unknown_zero_beats++;
  end
end

// a legal returning atomic; empty masks only at device scope, where the atomic surely goes to L2
function automatic req_t amoerr_atomic(int unsigned wave, line_addr_t line, int unsigned round,
                                       bit empty, scope_e scope);
  bit wide = round[0];
  byte_mask_t mask = empty ? '0 : atomic_mask(wide, sparse_lanes());
  return atomic_req(wave, line, mask, amo_e'(round % 8), wide, 1'b1, empty ? SCOPE_DEV : scope,
                    atomic_operands(wide));
endfunction

// completions of the wave since its flags were cleared: the first with error, the rest without
task automatic amoerr_check_releases(int unsigned wave, int unsigned count, string what);
  if (link_rel_flags[wave].size() != count) begin
    u_ref.fail($sformatf("%s: %0d release completions of wave %0d, expected %0d", what,
                         link_rel_flags[wave].size(), wave, count));
    return;
  end
  foreach (link_rel_flags[wave][i]) begin
    if (link_rel_flags[wave][i] != (i == 0)) begin
      u_ref.fail($sformatf("%s: release %0d of wave %0d completed with error %0d", what, i, wave,
                           link_rel_flags[wave][i]));
    end
  end
endtask

task automatic amoerr_wait_release(int unsigned wave, int unsigned count, string what);
  longint unsigned start = u_ref.cycle;
  while (link_rel_flags[wave].size() < count && u_ref.cycle - start < 4000) @(posedge clk);
  if (link_rel_flags[wave].size() < count) begin
    u_ref.fail($sformatf("%s: the release of wave %0d never completed", what, wave));
  end
endtask

// The L2 model holds the error response after its beat 0. Every data beat with the error flag
// reports LINK_DATA, so the status is read and cleared there, and only a flag on a later beat sets
// it again.
task automatic amoerr_hold_first_beat(int unsigned from, string what, output int unsigned held);
  longint unsigned start = u_ref.cycle;
  while (!u_l2.responses_paused() && u_ref.cycle - start < 2000) @(posedge clk);
  held = 0;
  if (!u_l2.responses_paused()) begin
    u_ref.fail($sformatf("%s: the error response was never held after its beat 0", what));
    return;
  end
  wait_cycles(16);
  held = amoerr_error_beats - from;
  regs_expect_error(held != 0 ? AmoerrDataBit : '0, held != 0 ? int'(ERR_LINK_DATA) : -1, '0,
                    {what, ": beat 0 held"});
  regs_clear_errors();
  u_l2.pause_responses(1'b0);
endtask

// Returning atomics of every scope, width and opcode, some with an empty mask, answered with the
// error flag on every beat, on the first, on the last or on one drawn at random. A load and two
// releases of the same wave follow each one. The line is then read and updated by another wave.
task automatic amoerr_test_data();
  u_l2.set_fixed_latency(20);
  u_l2.set_error_kinds(8'(1 << LINK_ATOMIC));
  for (int unsigned round = 0; round < 32; round++) begin
    int unsigned w = round % Waves;
    int unsigned other = (round + 1) % Waves;
    line_addr_t x = fresh_line();
    scope_e scope = scope_e'(round % 3);
    bit empty = round % 8 == 7;
    int beat;
    int unsigned errors_before = link_error_rsp[w];
    int unsigned injected_before = u_l2.atomic_errors_injected;
    int unsigned beats_before = amoerr_error_beats;
    int unsigned held;
    int unsigned later;
    string what = $sformatf("round %0d", round);

    case (round / 3 % 4)
      0: beat = -1;
      1: beat = 0;
      2: beat = int'(LinkBeats) - 1;
      default: beat = -2;
    endcase
    apb_write(ApbCtrl, 32'(round % 2));
    link_rel_flags[w].delete();

    // a resident copy first, which a device or system atomic invalidates
    if (round % 4 == 1 && scope != SCOPE_WG) begin
      void'(send_load(other, x));
      wait_quiet();
    end

    u_l2.set_atomic_error_beat(beat);
    u_l2.set_read_error_rate(1000);
    u_l2.pause_after_error_beat();
    void'(issue(amoerr_atomic(w, x, round, empty, scope)));
    void'(send_load(w, x, lane_bytes(sparse_lanes())));
    void'(send_release(w));
    void'(send_release(w, round % 5 == 0 ? SCOPE_SYS : SCOPE_DEV));
    amoerr_hold_first_beat(beats_before, what, held);
    wait_quiet();
    u_l2.set_read_error_rate(0);

    if (u_l2.atomic_errors_injected - injected_before != 1) begin
      u_ref.fail($sformatf("%s: %0d atomic errors injected, expected 1", what,
                           u_l2.atomic_errors_injected - injected_before));
    end
    if (link_error_rsp[w] - errors_before != 1) begin
      u_ref.fail($sformatf("%s: wave %0d got %0d responses with error, expected 1", what, w,
                           link_error_rsp[w] - errors_before));
    end
    amoerr_check_releases(w, 2, what);
    later = amoerr_error_beats - beats_before - held;
    if (held + later == 0) u_ref.fail($sformatf("%s: no beat carried the error flag", what));
    regs_expect_error(later != 0 ? AmoerrDataBit : '0, later != 0 ? int'(ERR_LINK_DATA) : -1, '0,
                      {what, ": beats after beat 0"});
    regs_clear_errors();

    // the failed atomic is in no later value
    void'(send_atomic(other, x, atomic_mask(round[0], sparse_lanes()), AMO_ADD, round[0], 1'b1,
                      SCOPE_DEV, atomic_operands(round[0])));
    void'(send_load(w, x));
    wait_quiet();
    if (link_error_rsp[w] != errors_before + 1) begin
      u_ref.fail($sformatf("%s: a later load of wave %0d returned an error", what, w));
    end
  end
  u_l2.set_atomic_error_beat(-1);
  u_l2.set_error_kinds('1);
  apb_write(ApbCtrl, 0);
  drain_all();
endtask

// Returning atomic responses cut off after the L2 performed the atomic, by every cut mode and
// after every beat that can be cut. For the modes that switch to another response, another wave
// sends a read or a write just after the atomic. The latency is fixed, so that its response
// becomes ready only after the atomic's response has started.
task automatic amoerr_test_cut();
  u_l2.set_fixed_latency(30);
  for (int unsigned round = 0; round < 32; round++) begin
    int unsigned w = round % Waves;
    int unsigned other = (round + 1) % Waves;
    line_addr_t x = fresh_line();
    int unsigned mode = round % 4;
    int unsigned after = 1 + round / 4 % (LinkBeats - 1);
    scope_e scope = scope_e'(round / 2 % 3);
    bit empty = round % 8 == 6;
    int unsigned errors_before = link_error_rsp[w];
    int unsigned other_before = link_error_rsp[other];
    int unsigned cuts_before = u_l2.atomic_cuts_injected;
    longint unsigned start;
    string what = $sformatf("round %0d mode %0d after %0d", round, mode, after);

    apb_write(ApbCtrl, 32'(round % 2));
    regs_clear_errors();
    link_rel_flags[w].delete();
    if (u_l2.cut_pending()) u_ref.fail({what, ": a cut from an earlier round is still armed"});

    u_l2.cut_response(x, mode, after, 1'b1);
    void'(issue(amoerr_atomic(w, x, round, empty, scope)));
    void'(send_load(w, x, random_mask()));
    if (mode == 0) begin
      for (int unsigned i = 0; i < 3; i++) void'(send_load(other, fresh_line()));
    end else if (mode == 1) begin
      void'(send_store(other, fresh_line()));
      void'(send_release(other));
    end
    void'(send_release(w));
    void'(send_release(w, round % 5 == 0 ? SCOPE_SYS : SCOPE_DEV));
    start = u_ref.cycle;
    while (u_l2.atomic_cuts_injected == cuts_before && u_ref.cycle - start < 3000) @(posedge clk);
    wait_quiet();

    if (u_l2.atomic_cuts_injected - cuts_before != 1) begin
      u_ref.fail($sformatf("%s: %0d atomic responses cut, expected 1", what,
                           u_l2.atomic_cuts_injected - cuts_before));
    end
    if (link_error_rsp[w] - errors_before != 1) begin
      u_ref.fail($sformatf("%s: wave %0d got %0d responses with error, expected 1", what, w,
                           link_error_rsp[w] - errors_before));
    end
    amoerr_check_releases(w, 2, what);

    // the cut-off response is the one recorded, whatever the cutting beat reports itself
    regs_settle();
    link_check_fault(link_fault_e'(mode), x, what);
    regs_clear_errors();
    if (u_l2.rsp_credits_held() != RspCredits) begin
      u_ref.fail($sformatf("%s: the L2 holds %0d response credits, granted %0d", what,
                           u_l2.rsp_credits_held(), RspCredits));
    end

    // the L2 kept the atomic, and later loads and atomics see it
    void'(send_load(other, x));
    void'(send_atomic(other, x, atomic_mask(round[0], sparse_lanes()), AMO_XOR, round[0], 1'b1,
                      SCOPE_DEV, atomic_operands(round[0])));
    void'(send_load(w, x));
    wait_quiet();
    if (link_error_rsp[w] != errors_before + 1 || link_error_rsp[other] != other_before) begin
      u_ref.fail($sformatf("%s: a later load or atomic returned an error", what));
    end
  end
  apb_write(ApbCtrl, 0);
  drain_all();
endtask

// One wave interleaves loads that hit and miss with returning atomics, a drawn share of which
// fail at the L2 or are cut off, on lines of its own and lines shared with a background of other
// waves. Every response must come back in the wave's order, each atomic with its own outcome.
task automatic amoerr_test_mixed();
  line_addr_t pool[$];
  int unsigned errors_before;
  int unsigned expected;
  int unsigned injected_before = u_l2.atomic_errors_injected;
  int unsigned cuts_before = u_l2.atomic_cuts_injected;
  int unsigned all_errors_before = u_ref.error_responses;
  int unsigned owed_before = u_ref.atomic_errors_owed;
  int unsigned random_injected;
  int unsigned random_cuts;
  int unsigned error_beats_before = amoerr_error_beats;
  int unsigned unknown_before = amoerr_unknown_zero_beats;
  logic [ApbDataW-1:0] expected_status;
  logic [ApbDataW-1:0] status;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(20 + i % 3, 50 + i));
  u_l2.set_random_latency(4, 50);
  u_l2.set_credit_delay(0, 2);
  u_l2.set_error_kinds(8'(1 << LINK_ATOMIC));
  foreach (pool[i]) void'(send_load(i % Waves, pool[i]));
  wait_quiet();

  // directed bursts of one wave, background traffic on the shared lines
  link_pool = pool;
  link_background_on = 1;
  fork
    link_background();
  join_none
  for (int unsigned round = 0; round < 24; round++) begin
    int unsigned w = round % LinkWaiters;
    line_addr_t own = fresh_line();
    line_addr_t shared = pool[round%pool.size()];
    line_addr_t miss = fresh_line();
    string what = $sformatf("burst %0d", round);
    int unsigned injected = u_l2.atomic_errors_injected;
    int unsigned cuts = u_l2.atomic_cuts_injected;
    errors_before = link_error_rsp[w];
    link_rel_flags[w].delete();

    u_l2.set_read_error_rate(round % 3 == 2 ? 0 : 500);
    u_l2.set_atomic_error_beat(round % 2 ? -2 : -1);
    if (round % 3 != 1) u_l2.cut_response(own, round / 3 % 4, 1 + round % (LinkBeats - 1), 1'b1);
    void'(send_load(w, shared, random_mask()));
    void'(issue(amoerr_atomic(w, own, round, 1'b0, SCOPE_DEV)));
    void'(send_load(w, own, random_mask()));
    void'(send_load(w, miss, random_mask()));
    void'(issue(amoerr_atomic(w, shared, round + 1, round % 6 == 4, SCOPE_SYS)));
    void'(send_load(w, shared, random_mask()));
    void'(issue(amoerr_atomic(w, miss, round + 2, 1'b0, round % 2 ? SCOPE_WG : SCOPE_DEV)));
    void'(send_load(w, own));
    void'(send_load(w, miss));
    wait_accepted(send_release(w));
    link_wait_waves_done(LinkWaiters, what);
    amoerr_wait_release(w, 1, what);
    u_l2.set_read_error_rate(0);

    expected = u_l2.atomic_errors_injected - injected + u_l2.atomic_cuts_injected - cuts;
    if (link_error_rsp[w] - errors_before != expected) begin
      u_ref.fail($sformatf("%s: wave %0d got %0d responses with error, the L2 failed or cut %0d",
                           what, w, link_error_rsp[w] - errors_before, expected));
    end
    if (link_rel_flags[w].size() != 1 || link_rel_flags[w][0] != (expected != 0)) begin
      u_ref.fail($sformatf("%s: the release of wave %0d did not report the %0d atomic errors", what,
                           w, expected));
    end
    if (u_l2.cut_pending()) u_ref.fail({what, ": the armed cut was never made"});
  end

  // random traffic of every wave with drawn errors and cut-offs on atomic responses
  random_injected = u_l2.atomic_errors_injected;
  random_cuts = u_l2.atomic_cuts_injected;
  u_l2.set_read_error_rate(150);
  u_l2.set_atomic_cut_rate(120);
  u_coal.set_backpressure(80, 200, 0, 100);
  for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    int unsigned kind = $urandom_range(99, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (n % 500 == 0) u_l2.set_atomic_error_beat(int'(n / 500 % 3) - 2);
    if (kind < 35) begin
      void'(issue(amoerr_atomic(w, l, n, kind < 2, scope_e'($urandom_range(2, 0)))));
    end else if (kind < 65) begin
      void'(send_load(w, $urandom_range(3, 0) == 0 ? fresh_line() : l, random_mask()));
    end else if (kind < 73) begin
      void'(send_reduce(w, l, atomic_mask(1'b0, sparse_lanes())));
    end else if (kind < 83) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 93) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end
  end
  link_background_on = 0;
  wait_quiet();
  u_l2.set_read_error_rate(0);
  u_l2.set_atomic_cut_rate(0);
  u_l2.set_atomic_error_beat(-1);
  u_coal.set_backpressure(0, 0, 0, 0);
  regs_settle();

  expected = u_l2.atomic_errors_injected - injected_before + u_l2.atomic_cuts_injected - cuts_before;
  $display("%0d atomics failed at the L2, %0d atomic responses cut off, %0d responses with error, %0d owed by atomics the L2 performed",
           u_l2.atomic_errors_injected - injected_before, u_l2.atomic_cuts_injected - cuts_before,
           u_ref.error_responses - all_errors_before, u_ref.atomic_errors_owed - owed_before);
  if (u_ref.error_responses - all_errors_before != expected) begin
    u_ref.fail($sformatf("%0d responses with error, the L2 failed or cut %0d atomics",
                         u_ref.error_responses - all_errors_before, expected));
  end
  if (u_l2.atomic_cuts_injected == random_cuts || u_l2.atomic_errors_injected == random_injected) begin
    u_ref.fail("the random traffic made no cut-off or no failed atomic");
  end
  if (u_ref.atomic_failed.num() != 0) begin
    u_ref.fail($sformatf("%0d atomics owed an error never returned", u_ref.atomic_failed.num()));
  end
  if (u_l2.rsp_credits_held() != RspCredits) begin
    u_ref.fail($sformatf("the L2 holds %0d response credits, granted %0d",
                         u_l2.rsp_credits_held(), RspCredits));
  end

  // LINK_DATA from the error beats, LINK_BEAT from the cut-offs, LINK_TAG only from a cut by an
  // unknown tag
  expected_status = LinkBeatBit | (amoerr_error_beats != error_beats_before ? AmoerrDataBit : '0) |
      (amoerr_unknown_zero_beats != unknown_before ? LinkTagBit : '0);
  apb_read(ApbErrStatus, status);
  $display("%0d data beats with the error flag, %0d beats 0 of unknown tags",
           amoerr_error_beats - error_beats_before, amoerr_unknown_zero_beats - unknown_before);
  if (status != expected_status) begin
    u_ref.fail($sformatf("ERR_STATUS %h after failed and cut-off atomics, expected %h", status,
                         expected_status));
  end
  regs_clear_errors();
  u_l2.set_error_kinds('1);
  drain_all();
endtask

// Beats beyond the credits on atomic responses. As in the over-credit test, the response port is
// held not ready and stores to resident lines keep stage A busy until the L2 runs out of real
// credits, but three of every four misses are device atomics to fresh lines. There are at least
// four rounds, and they go on until an atomic response has taken a beat beyond the credits.
task automatic amoerr_test_overcredit();
  int unsigned errors_before;
  int unsigned owed_before = u_ref.atomic_errors_owed;
  int unsigned misses = (Mshrs < 48) ? Mshrs : 48;
  longint unsigned start;
  line_addr_t warm[$];
  for (int unsigned i = 0; i < 8; i++) warm.push_back(line_at(i, 2));
  u_l2.set_fixed_latency(10);
  foreach (warm[i]) void'(send_load(0, warm[i]));
  wait_quiet();

  u_l2.set_fixed_latency(40);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  errors_before            = u_ref.error_responses;
  for (int unsigned round = 0;
       round < 16 && (round < 4 || u_ref.atomic_errors_owed == owed_before ||
                      u_l2.overcredit_pending());
       round++) begin
    if (!u_l2.overcredit_pending()) u_l2.inject_overcredit(2);
    u_coal.set_backpressure(0, round % 3 == 2 ? 0 : 1000, 0, 0);
    for (int unsigned i = 0; i < misses - (round % 2) * misses / 2; i++) begin
      if (i % 4 == 0) void'(send_load(i % Waves, fresh_line()));
      else void'(send_atomic(i % Waves, fresh_line(), atomic_mask(1'b0, sparse_lanes()), AMO_ADD,
                             1'b0, 1'b1, SCOPE_DEV, atomic_operands(1'b0)));
    end
    start = u_ref.cycle;
    for (int unsigned n = 0; u_l2.overcredit_pending() && u_ref.cycle - start < 2000; n++) begin
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_store(n % Waves, warm[n%(round%4 < 2 ? warm.size() : 2)],
                       lane_bytes(lane_mask_t'($urandom()) | 1)));
    end
    u_coal.set_backpressure(0, 0, 0, 0);
    for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
    wait_quiet();
  end
  u_ref.allow_load_error = 0;
  $display("%0d beats beyond the credits, %0d responses with error, %0d of them owed by atomics",
           u_l2.overcredits_injected, u_ref.error_responses - errors_before,
           u_ref.atomic_errors_owed - owed_before);
  if (u_ref.atomic_errors_owed == owed_before) begin
    u_ref.fail("no atomic response took a beat beyond the credits");
  end else begin
    link_check_beyond(errors_before);
  end
  u_ref.strict_load_errors = 0;
  if (u_ref.atomic_failed.num() != 0) begin
    u_ref.fail($sformatf("%0d atomics owed an error never returned", u_ref.atomic_failed.num()));
  end
endtask

`TB_TEST("amoerr_data", amoerr_test_data())
`TB_TEST("amoerr_cut", amoerr_test_cut())
`TB_TEST("amoerr_mixed", amoerr_test_mixed())
`TB_TEST("amoerr_overcredit", amoerr_test_overcredit())
