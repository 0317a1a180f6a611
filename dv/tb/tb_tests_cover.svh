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

`TB_TEST("cover_scopes", test_cover_scopes())
`TB_TEST("cover_credits", test_cover_credits())
`TB_TEST("cover_full", test_cover_full())
`TB_TEST("cover_releases", test_cover_releases())
`TB_TEST("cover_retire", test_cover_retire())
