// tests of tb_top, included in its body

string test_name;
bit test_go = 1'b0;
bit test_known = 1'b0;
int unsigned seed;
int unsigned store_count = 0;
int unsigned fresh_count = 0;
int unsigned acq_pushed[MaxWaves];

localparam line_addr_t LineBase = line_addr_t'(41'h0_0010_0000);
localparam line_addr_t FreshBase = line_addr_t'(41'h0_4000_0000);

// line helpers; the set index is taken to be the low bits of the line address
function automatic line_addr_t line_at(int unsigned set, int unsigned tag);
  return LineBase + line_addr_t'(tag) * Sets + line_addr_t'(set);
endfunction

function automatic line_addr_t fresh_line();
  fresh_count++;
  return FreshBase + line_addr_t'(fresh_count);
endfunction

function automatic line_addr_t fresh_in_set(int unsigned set);
  fresh_count++;
  return FreshBase + line_addr_t'(fresh_count) * Sets + line_addr_t'(set);
endfunction

function automatic byte_mask_t lane_bytes(lane_mask_t lanes);
  byte_mask_t mask;
  for (int unsigned k = 0; k < LineWords; k++) mask[4*k+:4] = {4{lanes[k]}};
  return mask;
endfunction

function automatic line_data_t random_line();
  line_data_t data;
  for (int unsigned k = 0; k < LineWords; k++) data[32*k+:32] = $urandom();
  return data;
endfunction

function automatic byte_mask_t random_mask();
  int unsigned pick = $urandom_range(9, 0);
  if (pick < 5) return '1;
  if (pick < 8) return lane_bytes(lane_mask_t'({$urandom(), $urandom()}));
  return byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
endfunction

// store data: byte b of store n is n + 37b, so pending stores of one byte rarely repeat a value
function automatic line_data_t store_data();
  line_data_t data;
  store_count++;
  for (int unsigned b = 0; b < LineBytes; b++) data[8*b+:8] = 8'(store_count + 37 * b);
  return data;
endfunction

function automatic req_t make_req(op_e op, int unsigned wave, line_addr_t line, byte_mask_t mask,
                                  scope_e scope);
  req_t r;
  r = '0;
  r.op = op;
  r.wave = wave_t'(wave);
  r.line = line;
  r.mask = mask;
  r.scope = scope;
  r.data = (op == OP_STORE) ? store_data() : random_line();
  r.amo = AMO_ADD;
  return r;
endfunction

function automatic void touch(line_addr_t line);
  if (!u_ref.known(line)) u_ref.init_line(line, u_l2.peek(line));
endfunction

function automatic longint unsigned issue(req_t r);
  if (r.op != OP_ACQUIRE && r.op != OP_RELEASE) touch(r.line);
  if (r.op == OP_ACQUIRE && r.wave < MaxWaves) acq_pushed[r.wave]++;
  return u_coal.push(r);
endfunction

function automatic longint unsigned send_load(int unsigned wave, line_addr_t line,
                                              byte_mask_t mask = '1, scope_e scope = SCOPE_DEV);
  return issue(make_req(OP_LOAD, wave, line, mask, scope));
endfunction

function automatic longint unsigned send_store(int unsigned wave, line_addr_t line,
                                               byte_mask_t mask = '1);
  return issue(make_req(OP_STORE, wave, line, mask, SCOPE_DEV));
endfunction

function automatic longint unsigned send_acquire(int unsigned wave, scope_e scope = SCOPE_DEV);
  return issue(make_req(OP_ACQUIRE, wave, '0, '0, scope));
endfunction

function automatic longint unsigned send_release(int unsigned wave, scope_e scope = SCOPE_DEV);
  return issue(make_req(OP_RELEASE, wave, '0, '0, scope));
endfunction

task automatic wait_cycles(int unsigned n);
  repeat (n) @(posedge clk);
endtask

task automatic wait_accepted(longint unsigned id);
  while (u_coal.accepted < id) @(posedge clk);
endtask

// every queued request accepted and every response and completion seen
task automatic wait_quiet();
  @(posedge clk);
  while (!u_coal.idle() || u_ref.outstanding() != 0) @(posedge clk);
endtask

task automatic remote(line_addr_t line, byte_mask_t mask, line_data_t data);
  touch(line);
  u_ref.remote_posted(1'b0, line, mask, data, AMO_ADD, 1'b0);
  u_l2.remote_write(line, mask, data);
endtask

task automatic remote_reduce(line_addr_t line, byte_mask_t mask, amo_e amo, bit wide,
                             line_data_t operands);
  touch(line);
  u_ref.remote_posted(1'b1, line, mask, operands, amo, wide);
  u_l2.remote_reduce(line, mask, amo, wide, operands);
endtask

// reset asserted between clock edges, released after a falling edge
task automatic do_reset();
  #0.25;
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

function automatic bit show_figure(string name, real value, real target, bit at_most = 0);
  bit met = at_most ? value <= target : value >= target;
  $display("FIGURE %s = %0.3f (target %s %0.3f) %s", name, value, at_most ? "<=" : ">=", target,
           met ? "met" : "MISSED");
  return met;
endfunction

task automatic figure(string name, real value, real target, bit at_most = 0);
  if (!show_figure(name, value, target, at_most)) u_ref.fail($sformatf("%s missed its target", name));
endtask

// release every wave, drain, and compare L2 with the model
task automatic finish_test();
  longint unsigned start;
  u_ref.allow_load_error = 0;
  u_l2.set_read_error_rate(0);
  u_l2.set_ack_error_rate(0);
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w, SCOPE_DEV));
  wait_quiet();
  start = u_ref.cycle;
  while (!u_l2.idle() && u_ref.cycle - start < 5000) @(posedge clk);
  if (!u_l2.idle()) u_ref.fail("L2 model not idle at the end of the test");
  wait_cycles(20);
  if (u_ref.unperformed_stores() != 0) begin
    u_ref.fail(
        $sformatf(
        "%0d stores never reached L2 after a release of every wave", u_ref.unperformed_stores()));
  end
  foreach (u_ref.lines[i]) u_ref.check_final_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  u_ref.check_lane_ops();
  if (u_ref.sys_acq_msgs != u_ref.sys_acq_legal) begin
    u_ref.fail(
        $sformatf(
        "%0d SYS_ACQ messages for %0d system acquires", u_ref.sys_acq_msgs, u_ref.sys_acq_legal));
  end
  if (u_ref.sys_rel_msgs != u_ref.sys_rel_legal) begin
    u_ref.fail(
        $sformatf(
        "%0d SYS_REL messages for %0d system releases", u_ref.sys_rel_msgs, u_ref.sys_rel_legal));
  end
  if (u_ref.rsp_credits_returned != u_ref.rsp_beats - longint'(u_l2.overcredits_injected)) begin
    u_ref.fail($sformatf(
               "%0d response credits returned for %0d beats (%0d beyond the credits)",
               u_ref.rsp_credits_returned,
               u_ref.rsp_beats,
               u_l2.overcredits_injected
               ));
  end
  $display("%0d requests, %0d load responses (%0d with error), %0d cycles", u_coal.accepted,
           u_ref.load_responses, u_ref.error_responses, u_ref.cycle);
  $display("line age: %0d loads checked, %0d old copies turned down", u_ref.age_checked,
           u_ref.age_refused);
  if (u_ref.fail_count != 0) $fatal(1, "TEST FAILED");
  $display("TEST PASSED");
  $finish;
endtask

// smoke: misses, hits, stores, acquire and release on a few lines
task automatic test_smoke();
  line_addr_t a = line_at(1, 0);
  line_addr_t b = line_at(2, 0);
  u_l2.set_fixed_latency(20);
  void'(send_load(0, a));
  void'(send_load(0, a));
  void'(send_load(1, b, lane_bytes(32'h0000_00f0)));
  wait_quiet();
  void'(send_load(1, a));
  void'(send_store(0, a, lane_bytes(32'h0000_000f)));
  void'(send_load(0, a));
  void'(send_load(1, a));
  void'(send_release(0));
  void'(send_acquire(1));
  void'(send_load(1, a));
  wait_quiet();
  void'(send_store(2, b, '1));
  void'(send_release(2, SCOPE_SYS));
  void'(send_acquire(3, SCOPE_SYS));
  void'(send_load(3, b));
  void'(send_acquire(4, SCOPE_WG));
  void'(send_release(4, SCOPE_WG));
  wait_quiet();
endtask

// random loads, stores, acquires, releases and remote writes over a small line pool
task automatic test_random_mix(bit wide);
  line_addr_t pool[$];
  int unsigned requests = Large ? 6000 : 4000;
  int unsigned waves_used = (wide || Waves < 16) ? Waves : 16;
  if (wide) begin
    for (int unsigned i = 0; i < 4; i++) pool.push_back(line_at(2, i));
    pool.push_back(line_at(3, 0));
    pool.push_back(line_at(4, 0));
  end else begin
    for (int unsigned i = 0; i < Ways + 2; i++) pool.push_back(line_at(5, i));
    for (int unsigned i = 0; i < 4; i++) pool.push_back(line_at(9 + i, 0));
  end
  u_l2.set_random_latency(2, 60);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_rsp_gap_rate(100);
  for (int unsigned n = 0; n < requests; n++) begin
    int unsigned w;
    int unsigned kind;
    line_addr_t  line;
    if (n % 1000 == 0) begin
      int unsigned phase = (n / 1000) % 3;
      u_coal.set_backpressure(phase == 0 ? 0 : 150, phase == 1 ? 300 : 50, phase == 2 ? 300 : 0,
                              phase == 1 ? 300 : 100);
    end
    while (u_coal.queued() > 3) @(posedge clk);
    // even waves wait for their acquire before going on
    do begin
      w = $urandom_range(waves_used - 1, 0);
    end while (w % 2 == 0 && acq_pushed[w] != u_ref.acq_done[w] && $urandom_range(
        9, 0
    ) != 0);
    line = pool[$urandom_range(pool.size()-1, 0)];
    kind = $urandom_range(99, 0);
    if (kind < 45)
      void'(send_load(w, line, random_mask(), $urandom_range(19, 0) == 0 ? SCOPE_SYS : SCOPE_DEV));
    else if (kind < 75) void'(send_store(w, line, random_mask()));
    else if (kind < 83) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 91) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 95) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    else if (kind < 96) begin
      req_t r = make_req(op_e'($urandom_range(7, 0)), w, line, random_mask(), SCOPE_DEV);
      r.scope = scope_e'(2'd3);
      void'(issue(r));
    end else wait_cycles($urandom_range(20, 1));
  end
  wait_quiet();
  u_coal.set_backpressure(0, 0, 0, 0);
endtask

// DR-1: a store meets a line whose fill is in flight, loads follow from the same and other waves
task automatic test_dr1();
  u_l2.set_fixed_latency(30);
  for (int unsigned variant = 0; variant < 2; variant++) begin
    for (int unsigned delay = 0; delay < 40; delay += (delay < 6 ? 1 : 3)) begin
      line_addr_t l = fresh_line();
      longint unsigned id;
      if (variant == 1) begin
        // resident line made stale for wave 2 by an acquire after a tagged miss
        void'(send_load(3, l));
        wait_quiet();
        void'(send_load(4, fresh_line()));
        wait_quiet();
        void'(send_acquire(2));
        wait_quiet();
      end
      id = send_load(variant == 1 ? 2 : 0, l);
      wait_accepted(id);
      wait_cycles(delay);
      void'(send_store(1, l, lane_bytes(32'h0000_ff0f)));
      void'(send_load(1, l));
      void'(send_load(2, l));
      void'(send_load(0, l));
      wait_quiet();
      void'(send_load(5, l));
      wait_quiet();
    end
  end
endtask

typedef enum int unsigned {
  PAIR_LOAD,
  PAIR_STORE,
  PAIR_ACQUIRE
} pair_e;

function automatic void pair_op(pair_e kind, int unsigned wave, line_addr_t line);
  case (kind)
    PAIR_LOAD: void'(send_load(wave, line));
    PAIR_STORE: void'(send_store(wave, line, lane_bytes(lane_mask_t'($urandom()))));
    default: void'(send_acquire(wave));
  endcase
endfunction

// DR-2: ordered pairs to one line in consecutive cycles, and the commit-record corner cases
task automatic test_dr2();
  u_l2.set_fixed_latency(16);

  // pairs on a cold and on a resident line, same wave and two waves
  for (int unsigned resident = 0; resident < 2; resident++) begin
    for (int unsigned first = 0; first < 3; first++) begin
      for (int unsigned second = 0; second < 3; second++) begin
        for (int unsigned other = 0; other < 2; other++) begin
          line_addr_t l = fresh_line();
          if (resident) begin
            void'(send_load(6, l));
            wait_quiet();
          end
          pair_op(pair_e'(first), 0, l);
          pair_op(pair_e'(second), other ? 1 : 0, l);
          void'(send_load(0, l));
          void'(send_load(1, l));
          wait_quiet();
        end
      end
    end
  end

  // a fill of the line meets each kind at a swept offset
  for (int unsigned second = 0; second < 3; second++) begin
    for (int unsigned offset = 8; offset < 30; offset++) begin
      line_addr_t l = fresh_line();
      longint unsigned id = send_load(0, l);
      wait_accepted(id);
      wait_cycles(offset);
      pair_op(pair_e'(second), offset % 2, l);
      void'(send_load(offset % 2, l));
      void'(send_load(2, l));
      wait_quiet();
    end
  end

  // acquire then load in the next cycle of a line changed remotely after its fetch
  for (int unsigned w = 0; w < 4; w++) begin
    line_addr_t l = fresh_line();
    void'(send_load(w, l));
    wait_quiet();
    remote(l, '1, random_line());
    void'(send_acquire(w, w % 2 ? SCOPE_WG : SCOPE_DEV));
    void'(send_load(w, l));
    wait_quiet();
  end

  // two stores to one line in consecutive cycles leave as one WRITE
  for (int unsigned resident = 0; resident < 2; resident++) begin
    line_addr_t l = fresh_line();
    if (resident) begin
      void'(send_load(0, l));
      wait_quiet();
    end
    void'(send_store(0, l, lane_bytes(32'h0000_000f)));
    void'(send_store(1, l, lane_bytes(32'h0000_00f0)));
    void'(send_release(0));
    void'(send_release(1));
    wait_quiet();
    if (u_ref.write_msgs[l] != 1) begin
      u_ref.fail(
          $sformatf(
          "two back-to-back stores to line %h left in %0d WRITE messages", l, u_ref.write_msgs[l]));
    end
  end

  // an error fill with a merge behind it
  u_ref.allow_load_error = 1;
  for (int unsigned offset = 8; offset < 26; offset++) begin
    line_addr_t l = fresh_line();
    longint unsigned id;
    u_l2.set_read_error_rate(1000);
    id = send_load(0, l);
    wait_accepted(id);
    wait_cycles(offset);
    void'(send_load(1, l));
    wait_quiet();
    u_l2.set_read_error_rate(0);
    void'(send_load(2, l));
    wait_quiet();
  end
  u_ref.allow_load_error = 0;
  if (u_ref.error_responses == 0) u_ref.fail("no load saw the injected read errors");
endtask

// DR-3: store, workgroup release, store, device release, with the first write slow to ack
task automatic test_dr3();
  for (int unsigned variant = 0; variant < 3; variant++) begin
    line_addr_t x = fresh_line();
    line_addr_t y = fresh_line();
    int unsigned w = variant;
    longint unsigned start;
    u_l2.set_fixed_latency(300);
    void'(send_store(w, x));
    void'(send_release(w, SCOPE_WG));
    start = u_ref.cycle;
    while (!u_ref.write_msgs.exists(x) && u_ref.cycle - start < 2000) @(posedge clk);
    u_l2.set_fixed_latency(3);
    void'(send_store(w, y));
    void'(send_release(w, variant == 2 ? SCOPE_SYS : SCOPE_DEV));
    void'(send_load(w + 1, x));
    wait_quiet();
  end
endtask

// DR-10: every kind of illegal request, with legal traffic around it
task automatic test_dr10();
  line_addr_t l = line_at(3, 0);
  u_l2.set_fixed_latency(10);
  void'(send_load(0, l));
  wait_quiet();
  for (int unsigned kind = 0; kind < 3; kind++) begin
    // kind 0: scope 3, kind 1: wave out of range, kind 2: wave slot 63
    for (int unsigned op = 0; op < 8; op++) begin
      req_t r = make_req(op_e'(op), 1, l, lane_bytes(32'h00ff_00ff), SCOPE_DEV);
      if (kind == 0) r.scope = scope_e'(2'd3);
      else r.wave = wave_t'(kind == 1 ? Waves : MaxWaves - 1);
      if (op == OP_STORE) r.data = random_line();
      void'(issue(r));
      void'(send_load(2, l));
      wait_quiet();
    end
  end
  // atomics are unsupported: every opcode, width and return flag
  for (int unsigned amo = 0; amo < 16; amo++) begin
    for (int unsigned flags = 0; flags < 4; flags++) begin
      req_t r = make_req(OP_ATOMIC, amo % Waves, l, lane_bytes(32'h0f0f_0f0f), SCOPE_DEV);
      r.amo = amo_e'(amo);
      r.amo_wide = flags[0];
      r.amo_return = flags[1];
      r.scope = scope_e'(amo % 3);
      void'(issue(r));
      void'(send_load(3, l));
    end
    wait_quiet();
  end
  void'(send_acquire(4));
  void'(send_load(4, l));
  void'(send_store(4, l, lane_bytes(32'h0000_0003)));
  void'(send_release(4));
  wait_quiet();
endtask

// leader wave: device acquire and workgroup release by A, workgroup acquire by B
task automatic test_leader_wave();
  int unsigned a = 1;
  int unsigned b = Waves - 1;
  for (int unsigned variant = 0; variant < 4; variant++) begin
    line_addr_t x = fresh_line();
    u_l2.set_fixed_latency(12);
    void'(send_load(b, x));
    void'(send_load(a, x));
    wait_quiet();
    remote(x, lane_bytes(lane_mask_t'($urandom())) | 128'hf, random_line());
    void'(send_acquire(a, variant[0] ? SCOPE_SYS : SCOPE_DEV));
    if (!variant[1]) wait_quiet();
    void'(send_release(a, SCOPE_WG));
    if (!variant[1]) wait_quiet();
    void'(send_acquire(b, SCOPE_WG));
    if (!variant[1]) wait_quiet();
    void'(send_load(b, x));
    wait_quiet();
  end
endtask

// a fill evicting line M while loads of M stream through the pipe
task automatic test_evict_race();
  int unsigned set = 7;
  for (int unsigned round = 0; round < 12; round++) begin
    line_addr_t m = fresh_in_set(set);
    u_l2.set_fixed_latency(8 + round);
    void'(send_load(0, m));
    wait_quiet();
    for (int unsigned i = 0; i < Ways + 2; i++) begin
      void'(send_load(1, fresh_in_set(set)));
      for (int unsigned k = 0; k < 1 + (round % 4); k++) void'(send_load(2 + k % 2, m));
    end
    for (int unsigned k = 0; k < 24; k++) void'(send_load(2 + k % 2, m));
    wait_quiet();
  end
endtask

// a pending release, then a system release and a device release of the same wave
// A fill replaces line M while a load of M enters A in the fill's C cycle, so the tag read of
// that load and the fill's tag write share a clock edge. Each round primes its own set with M as
// the pseudo-LRU victim, misses on a new line there, and streams hits to another set with one load
// of M at a swept offset, so one round lands the load on the fill's C cycle.
task automatic test_evict_race_timed();
  int unsigned hot_set = Sets - 1;
  line_addr_t hot[2];
  u_l2.set_fixed_latency(24);
  for (int unsigned i = 0; i < 2; i++) begin
    hot[i] = fresh_in_set(hot_set);
    void'(send_load(0, hot[i]));
  end
  wait_quiet();
  for (int unsigned round = 0; round < 28 && round < Sets - 1; round++) begin
    line_addr_t m = fresh_in_set(round);
    line_addr_t others[$];
    void'(send_load(0, m));
    wait_quiet();
    for (int unsigned w = 1; w < Ways; w++) begin
      others.push_back(fresh_in_set(round));
      void'(send_load(0, others[w-1]));
      wait_quiet();
    end
    foreach (others[i]) void'(send_load(0, others[i]));
    wait_quiet();
    void'(send_load(1, fresh_in_set(round)));
    for (int unsigned k = 0; k < 44; k++) begin
      if (k == 14 + round) void'(send_load(2, m));
      else void'(send_load(3, hot[k%2]));
    end
    wait_quiet();
  end
endtask

task automatic test_sys_release_order();
  for (int unsigned variant = 0; variant < 2; variant++) begin
    int unsigned w = variant;
    line_addr_t  x = fresh_line();
    u_l2.set_fixed_latency(150);
    void'(send_store(w, x));
    void'(send_release(w, SCOPE_DEV));
    if (variant == 1) void'(send_store(w, fresh_line()));
    void'(send_release(w, SCOPE_SYS));
    void'(send_release(w, SCOPE_DEV));
    wait_quiet();
  end
endtask

// two releases of one wave with nothing to wait for complete while the release lane is held
// not ready, so both completions must be kept, then sent in order
task automatic test_rel_lane_stall();
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned w = round % Waves;
    u_coal.set_backpressure(0, 0, 0, 1000);
    void'(send_release(w, round % 2 == 0 ? SCOPE_DEV : SCOPE_WG));
    void'(send_release(w, SCOPE_DEV));
    if (round >= 2) void'(send_release(w, round == 3 ? SCOPE_SYS : SCOPE_DEV));
    wait_cycles(24);
    u_coal.set_backpressure(0, 0, 0, 0);
    wait_quiet();
  end
endtask

// Beats beyond the credits. The L2 model believes it holds two more response credits than the
// L1 granted. The response port is held not ready and a stream of stores to resident lines takes
// stage A and the data banks, so the fills drain slower than the misses return and the L2 runs
// out of real credits. Every other round stores to two lines only, because stores to more lines
// than the write-combining entries wait at stage A for an entry and leave it to the fills.
task automatic test_overcredit();
  int unsigned errors_before;
  int unsigned misses = (Mshrs < 48) ? Mshrs : 48;
  longint unsigned start;
  line_addr_t warm[$];
  for (int unsigned i = 0; i < 8; i++) warm.push_back(line_at(i, 0));
  u_l2.set_fixed_latency(10);
  foreach (warm[i]) void'(send_load(0, warm[i]));
  wait_quiet();

  u_l2.set_fixed_latency(40);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  errors_before            = u_ref.error_responses;
  u_l2.inject_overcredit(2);
  for (int unsigned round = 0; round < 10 && u_l2.overcredit_pending(); round++) begin
    u_coal.set_backpressure(0, round % 3 == 2 ? 0 : 1000, 0, 0);
    for (int unsigned i = 0; i < misses - (round % 2) * misses / 2; i++) begin
      void'(send_load(i % Waves, fresh_line()));
    end
    start = u_ref.cycle;
    for (int unsigned n = 0; u_l2.overcredit_pending() && u_ref.cycle - start < 2000; n++) begin
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_store(n % Waves, warm[n%(round%4 < 2 ? warm.size() : 2)],
                       lane_bytes(lane_mask_t'($urandom()) | 1)));
    end
    u_coal.set_backpressure(0, 0, 0, 0);
    wait_quiet();
  end
  u_ref.allow_load_error = 0;
  $display("%0d beats beyond the credits, %0d load responses with error",
           u_l2.overcredits_injected, u_ref.error_responses - errors_before);
  if (u_l2.overcredits_injected == 0) begin
    u_ref.fail("the L2 never ran out of real credits, so no beat went beyond them");
  end else begin
    link_check_beyond(errors_before);
  end
  u_ref.strict_load_errors = 0;

  // clean bursts afterwards
  errors_before = u_ref.error_responses;
  u_l2.set_random_latency(5, 60);
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned i = 0; i < 96; i++) void'(send_load(i % Waves, fresh_line()));
    wait_quiet();
  end
  if (u_ref.error_responses != errors_before) u_ref.fail("a later burst saw load errors");
endtask

// streaming misses: response-link data beats per cycle at the fixed L2 latency
task automatic test_stream_miss();
  int unsigned lines = Large ? 3000 : 1500;
  longint start_cycle;
  longint start_beats;
  real rate;
  u_l2.set_fixed_latency(StreamLatency);
  for (int unsigned i = 0; i < lines; i++) begin
    while (u_coal.queued() > 8) @(posedge clk);
    void'(send_load(i % Waves, fresh_line()));
    if (i == lines / 4) begin
      start_cycle = u_ref.cycle;
      start_beats = u_ref.rsp_data_beats;
    end
  end
  rate = real'(u_ref.rsp_data_beats - start_beats) / real'(u_ref.cycle - start_cycle);
  wait_quiet();
  figure("stream_miss_beats_per_cycle", rate, StreamTarget);
endtask

// hitting load stream: line accesses per cycle over HitRequests warm loads
task automatic test_hit_stream();
  line_addr_t warm[$];
  longint first_cycle;
  longint last_cycle;
  longint unsigned first_id;
  real rate;
  for (int unsigned set = 0; set < Sets; set++) begin
    for (int unsigned way = 0; way < Ways / 2; way++) warm.push_back(line_at(set, way));
  end
  u_l2.set_fixed_latency(20);
  foreach (warm[i]) void'(send_load(i % Waves, warm[i]));
  wait_quiet();
  first_id = u_coal.accepted + 1;
  for (int unsigned n = 0; n < HitRequests; n++) begin
    while (u_coal.queued() > 8) @(posedge clk);
    void'(send_load(
        n % Waves, warm[n%warm.size()], n % 3 == 0 ? '1 : lane_bytes(lane_mask_t'($urandom()))
    ));
    if (n == 0) begin
      wait_accepted(first_id);
      first_cycle = u_ref.cycle;
    end
  end
  wait_accepted(first_id + HitRequests - 1);
  last_cycle = u_ref.cycle;
  rate = real'(HitRequests - 1) / real'(last_cycle - first_cycle);
  wait_quiet();
  figure("hit_stream_accesses_per_cycle", rate, HitTarget);
endtask

// store stream: front-side handshakes per cycle of single-lane stores to a few lines
localparam int unsigned StoreWarmup = 200;
localparam int unsigned StoreMeasured = 2400;
localparam int unsigned StoreShapes = 4;
localparam int unsigned StoreWcEntries = al1_cfg_pkg::WcEntries;

bit store_window = 1'b0;
longint store_window_cycles = 0;
longint store_window_stores = 0;
longint store_window_gaps = 0;
line_addr_t store_lines[$];

always @(posedge clk) begin
  if (store_window) begin
    store_window_cycles++;
    if (req_valid && req_ready) store_window_stores++;
    if (!req_valid) store_window_gaps++;
  end
end

task automatic store_stream_shape(int unsigned line_count, output real rate);
  line_addr_t lines[$];
  longint unsigned start_id = u_coal.accepted + StoreWarmup;
  int unsigned n = 0;
  bit done = 1'b0;
  for (int unsigned i = 0; i < line_count; i++) lines.push_back(fresh_line());
  store_window_cycles = 0;
  store_window_stores = 0;
  store_window_gaps = 0;

  // The queue is topped up after every edge, so a store is offered in every cycle of the window.
  do begin
    while (u_coal.queued() < 12) begin
      byte_mask_t lane = lane_bytes(lane_mask_t'(1) << ((n / line_count) % LineWords));
      void'(send_store(n % Waves, lines[n%line_count], lane));
      n++;
    end
    @(posedge clk);
    if (store_window && store_window_stores >= StoreMeasured) begin
      store_window = 1'b0;
      done = 1'b1;
    end else if (!store_window && u_coal.accepted >= start_id) begin
      store_window = 1'b1;
    end
  end while (!done);

  rate = real'(store_window_stores) / real'(store_window_cycles);
  if (store_window_gaps != 0) begin
    u_ref.fail($sformatf("store stream on %0d lines: no store offered in %0d cycles of the window",
                         line_count, store_window_gaps));
  end

  // close every entry before the next shape
  wait_quiet();
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
  wait_quiet();
  foreach (lines[i]) store_lines.push_back(lines[i]);
endtask

task automatic test_store_stream();
  int unsigned shapes[StoreShapes] = '{2, StoreWcEntries - 1, StoreWcEntries, 2 * StoreWcEntries};
  real rates[StoreShapes];
  int unsigned stores_before = store_count;
  longint start;
  bit met = 1'b1;
  u_l2.set_fixed_latency(4);
  u_l2.set_credit_delay(0, 0);

  for (int unsigned s = 0; s < StoreShapes; s++) begin
    store_stream_shape(shapes[s], rates[s]);
    $display("store stream on %0d lines: %0d stores in %0d cycles", shapes[s], store_window_stores,
             store_window_cycles);
    met &= show_figure($sformatf("store_stream_%0d_lines_requests_per_cycle", shapes[s]), rates[s],
                       HitTarget);
  end

  // every store at the L2 before the rates are judged
  start = u_ref.cycle;
  while (!u_l2.idle() && u_ref.cycle - start < 5000) @(posedge clk);
  if (u_ref.unperformed_stores() != 0) begin
    u_ref.fail($sformatf("%0d stores of the stream never reached L2", u_ref.unperformed_stores()));
  end
  foreach (store_lines[i]) u_ref.check_final_line(store_lines[i], u_l2.peek(store_lines[i]));
  $display("store stream: %0d stores on %0d lines checked at the L2", store_count - stores_before,
           store_lines.size());
  if (!met) u_ref.fail("a store stream ran below the target rate");
endtask

// acquire latency among misses, fills and a burst of release completions
task automatic test_acquire_latency();
  u_l2.set_fixed_latency(20);
  for (int unsigned i = 0; i < 400; i++) begin
    while (u_coal.queued() > 4) @(posedge clk);
    void'(send_load(i % Waves, fresh_line()));
    void'(send_acquire((i + 1) % Waves, scope_e'(i % 3)));
    if (i % 7 == 0) void'(send_acquire((i + 2) % Waves, SCOPE_DEV));
  end
  wait_quiet();
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
  void'(send_acquire(0));
  void'(send_acquire(1, SCOPE_SYS));
  wait_quiet();
  $display("acquire latency measured on %0d acquires", u_ref.acq_checked);
  figure("acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// Each test runs in a process of its own, started once reset is done. Dispatching every test
// from one process would inline all of them into one function, which the C++ compiler builds
// slowly and in many gigabytes.
`define TB_TEST(name, call) \
  initial begin \
    wait (test_go); \
    if (test_name == name) begin \
      test_known = 1'b1; \
      call; \
      finish_test(); \
    end \
  end

`TB_TEST("smoke", test_smoke())
`TB_TEST("random_mix", test_random_mix(0))
`TB_TEST("random_mix_wide", test_random_mix(1))
`TB_TEST("dr1_store_fill", test_dr1())
`TB_TEST("dr2_pairs", test_dr2())
`TB_TEST("dr3_release", test_dr3())
`TB_TEST("dr10_illegal", test_dr10())
`TB_TEST("leader_wave", test_leader_wave())
`TB_TEST("evict_race", test_evict_race())
`TB_TEST("evict_race_timed", test_evict_race_timed())
`TB_TEST("rel_lane_stall", test_rel_lane_stall())
`TB_TEST("sys_release_order", test_sys_release_order())
`TB_TEST("overcredit", test_overcredit())
`TB_TEST("stream_miss", test_stream_miss())
`TB_TEST("hit_stream", test_hit_stream())
`TB_TEST("store_stream", test_store_stream())
`TB_TEST("acquire_latency", test_acquire_latency())

`include "tb_tests_epoch.svh"
`include "tb_tests_regs.svh"
`include "tb_tests_atomic.svh"
`include "tb_tests_cover.svh"
`include "tb_tests_release.svh"
`include "tb_tests_corner.svh"
`include "tb_tests_wc.svh"
`include "tb_tests_amoerr.svh"
`include "tb_tests_remote.svh"
`include "tb_tests_werr.svh"
`include "tb_tests_reset.svh"

initial begin
  rst_n = 1'b1;
  if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  foreach (acq_pushed[w]) acq_pushed[w] = 0;
  $display("test %s seed %0d build %s", test_name, seed, Large ? "large" : "small");
  if (test_name == "reset_short") reset_short_power_up();
  else if (test_name == "reset_pulse") reset_pulse_power_up();
  else do_reset();
  test_go = 1'b1;

  @(posedge clk);
  if (!test_known) begin
    u_ref.fail($sformatf("unknown test %s", test_name));
    $fatal(1, "TEST FAILED");
  end
end
