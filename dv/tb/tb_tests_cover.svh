// tests that close coverage holes, included in the body of tb_top after the atomic tests

// random loads, stores and atomics of every scope on a pool that mostly hits
task automatic test_cover_scopes();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < Ways; i++) pool.push_back(line_at(11, 16 + i));
  pool.push_back(line_at(12, 16));
  u_l2.set_random_latency(2, 40);
  u_l2.set_credit_delay(0, 2);
  set_cmb_timeout($urandom_range(60, 8));
  for (int unsigned n = 0; n < (Large ? 4000 : 2500); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    int unsigned kind = $urandom_range(99, 0);
    scope_e scope = scope_e'($urandom_range(2, 0));
    bit wide = $urandom_range(3, 0) == 0;
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 35) begin
      void'(send_load(w, l, random_mask(), scope));
    end else if (kind < 60) begin
      req_t r = make_req(OP_STORE, w, l, random_mask(), scope);
      void'(issue(r));
    end else if (kind < 85) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, $urandom_range(4, 0) == 0, scope, atomic_operands(wide)));
    end else if (kind < 91) begin
      void'(send_acquire(w, scope));
    end else if (kind < 96) begin
      void'(send_release(w, scope));
    end else begin
      wait_cycles($urandom_range(10, 1));
    end
  end
  wait_quiet();
  drain_all();
endtask

task automatic set_timeouts(int unsigned wc_cycles, int unsigned cmb_cycles);
  logic [31:0] value;
  atomic_apb(1'b1, AtomicTimeoutAddr, {16'(cmb_cycles), 16'(wc_cycles)}, value);
endtask

// request and write-data credits held back while misses and stores pile up
task automatic test_cover_credits();
  u_l2.set_fixed_latency(20);
  u_l2.set_credit_delay(40, 80);
  for (int unsigned n = 0; n < 24; n++) void'(send_load(n % 4, fresh_line()));
  for (int unsigned n = 0; n < 24; n++) void'(send_store(n % 4, fresh_line()));
  wait_quiet();
  u_l2.set_credit_delay(0, 3);
  for (int unsigned w = 0; w < 4; w++) void'(send_release(w));
  wait_quiet();
endtask

// both buffers fill with open entries of one wave, then a short combining timeout
task automatic test_cover_full();
  set_timeouts(16'hffff, 16'hffff);
  u_l2.set_fixed_latency(30);
  for (int unsigned n = 0; n < al1_cfg_pkg::CmbEntries + 2; n++) begin
    void'(send_reduce(0, fresh_line(), lane_bytes(32'h0000_0001 << (n % 32))));
  end
  for (int unsigned n = 0; n < al1_cfg_pkg::WcEntries + 2; n++) begin
    void'(send_store(1, fresh_line(), lane_bytes(32'h0000_0001 << (n % 32))));
  end
  wait_quiet();
  void'(send_release(0));
  void'(send_release(1));
  wait_quiet();
  set_timeouts(16'hffff, 8);
  void'(send_reduce(2, fresh_line(), lane_bytes(32'h0000_0003)));
  wait_cycles(40);
  void'(send_release(2));
  wait_quiet();
endtask

// a slow L2 behind a chain of releases of one wave, every scope, the system one deferred
task automatic test_cover_releases();
  line_addr_t l = fresh_line();
  u_l2.set_fixed_latency(150);
  for (int unsigned round = 0; round < 3; round++) begin
    void'(send_store(0, l, lane_bytes(32'h0000_0001 << round)));
    void'(send_release(0, SCOPE_DEV));
    void'(send_store(0, l, lane_bytes(32'h0000_0100 << round)));
    void'(send_release(0, round == 1 ? SCOPE_SYS : SCOPE_WG));
    void'(send_release(0, round == 2 ? SCOPE_SYS : SCOPE_DEV));
    void'(send_release(0, SCOPE_WG));
    wait_quiet();
  end
  u_l2.set_fixed_latency(20);
endtask

// one fill kept out for longer than the retire threshold of advances
task automatic test_cover_retire();
  int unsigned advances = 1 << (EpochW - 2);
  line_addr_t  slow = fresh_line();

  // the slow fill is meant to take longer than the watchdog's usual limit
  watchdog_limit = advances * 8 + 1200;
  u_l2.set_fixed_latency(advances * 8 + 200);
  void'(send_load(0, slow));
  wait_cycles(10);
  u_l2.set_fixed_latency(4);
  for (int unsigned n = 0; n < advances + 2; n++) begin
    void'(send_load(1, fresh_line()));
    void'(send_acquire(1));
    while (u_coal.queued() > 2) @(posedge clk);
  end
  wait_quiet();
  void'(send_load(0, slow));
  wait_quiet();
endtask

// Responses cut off and lone beats on lines of their own. A cut line is not read again here,
// because the reload after a cut-off is what link_beat_break checks.
task automatic test_cover_link_beat();
  // a fixed latency has the response to switch to ready soon after the cut one starts
  u_l2.set_fixed_latency(30);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  for (int unsigned round = 0; round < 12; round++) begin
    link_fault_e fault = link_fault_e'(round % 6);
    line_addr_t x = fresh_line();
    bit cut = fault <= FAULT_CUT_SAME;
    int unsigned errors_before = link_error_rsp[0];
    int unsigned other_before = link_error_rsp[1];
    int unsigned cuts_before = u_l2.cuts_injected;
    int unsigned lone_before = u_l2.lone_beats_injected;
    string what = $sformatf("round %0d fault %s", round, fault.name());
    longint unsigned start;
    link_tag_t tag;

    regs_clear_errors();
    if (cut) u_l2.cut_response(x, int'(fault), $urandom_range(LinkBeats - 1, 1));
    if (fault == FAULT_LONE_UNKNOWN) begin
      u_l2.send_lone_beat(1'b0, '0, $urandom_range(MaxLinkBeats - 1, 1));
    end else begin
      void'(send_load(0, x));
    end

    // another response for a data or acknowledgement cut to switch to
    if (fault == FAULT_CUT_DATA) void'(send_load(1, fresh_line()));
    if (fault == FAULT_CUT_ACK) begin
      void'(send_store(1, fresh_line()));
      void'(send_release(1));
    end
    if (fault == FAULT_LONE_KNOWN) begin
      start = u_ref.cycle;
      while (!u_l2.outstanding_read(x, tag) && u_ref.cycle - start < 2000) @(posedge clk);
      u_l2.send_lone_beat(1'b1, x, $urandom_range(MaxLinkBeats - 1, 1));
    end

    start = u_ref.cycle;
    while ((cut ? u_l2.cuts_injected == cuts_before : u_l2.lone_beats_injected == lone_before) &&
           u_ref.cycle - start < 3000) begin
      @(posedge clk);
    end
    if (cut ? u_l2.cuts_injected == cuts_before : u_l2.lone_beats_injected == lone_before) begin
      u_ref.fail($sformatf("%s: the L2 model never sent the faulty beat", what));
    end
    wait_quiet();
    if (link_error_rsp[0] - errors_before != (cut ? 1 : 0)) begin
      u_ref.fail($sformatf("%s: wave 0 got %0d error responses for line %h, expected %0d", what,
                           link_error_rsp[0] - errors_before, x, cut ? 1 : 0));
    end
    if (link_error_rsp[1] != other_before) begin
      u_ref.fail($sformatf("%s: wave 1 got an error response", what));
    end

    wait_cycles(8);
    link_check_fault(fault, x, what);
  end
  regs_clear_errors();
  if (u_l2.rsp_credits_held() != RspCredits) begin
    u_ref.fail($sformatf("the L2 holds %0d response credits at the end, granted %0d",
                         u_l2.rsp_credits_held(), RspCredits));
  end
  u_ref.strict_load_errors = 0;
endtask

// a returning atomic answered with a data error, and a reduction acknowledged with one
task automatic test_cover_atomic_errors();
  u_l2.set_fixed_latency(20);
  for (int unsigned round = 0; round < 4; round++) begin
    line_addr_t x = fresh_line();
    bit wide = round[0];
    int unsigned errors_before = u_ref.error_responses;
    int unsigned injected_before = u_l2.read_errors_injected;
    int unsigned rel_before = u_ref.rel_done[1];
    longint unsigned start;

    u_l2.set_error_kinds(8'(1 << LINK_ATOMIC));
    u_l2.set_read_error_rate(1000);
    void'(send_atomic(0, x, atomic_mask(wide, 32'h0000_0031), round[1] ? AMO_UMAX : AMO_ADD, wide,
                      1'b1, SCOPE_DEV, atomic_operands(wide)));
    wait_quiet();
    u_l2.set_read_error_rate(0);
    if (u_l2.read_errors_injected - injected_before != 1 ||
        u_ref.error_responses - errors_before != 1) begin
      u_ref.fail($sformatf("round %0d: %0d atomic errors injected, %0d responses with error",
                           round, u_l2.read_errors_injected - injected_before,
                           u_ref.error_responses - errors_before));
    end
    regs_expect_error(1 << ERR_LINK_DATA, ERR_LINK_DATA, '0, "data error of a returning atomic");
    regs_clear_errors();

    u_l2.set_error_kinds(8'(1 << LINK_REDUCE));
    u_l2.set_ack_error_rate(1000);
    void'(send_reduce(1, fresh_line(), atomic_mask(wide, 32'h0000_0f00), AMO_ADD, wide));
    void'(send_release(1));
    start = u_ref.cycle;
    while (u_ref.rel_done[1] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
    u_l2.set_ack_error_rate(0);
    wait_quiet();
    regs_expect_error(1 << ERR_LINK_ACK, ERR_LINK_ACK, '0, "acknowledgement error of a reduction");
    regs_clear_errors();
  end
  u_l2.set_error_kinds('1);
  drain_all();
endtask

// Workgroup atomics that merge, returning atomics behind an open entry, and write-combining
// entries pushed while an in-place result is pending
task automatic test_cover_atomic_paths();
  u_l2.set_fixed_latency(12);
  set_cmb_timeout(200);
  for (int unsigned round = 0; round < 16; round++) begin
    line_addr_t x = fresh_line();
    bit wide = round[0];
    amo_e amo = amo_e'(round % 8);
    void'(send_reduce(2, x, atomic_mask(wide, 32'h0000_0003), amo, wide));
    void'(send_atomic(3, x, atomic_mask(wide, 32'h0000_0300), amo, wide, 1'b0, SCOPE_WG,
                      atomic_operands(wide)));
    if (round % 4 == 1) begin
      void'(send_atomic(4 % Waves, x, atomic_mask(wide, 32'h0003_0000), AMO_ADD, wide, 1'b1,
                        round[1] ? SCOPE_SYS : SCOPE_DEV, atomic_operands(wide)));
    end
    void'(send_release(2));
    void'(send_release(3));
    wait_quiet();
  end

  // The load of another wave misses on the resident line, because that wave acquired after the
  // fill, and pushes the entry that the in-place atomic just wrote. A store behind a release pushes
  // the closed entry in the same way.
  for (int unsigned round = 0; round < 24; round++) begin
    line_addr_t x = fresh_line();
    bit wide = round[0];
    int unsigned gap = round / 2 % 4;
    void'(send_load(0, x));
    wait_quiet();
    void'(send_acquire(1));
    wait_quiet();
    void'(send_atomic(0, x, atomic_mask(wide, lane_mask_t'($urandom()) | 32'h1), amo_e'(round % 8),
                      wide, round[3], SCOPE_WG, atomic_operands(wide)));
    if (gap > 0) wait_cycles(gap);
    if (round / 8 == 2) begin
      void'(send_release(0));
      void'(send_store(1, x, lane_bytes(32'h0000_0100)));
    end else begin
      void'(send_load(1, x));
      void'(send_release(0));
    end
    wait_quiet();
  end
  drain_all();
endtask

// An outbound atomic of another wave is not held behind the in-place atomic on the same line, so
// it reaches stage C one cycle later and pushes the entry while the result is still being written.
task automatic test_cover_dr4_pending();
  u_l2.set_fixed_latency(12);
  for (int unsigned round = 0; round < 32; round++) begin
    line_addr_t x = fresh_line();
    bit wide = round[0];
    int unsigned gap = round / 2 % 4;
    void'(send_load(0, x));
    wait_quiet();
    void'(send_acquire(1));
    wait_quiet();
    void'(send_atomic(0, x, atomic_mask(wide, 32'h0000_00ff), amo_e'(round % 8), wide, round[3],
                      SCOPE_WG, atomic_operands(wide)));
    if (gap > 0) wait_cycles(gap);
    void'(send_atomic(1 + round / 8 % 2, x, atomic_mask(wide, 32'h00ff_0000), AMO_ADD, wide, 1'b0,
                      round[4] ? SCOPE_SYS : SCOPE_DEV, atomic_operands(wide)));
    void'(send_release(0));
    wait_quiet();
  end
  drain_all();
endtask

`TB_TEST("cover_scopes", test_cover_scopes())
`TB_TEST("cover_credits", test_cover_credits())
`TB_TEST("cover_full", test_cover_full())
`TB_TEST("cover_releases", test_cover_releases())
`TB_TEST("cover_retire", test_cover_retire())
`TB_TEST("cover_link_beat", test_cover_link_beat())
`TB_TEST("cover_atomic_errors", test_cover_atomic_errors())
`TB_TEST("cover_atomic_paths", test_cover_atomic_paths())
`TB_TEST("cover_dr4_pending", test_cover_dr4_pending())
