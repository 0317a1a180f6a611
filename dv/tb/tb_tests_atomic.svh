// atomic tests, included in the body of tb_top after the common tests

localparam logic [ApbAddrW-1:0] AtomicTimeoutAddr = 12'h014;
localparam logic [ApbAddrW-1:0] AtomicCntLanesAddr = 12'h05c;
localparam logic [ApbAddrW-1:0] AtomicCntReduceAddr = 12'h060;
localparam int unsigned AtomicHotRatio = 8;

// operand helpers
function automatic logic [63:0] edge_value(bit wide);
  logic [63:0] narrow[7] = '{
      64'h0,
      64'h1,
      64'h7fff_ffff,
      64'h8000_0000,
      64'hffff_ffff,
      64'h8000_0001,
      64'hffff_fffe
  };
  logic [63:0] broad[9] = '{
      64'h0,
      64'h1,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'hffff_ffff_ffff_ffff,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h8000_0000_0000_0001,
      64'hffff_ffff_8000_0000
  };
  if (wide) return broad[$urandom_range(8, 0)];
  return narrow[$urandom_range(6, 0)];
endfunction

function automatic logic [63:0] edge_pair();
  logic [63:0] low = edge_value(1'b0);
  logic [63:0] high = edge_value(1'b0);
  return {high[31:0], low[31:0]};
endfunction

// half the elements get an edge value, the rest random bits
function automatic line_data_t atomic_operands(bit wide);
  line_data_t data;
  for (int unsigned e = 0; e < LineBytes / 8; e++) begin
    if ($urandom_range(1, 0) == 0) begin
      data[64*e+:64] = wide ? edge_value(1'b1) : edge_pair();
    end else begin
      data[64*e+:64] = {$urandom(), $urandom()};
    end
  end
  return data;
endfunction

// a few lanes, often a single one
function automatic lane_mask_t sparse_lanes();
  lane_mask_t  lanes = '0;
  int unsigned count = $urandom_range(3, 0) == 0 ? 1 : $urandom_range(6, 1);
  for (int unsigned i = 0; i < count; i++) lanes[$urandom_range(LineWords-1, 0)] = 1'b1;
  return lanes;
endfunction

// a legal atomic mask: whole words, or whole aligned pairs at 64 bits
function automatic byte_mask_t atomic_mask(bit wide, lane_mask_t lanes);
  if (wide) begin
    for (int unsigned k = 0; k < LineWords; k += 2) begin
      if (lanes[k] || lanes[k+1]) lanes[k+:2] = 2'b11;
    end
  end
  return lane_bytes(lanes);
endfunction

function automatic int unsigned lane_count(byte_mask_t mask);
  return $countones(lanes_of(mask));
endfunction

function automatic req_t atomic_req(int unsigned wave, line_addr_t line, byte_mask_t mask,
                                    amo_e amo, bit wide, bit ret, scope_e scope,
                                    line_data_t operands);
  req_t r;
  r = '0;
  r.op = OP_ATOMIC;
  r.wave = wave_t'(wave);
  r.line = line;
  r.mask = mask;
  r.scope = scope;
  r.data = operands;
  r.amo = amo;
  r.amo_wide = wide;
  r.amo_return = ret;
  return r;
endfunction

function automatic longint unsigned send_atomic(int unsigned wave, line_addr_t line,
                                                byte_mask_t mask, amo_e amo, bit wide, bit ret,
                                                scope_e scope, line_data_t operands);
  return issue(atomic_req(wave, line, mask, amo, wide, ret, scope, operands));
endfunction

function automatic longint unsigned send_reduce(
    int unsigned wave, line_addr_t line, byte_mask_t mask, amo_e amo = AMO_ADD, bit wide = 0);
  return send_atomic(wave, line, mask, amo, wide, 1'b0, SCOPE_DEV, atomic_operands(wide));
endfunction

// a store with the given bytes, used to plant edge values
function automatic longint unsigned send_store_data(int unsigned wave, line_addr_t line,
                                                    byte_mask_t mask, line_data_t data);
  req_t r = make_req(OP_STORE, wave, line, mask, SCOPE_DEV);
  r.data = data;
  return issue(r);
endfunction

function automatic line_data_t edge_line();
  line_data_t data;
  for (int unsigned e = 0; e < LineBytes / 8; e++) begin
    data[64*e+:64] = e % 2 == 0 ? edge_value(1'b1) : edge_pair();
  end
  return data;
endfunction

// register port
task automatic atomic_apb(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata);
  @(negedge clk);
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = write;
  apb_paddr = addr;
  apb_pwdata = wdata;
  @(negedge clk);
  apb_penable = 1'b1;
  @(posedge clk);
  while (!apb_pready) @(posedge clk);
  rdata = apb_prdata;
  if (apb_pslverr) u_ref.fail($sformatf("register access to %h ended with an error", addr));
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
endtask

task automatic set_cmb_timeout(int unsigned cycles);
  logic [31:0] value;
  atomic_apb(1'b0, AtomicTimeoutAddr, '0, value);
  atomic_apb(1'b1, AtomicTimeoutAddr, {16'(cycles), value[15:0]}, value);
endtask

// every wave released and the L2 idle, so every reduction message has been counted
task automatic drain_all();
  longint start;
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
  wait_quiet();
  start = u_ref.cycle;
  while (!u_l2.idle() && u_ref.cycle - start < 5000) @(posedge clk);
  if (!u_l2.idle()) u_ref.fail("L2 model not idle after releasing every wave");
endtask

// the counters agree with the link
task automatic check_atomic_counters();
  logic [31:0] lanes;
  logic [31:0] reduces;
  atomic_apb(1'b0, AtomicCntLanesAddr, '0, lanes);
  atomic_apb(1'b0, AtomicCntReduceAddr, '0, reduces);
  $display("CNT_LANES %0d, CNT_REDUCE %0d, REDUCE messages %0d, reduction lane operations %0d",
           lanes, reduces, u_ref.reduce_msgs, u_ref.reduce_lane_ops);
  if (reduces != u_ref.reduce_msgs) begin
    u_ref.fail(
        $sformatf(
        "CNT_REDUCE reads %0d, the link carried %0d REDUCE messages", reduces, u_ref.reduce_msgs));
  end
  // each message carries the lanes of its opening request, between 1 and LineWords of them
  if (lanes > u_ref.reduce_lane_ops ||
      longint'(lanes) < longint'(u_ref.reduce_lane_ops) - longint'(LineWords * reduces)) begin
    u_ref.fail($sformatf(
               "CNT_LANES reads %0d for %0d lane operations in %0d messages",
               lanes,
               u_ref.reduce_lane_ops,
               reduces
               ));
  end
endtask

// remote units: reductions, and writes where allowed, on the given lines until stopped
bit atomic_remote_run = 1'b0;

task automatic atomic_remote_unit(line_addr_t pool[$], bit any_op, int unsigned gap);
  while (atomic_remote_run) begin
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    bit wide = any_op && $urandom_range(3, 0) == 0;
    if (any_op && $urandom_range(2, 0) == 0) begin
      byte_mask_t mask = lane_bytes(sparse_lanes());
      if ($urandom_range(1, 0) == 0) mask = byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      remote(l, mask, random_line());
    end else if (any_op) begin
      remote_reduce(l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)), wide,
                    atomic_operands(wide));
    end else begin
      remote_reduce(l, lane_bytes(sparse_lanes()), AMO_ADD, 1'b0, random_line());
    end
    wait_cycles($urandom_range(gap, 0));
  end
endtask

// hot counter: every wave adds to one line with sparse lane masks
task automatic atomic_hot_stream(line_addr_t l, int unsigned waves_used, int unsigned requests,
                                 bit with_releases, output int unsigned lane_ops,
                                 output int unsigned releases);
  lane_ops = 0;
  releases = 0;
  for (int unsigned n = 0; n < requests; n++) begin
    byte_mask_t mask = lane_bytes(sparse_lanes());
    while (u_coal.queued() > 4) @(posedge clk);
    void'(send_atomic(
        $urandom_range(waves_used - 1, 0), l, mask, AMO_ADD, 1'b0, 1'b0, SCOPE_DEV, random_line()
    ));
    lane_ops += lane_count(mask);
    if (with_releases && $urandom_range(11, 0) == 0) begin
      void'(send_release(
          $urandom_range(waves_used - 1, 0), $urandom_range(3, 0) == 0 ? SCOPE_SYS : SCOPE_DEV
      ));
      releases++;
    end
    if (with_releases && $urandom_range(99, 0) == 0)
      void'(send_load($urandom_range(waves_used - 1, 0), l));
  end
endtask

task automatic test_atomic_hot_counter(bit with_releases, bit with_remote = 1'b0);
  line_addr_t l = fresh_line();
  line_addr_t hot[$];
  int unsigned waves_used = Waves < 32 ? Waves : 32;
  int unsigned requests = Large ? 4000 : 2000;
  int unsigned lane_ops = 0;
  int unsigned releases = 0;
  int unsigned messages;
  real ratio;
  u_l2.set_random_latency(10, 40);
  u_l2.set_credit_delay(0, 2);

  // resident first, so the first reduction has a copy to invalidate
  void'(send_load(0, l));
  wait_quiet();
  if (with_remote) begin
    // two remote units add to the same words while the waves do
    hot.push_back(l);
    atomic_remote_run = 1'b1;
    fork
      begin
        atomic_hot_stream(l, waves_used, requests, with_releases, lane_ops, releases);
        atomic_remote_run = 1'b0;
      end
      atomic_remote_unit(hot, 1'b0, 6);
      atomic_remote_unit(hot, 1'b0, 6);
    join
  end else begin
    atomic_hot_stream(l, waves_used, requests, with_releases, lane_ops, releases);
  end
  drain_all();
  messages = u_ref.reduce_msgs_line.exists(l) ? u_ref.reduce_msgs_line[l] : 0;
  if (messages == 0) u_ref.fail("no REDUCE message reached the link");
  ratio = real'(lane_ops) / real'(messages == 0 ? 1 : messages);
  $display("%0d lane operations in %0d requests, %0d releases, %0d REDUCE messages", lane_ops,
           requests, releases, messages);
  if (with_releases) $display("lane operations per REDUCE message with releases: %0.3f", ratio);
  else if (with_remote) figure("hot_counter_remote_lane_ops_per_message", ratio, real'(AtomicHotRatio));
  else figure("hot_counter_lane_ops_per_message", ratio, real'(AtomicHotRatio));
  if (with_remote) begin
    $display("%0d remote reductions, %0d of them met pending reductions of this block",
             u_ref.remote_ops_applied, u_ref.remote_met_pending);
    if (u_ref.remote_met_pending == 0)
      u_ref.fail("no remote reduction reached L2 while reductions of this block were pending");
  end
  check_atomic_counters();
endtask

// a load to a word that still has a pending combined reduction, from the same and another wave
task automatic test_atomic_load_pending();
  u_l2.set_fixed_latency(20);
  for (int unsigned variant = 0; variant < 8; variant++) begin
    for (int unsigned delay = 0; delay < 24; delay += (delay < 8 ? 1 : 4)) begin
      line_addr_t l = fresh_line();
      bit wide = variant[2];
      int unsigned other = variant[0] ? 1 : 0;
      longint unsigned id;
      if (variant[1]) begin
        void'(send_load(2, l));
        wait_quiet();
      end
      // two merges into one entry, then the load
      void'(send_reduce(0, l, atomic_mask(wide, 32'h0000_0003), AMO_ADD, wide));
      id = send_reduce(3, l, atomic_mask(wide, 32'h0000_0011), AMO_ADD, wide);
      wait_accepted(id);
      wait_cycles(delay);
      if (u_ref.reduce_msgs_line.exists(l)) begin
        u_ref.fail($sformatf("the reductions to line %h left before the load was sent", l));
      end
      void'(send_load(other, l, lane_bytes(32'h0000_0001)));
      void'(send_load(1 - other, l));
      void'(send_reduce(0, l, atomic_mask(wide, 32'h0000_0001), AMO_XOR, wide));
      void'(send_load(2, l, lane_bytes(32'h0000_0013)));
      wait_quiet();
    end
  end
  drain_all();
endtask

// DR-1: reduction and workgroup atomic to a line whose fill is in flight
task automatic test_atomic_dr1();
  u_l2.set_fixed_latency(30);
  for (int unsigned kind = 0; kind < 3; kind++) begin
    for (int unsigned variant = 0; variant < 2; variant++) begin
      for (int unsigned delay = 0; delay < 40; delay += (delay < 6 ? 1 : 3)) begin
        line_addr_t l = fresh_line();
        byte_mask_t mask = lane_bytes(32'h0000_0f03);
        longint unsigned id;
        if (variant == 1) begin
          // resident, and stale for wave 2 only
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
        if (kind == 0) void'(send_reduce(1, l, mask));
        else void'(send_atomic(1, l, mask, AMO_ADD, 1'b0, kind == 2, SCOPE_WG, atomic_operands(0)));
        void'(send_load(1, l));
        void'(send_load(2, l));
        void'(send_load(0, l));
        wait_quiet();
        // a second operation on the value the first one left
        void'(send_atomic(5 % Waves, l, mask, AMO_ADD, 1'b0, 1'b1, SCOPE_WG, atomic_operands(0)));
        void'(send_load(5 % Waves, l));
        wait_quiet();
      end
    end
  end
  drain_all();
endtask

// DR-4: a workgroup atomic that hits, followed at once by a release, on an idle link
task automatic test_atomic_dr4();
  u_l2.set_fixed_latency(3);
  for (int unsigned amo = 0; amo < 8; amo++) begin
    for (int unsigned flags = 0; flags < 4; flags++) begin
      line_addr_t l = fresh_line();
      bit wide = flags[0];
      bit ret = flags[1];
      void'(send_load(0, l));
      wait_quiet();
      wait_cycles(10);
      void'(send_atomic(
          0,
          l,
          atomic_mask(
              wide, lane_mask_t'($urandom()) | 32'h1
          ),
          amo_e'(amo),
          wide,
          ret,
          SCOPE_WG,
          atomic_operands(
              wide)
      ));
      void'(send_release(0));
      wait_quiet();
      void'(send_acquire(1));
      void'(send_load(1, l));
      wait_quiet();
      // the same with the release from another wave and a store joining the line
      wait_cycles(10);
      void'(send_atomic(
          0,
          l,
          atomic_mask(
              wide, 32'h8000_0001
          ),
          amo_e'(amo),
          wide,
          ret,
          SCOPE_WG,
          atomic_operands(
              wide)
      ));
      void'(send_store(0, l, lane_bytes(32'h0000_0100)));
      void'(send_release(0));
      void'(send_release(1));
      wait_quiet();
    end
  end
  // every atomic hit a resident line, so all of them ran in place
  if (u_ref.reduce_msgs != 0 || u_ref.atomic_msgs != 0) begin
    u_ref.fail($sformatf(
               "%0d REDUCE and %0d ATOMIC messages from workgroup atomics that hit",
               u_ref.reduce_msgs,
               u_ref.atomic_msgs
               ));
  end
  drain_all();
endtask

// DR-6: store and reduction to one line back to back, in both orders
task automatic test_atomic_store_reduce();
  u_l2.set_random_latency(5, 30);
  for (int unsigned variant = 0; variant < 16; variant++) begin
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t l = fresh_line();
      bit reduce_first = variant[0];
      int unsigned second_wave = variant[1] ? 1 : 0;
      lane_mask_t store_lanes = variant[2] ? 32'h0000_00ff : 32'h0000_ff00;
      bit resident = variant[3];
      if (resident) begin
        void'(send_load(2, l));
        wait_quiet();
      end
      if (reduce_first) begin
        void'(send_reduce(0, l, lane_bytes(32'h0000_0f0f)));
        void'(send_store(second_wave, l, lane_bytes(store_lanes)));
      end else begin
        void'(send_store(0, l, lane_bytes(store_lanes)));
        void'(send_reduce(second_wave, l, lane_bytes(32'h0000_0f0f)));
      end
      void'(send_reduce(0, l, lane_bytes(32'h0000_00f0), AMO_ADD));
      if (round % 2 == 1) void'(send_release(0));
      void'(send_load(0, l));
      void'(send_load(1, l));
      wait_quiet();
    end
  end
  drain_all();
endtask

// DR-13: one merge per cycle while entries close on a short timeout and drain
task automatic test_atomic_dr13();
  line_addr_t l = fresh_line();
  int unsigned requests = 1200;
  longint first_cycle;
  longint last_cycle;
  longint unsigned first_id;
  real rate;
  u_l2.set_random_latency(10, 30);
  u_l2.set_credit_delay(0, 1);
  for (int unsigned phase = 0; phase < 3; phase++) begin
    amo_e amo = phase == 0 ? AMO_ADD : (phase == 1 ? AMO_UMAX : AMO_XOR);
    set_cmb_timeout(phase == 2 ? 3 : 8);
    first_id = u_coal.accepted + 1;
    for (int unsigned n = 0; n < requests; n++) begin
      byte_mask_t mask = lane_bytes(sparse_lanes());
      while (u_coal.queued() > 8) @(posedge clk);
      void'(send_atomic(n % Waves, l, mask, amo, 1'b0, 1'b0, SCOPE_DEV, random_line()));
      if (n == 0) begin
        wait_accepted(first_id);
        first_cycle = u_ref.cycle;
      end
    end
    wait_accepted(first_id + requests - 1);
    last_cycle = u_ref.cycle;
    rate = real'(requests - 1) / real'(last_cycle - first_cycle);
    figure($sformatf("dr13_merges_per_cycle_%0d", phase), rate, 0.9);
    drain_all();
  end
  check_atomic_counters();
endtask

// returning atomics of every opcode, width and scope, then a random stream, in per-wave order
task automatic test_atomic_return();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 4; i++) pool.push_back(fresh_line());
  u_l2.set_random_latency(4, 40);

  // edge values in every word first
  foreach (pool[i]) void'(send_store_data(0, pool[i], '1, edge_line()));
  void'(send_release(0));
  wait_quiet();

  for (int unsigned scope = 0; scope < 3; scope++) begin
    for (int unsigned amo = 0; amo < 8; amo++) begin
      for (int unsigned wide = 0; wide < 2; wide++) begin
        line_addr_t  l = pool[(amo+scope)%pool.size()];
        int unsigned w = (amo * 2 + wide) % Waves;
        if (scope == 0 && amo % 2 == 0) void'(send_load(w, l));
        void'(send_atomic(
            w,
            l,
            atomic_mask(
                wide, lane_mask_t'($urandom()) | 32'h3
            ),
            amo_e'(amo),
            wide,
            1'b1,
            scope_e'(scope),
            atomic_operands(
                wide)
        ));
      end
    end
    wait_quiet();
  end

  u_coal.set_backpressure(100, 200, 0, 100);
  for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    int unsigned kind = $urandom_range(99, 0);
    bit wide = $urandom_range(1, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 50) begin
      void'(send_atomic(
          w,
          l,
          atomic_mask(
              wide, sparse_lanes()
          ),
          amo_e'($urandom_range(
              7, 0
          )),
          wide,
          1'b1,
          scope_e'($urandom_range(
              2, 0
          )),
          atomic_operands(
              wide)
      ));
    end else if (kind < 65) begin
      void'(send_load(w, l, random_mask()));
    end else if (kind < 75) begin
      // store values must not repeat, or the model cannot tell which store a write carried
      void'(send_store(w, l, atomic_mask(wide, sparse_lanes())));
    end else if (kind < 85) begin
      void'(send_atomic(
          w,
          l,
          atomic_mask(
              wide, sparse_lanes()
          ),
          amo_e'($urandom_range(
              7, 0
          )),
          wide,
          1'b0,
          scope_e'($urandom_range(
              2, 0
          )),
          atomic_operands(
              wide)
      ));
    end else if (kind < 92) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end
  end
  wait_quiet();
  u_coal.set_backpressure(0, 0, 0, 0);
  drain_all();
endtask

// illegal atomics: opcodes 8 to 15, masks that are not whole words or whole pairs
task automatic test_atomic_illegal();
  line_addr_t l = fresh_line();
  u_l2.set_fixed_latency(10);
  void'(send_load(0, l));
  wait_quiet();
  for (int unsigned n = 0; n < 48; n++) begin
    req_t r;
    int unsigned kind = n % 3;
    bit wide = kind == 2 ? 1'b1 : n[3];
    byte_mask_t mask = atomic_mask(wide, sparse_lanes());
    amo_e amo = amo_e'($urandom_range(7, 0));
    if (kind == 0) amo = amo_e'(8 + $urandom_range(7, 0));
    else if (kind == 1) mask[4*$urandom_range(LineWords-1, 0)+$urandom_range(3, 0)] ^= 1'b1;
    else begin
      lane_mask_t lanes = '0;
      lanes[2*$urandom_range(LineWords/2-1, 0)+$urandom_range(1, 0)] = 1'b1;
      mask = lane_bytes(lanes);
    end
    r = atomic_req(n % Waves, l, mask, amo, wide, n[4], scope_e'(n % 3), atomic_operands(wide));
    if (!u_ref.illegal(r))
      u_ref.fail("the test built a legal atomic where it meant an illegal one");
    void'(issue(r));
    void'(send_load((n + 1) % Waves, l));
    wait_quiet();
  end
  drain_all();
endtask

// random atomics, stores, loads, acquires and releases over a few lines, no remote writers
task automatic test_atomic_random();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < Ways + 1; i++) pool.push_back(line_at(6, 8 + i));
  pool.push_back(line_at(7, 8));
  u_l2.set_random_latency(2, 60);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_rsp_gap_rate(100);
  set_cmb_timeout($urandom_range(40, 4));
  for (int unsigned n = 0; n < (Large ? 5000 : 3000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    int unsigned kind = $urandom_range(99, 0);
    bit wide = $urandom_range(3, 0) == 0;
    if (n % 1000 == 0) begin
      int unsigned phase = (n / 1000) % 3;
      u_coal.set_backpressure(phase == 0 ? 0 : 150, phase == 1 ? 300 : 50, phase == 2 ? 300 : 0,
                              phase == 1 ? 300 : 100);
    end
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 30) begin
      void'(send_atomic(
          w,
          l,
          atomic_mask(
              wide, sparse_lanes()
          ),
          amo_e'($urandom_range(
              7, 0
          )),
          wide,
          1'b0,
          $urandom_range(
              3, 0
          ) == 0 ? SCOPE_WG : SCOPE_DEV,
          atomic_operands(
              wide)
      ));
    end else if (kind < 40) begin
      void'(send_atomic(
          w,
          l,
          atomic_mask(
              wide, sparse_lanes()
          ),
          amo_e'($urandom_range(
              7, 0
          )),
          wide,
          1'b1,
          scope_e'($urandom_range(
              2, 0
          )),
          atomic_operands(
              wide)
      ));
    end else if (kind < 65) begin
      void'(send_load(w, l, random_mask(), $urandom_range(19, 0) == 0 ? SCOPE_SYS : SCOPE_DEV));
    end else if (kind < 82) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 89) begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 96) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      wait_cycles($urandom_range(20, 1));
    end
  end
  wait_quiet();
  u_coal.set_backpressure(0, 0, 0, 0);
  drain_all();
endtask

// Random atomics with remote units writing and reducing the same lines. Workgroup atomics stay on
// lines of their own, because one performed in place works on the L1 copy, which need not hold
// the remote operations. No-return atomics on the shared lines add or xor random operands: an
// idempotent operation combined into one message or the next gives the same value until a remote
// operation lands between the two, and the model then could not tell which message took it.
task automatic test_atomic_random_remote();
  line_addr_t shared[$];
  line_addr_t own[$];
  for (int unsigned i = 0; i < Ways + 1; i++) shared.push_back(line_at(6, 8 + i));
  shared.push_back(line_at(7, 8));
  for (int unsigned i = 0; i < 2; i++) own.push_back(line_at(7, 9 + i));
  u_l2.set_random_latency(2, 60);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_rsp_gap_rate(100);
  set_cmb_timeout($urandom_range(40, 4));
  atomic_remote_run = 1'b1;
  fork
    begin
      for (int unsigned n = 0; n < (Large ? 5000 : 3000); n++) begin
        int unsigned w = $urandom_range(Waves - 1, 0);
        bit is_own = $urandom_range(3, 0) == 0;
        line_addr_t l = is_own ? own[$urandom_range(own.size()-1, 0)] :
            shared[$urandom_range(shared.size()-1, 0)];
        int unsigned kind = $urandom_range(99, 0);
        bit wide = $urandom_range(3, 0) == 0;
        scope_e scope = scope_e'($urandom_range(2, is_own ? 0 : 1));
        if (n % 1000 == 0) begin
          int unsigned phase = (n / 1000) % 3;
          u_coal.set_backpressure(phase == 0 ? 0 : 150, phase == 1 ? 300 : 50,
                                  phase == 2 ? 300 : 0, phase == 1 ? 300 : 100);
        end
        while (u_coal.queued() > 3) @(posedge clk);
        if (kind < 40) begin
          bit ret = kind >= 28;
          amo_e amo = amo_e'($urandom_range(7, 0));
          line_data_t operands = atomic_operands(wide);
          if (!ret && !is_own) begin
            amo = $urandom_range(1, 0) ? AMO_ADD : AMO_XOR;
            operands = random_line();
          end
          void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo, wide, ret, scope,
                            operands));
        end else if (kind < 65) begin
          void'(send_load(w, l, random_mask(), $urandom_range(19, 0) == 0 ? SCOPE_SYS : SCOPE_DEV));
        end else if (kind < 80) begin
          void'(send_store(w, l, random_mask()));
        end else if (kind < 87) begin
          void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
        end else if (kind < 95) begin
          void'(send_release(w, scope_e'($urandom_range(2, 0))));
        end else begin
          wait_cycles($urandom_range(20, 1));
        end
      end
      wait_quiet();
      atomic_remote_run = 1'b0;
    end
    atomic_remote_unit(shared, 1'b1, 16);
    atomic_remote_unit(shared, 1'b1, 16);
  join
  u_coal.set_backpressure(0, 0, 0, 0);
  drain_all();
  $display("%0d remote operations, %0d of them met pending atomics of this block",
           u_ref.remote_ops_applied, u_ref.remote_met_pending);
  if (u_ref.remote_met_pending == 0)
    u_ref.fail("no remote operation reached L2 while atomics of this block were pending");
endtask

// returning atomics answered with a data error, with loads and atomics of the wave behind them
task automatic test_atomic_ret_error();
  line_addr_t pool[$];
  int unsigned errors_before;
  int unsigned injected_before;
  for (int unsigned i = 0; i < 4; i++) pool.push_back(fresh_line());
  u_l2.set_random_latency(4, 40);
  u_l2.set_error_kinds(8'(1 << LINK_ATOMIC));

  for (int unsigned round = 0; round < 16; round++) begin
    int unsigned w = round % Waves;
    line_addr_t x = pool[round%pool.size()];
    line_addr_t y = pool[(round+1)%pool.size()];
    bit wide = round[2];
    scope_e scope = round[0] ? SCOPE_SYS : SCOPE_DEV;
    if (round % 4 == 3) begin
      void'(send_load(w, x));
      wait_quiet();
    end
    errors_before = u_ref.error_responses;
    injected_before = u_l2.read_errors_injected;
    u_l2.set_read_error_rate(1000);
    void'(send_atomic(w, x, atomic_mask(wide, sparse_lanes()), amo_e'(round % 8), wide, 1'b1,
                      scope, atomic_operands(wide)));
    void'(send_load(w, x, lane_bytes(sparse_lanes())));
    void'(send_atomic(w, y, atomic_mask(wide, sparse_lanes()), AMO_ADD, wide, 1'b1, SCOPE_DEV,
                      atomic_operands(wide)));
    void'(send_load(w, y, random_mask()));
    void'(send_reduce((w + 1) % Waves, x, lane_bytes(sparse_lanes())));
    void'(send_load(w, x, random_mask()));
    wait_quiet();
    if (u_l2.read_errors_injected - injected_before != 2 ||
        u_ref.error_responses - errors_before != 2) begin
      u_ref.fail($sformatf("round %0d: %0d atomic errors injected, %0d responses with error",
                           round, u_l2.read_errors_injected - injected_before,
                           u_ref.error_responses - errors_before));
    end

    // the same lines without errors see none of the failed operations
    u_l2.set_read_error_rate(0);
    void'(send_atomic(w, x, atomic_mask(wide, sparse_lanes()), AMO_ADD, wide, 1'b1, scope,
                      atomic_operands(wide)));
    void'(send_load(w, x));
    void'(send_release(w));
    void'(send_load((w + 1) % Waves, y));
    wait_quiet();
  end

  // A workgroup atomic that misses behind a store and leaves the stored words unchanged fits the
  // store's write message as well as its own atomic message, which fails.
  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned w = (round + 3) % Waves;
    line_addr_t x = pool[round%pool.size()];
    bit wide = round[0];
    bit use_and = round[1];
    int unsigned atomics_before = u_ref.atomic_msgs;
    line_data_t keep = '0;
    if (use_and) keep = '1;
    errors_before = u_ref.error_responses;
    injected_before = u_l2.read_errors_injected;
    u_l2.set_read_error_rate(round[2] ? 1000 : 0);
    void'(send_reduce(w, x, lane_bytes(sparse_lanes())));
    void'(send_store(w, x));
    void'(send_atomic(w, x, atomic_mask(wide, sparse_lanes()), use_and ? AMO_AND : AMO_UMAX,
                      wide, 1'b1, SCOPE_WG, keep));
    void'(send_load(w, x));
    void'(send_release(w));
    wait_quiet();
    if (u_ref.atomic_msgs != atomics_before + 1) begin
      u_ref.fail($sformatf("unchanged round %0d: the workgroup atomic did not go to L2", round));
    end
    if (u_l2.read_errors_injected - injected_before != int'(round[2]) ||
        u_ref.error_responses - errors_before != int'(round[2])) begin
      u_ref.fail($sformatf("unchanged round %0d: %0d atomic errors injected, %0d responses with error",
                           round, u_l2.read_errors_injected - injected_before,
                           u_ref.error_responses - errors_before));
    end
  end
  u_l2.set_read_error_rate(0);

  // random traffic with a data error on a quarter of the returning atomics
  u_l2.set_random_latency(4, 50);
  u_l2.set_read_error_rate(250);
  u_coal.set_backpressure(100, 250, 0, 100);
  errors_before = u_ref.error_responses;
  for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    int unsigned kind = $urandom_range(99, 0);
    bit wide = $urandom_range(1, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 40) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, 1'b1, scope_e'($urandom_range(2, 0)), atomic_operands(wide)));
    end else if (kind < 65) begin
      void'(send_load(w, l, random_mask()));
    end else if (kind < 75) begin
      void'(send_reduce(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide));
    end else if (kind < 85) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 93) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end
  end
  wait_quiet();
  u_l2.set_read_error_rate(0);
  u_coal.set_backpressure(0, 0, 0, 0);
  $display("%0d returning atomics answered with a data error, %0d responses with error",
           u_l2.read_errors_injected, u_ref.error_responses);
  if (u_ref.error_responses == errors_before) u_ref.fail("no returning atomic saw a data error");
  if (u_ref.atomic_failed.num() != 0) begin
    u_ref.fail($sformatf("%0d failed atomics never returned", u_ref.atomic_failed.num()));
  end
  u_l2.set_error_kinds('1);
  drain_all();
endtask

// reductions and written-through workgroup atomics acknowledged with an error
task automatic test_atomic_ack_error();
  line_addr_t pool[$];
  u_l2.set_fixed_latency(20);
  for (int unsigned round = 0; round < 12; round++) begin
    line_addr_t x = fresh_line();
    int unsigned writer = round % Waves;
    int unsigned partner = (round + 1) % Waves;
    int unsigned reader = (round + 2) % Waves;
    bit in_place = round % 2 == 1;
    bit wide = round[1];
    int unsigned rel_before = u_ref.rel_done[writer];
    int unsigned reduces_before = u_ref.reduce_msgs;
    int unsigned atomics_before = u_ref.atomic_msgs;
    int unsigned reads_before;
    longint start;
    void'(send_load(writer, x));
    void'(send_load(reader, x));
    wait_quiet();
    u_l2.set_ack_error_rate(1000);
    if (in_place) begin
      u_l2.set_error_kinds(8'(1 << LINK_WRITE));
      void'(send_atomic(writer, x, atomic_mask(wide, 32'h0000_0f01), round[2] ? AMO_XOR : AMO_ADD,
                        wide, round[2], SCOPE_WG, random_line()));
      void'(send_release(writer));
    end else begin
      u_l2.set_error_kinds(8'(1 << LINK_REDUCE));
      void'(send_atomic(writer, x, atomic_mask(wide, 32'h0000_00f3), AMO_ADD, wide, 1'b0,
                        SCOPE_DEV, random_line()));
      void'(send_atomic(partner, x, atomic_mask(wide, 32'h0000_0f30), AMO_ADD, wide, 1'b0,
                        round[2] ? SCOPE_SYS : SCOPE_DEV, random_line()));
      void'(send_release(writer));
      void'(send_release(partner));
    end
    start = u_ref.cycle;
    while (u_ref.rel_done[writer] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
    u_l2.set_ack_error_rate(0);
    wait_quiet();
    if (round < 2) begin
      regs_expect_error(1 << ERR_LINK_ACK, -1, '0, "acknowledgement error of an atomic");
      regs_clear_errors();
    end

    // well past the grace after the error every load misses and reads L2
    wait_cycles(20);
    reads_before = regs_reads_to(x);
    void'(send_load(reader, x));
    void'(send_load(writer, x));
    wait_quiet();
    if (regs_reads_to(x) == reads_before) begin
      u_ref.fail($sformatf("round %0d: line %h was not invalidated after the failed write", round,
                           x));
    end
    if (in_place && (u_ref.reduce_msgs != reduces_before || u_ref.atomic_msgs != atomics_before)) begin
      u_ref.fail($sformatf("round %0d: the workgroup atomic did not run in place", round));
    end

    // the next write of the writer is clean
    void'(send_atomic(writer, x, atomic_mask(wide, 32'h0000_0003), AMO_ADD, wide, 1'b0, SCOPE_DEV,
                      random_line()));
    void'(send_release(writer));
    void'(send_load(partner, x));
    wait_quiet();
  end

  // random reductions, returning atomics and stores, with acknowledgement errors on writes and
  // reductions; operations that change every value, so a failed message names its requests
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(10 + i % 3, 20 + i));
  u_l2.set_random_latency(4, 50);
  u_l2.set_error_kinds(8'((1 << LINK_WRITE) | (1 << LINK_REDUCE)));
  u_l2.set_ack_error_rate(80);
  for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    bit wide = $urandom_range(3, 0) == 0;
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 35) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), $urandom_range(1, 0) ? AMO_ADD :
                        AMO_XOR, wide, 1'b0, $urandom_range(1, 0) ? SCOPE_SYS : SCOPE_DEV,
                        random_line()));
    end else if (kind < 42) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, 1'b1, SCOPE_DEV, atomic_operands(wide)));
    end else if (kind < 65) begin
      void'(send_load(w, l, random_mask()));
    end else if (kind < 80) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 92) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end
  end
  regs_settle();
  u_l2.set_ack_error_rate(0);
  u_l2.set_error_kinds('1);
  $display("%0d acknowledgement errors injected", u_l2.ack_errors_injected);
  if (u_l2.ack_errors_injected == 0) u_ref.fail("no acknowledgement error was injected");
  regs_clear_errors();
  drain_all();
endtask

// lines with reductions open, pushed or being sent, and returning atomics outstanding, at reset
bit atomic_open_line[line_addr_t];
bit atomic_reduce_tag[link_tag_t];

always @(posedge clk) begin
  if (!rst_n) begin
    atomic_open_line.delete();
    atomic_reduce_tag.delete();
  end else begin
    if (req_valid && req_ready && req.op == OP_ATOMIC && !req.amo_return && req.scope != SCOPE_WG)
      atomic_open_line[req.line] = 1'b1;
    if (link_req_valid && link_req.kind == LINK_REDUCE) begin
      atomic_open_line.delete(link_req.line);
      atomic_reduce_tag[link_req.tag] = 1'b1;
    end
    if (link_rsp_valid && link_rsp.kind == LINK_RSP_ACK) atomic_reduce_tag.delete(link_rsp.tag);
  end
end

function automatic int unsigned atomic_returns_outstanding();
  int unsigned n = 0;
  for (int unsigned w = 0; w < Waves; w++) begin
    for (int i = 0; i < u_ref.load_q[w].size(); i++) if (u_ref.load_q[w][i].atomic) n++;
  end
  return n;
endfunction

// Reset with the coalescer held out of it, so that the atomic it offers in reset is taken in the
// first cycle after.
task automatic atomic_reset_now(req_t first, output bit accepted);
  coal_hold = 1'b1;
  @(posedge clk);
  #0.25;
  rst_n = 1'b0;
  @(negedge clk);
  touch(first.line);
  void'(u_coal.push(first));
  repeat (4) begin
    @(posedge clk);
    #0.25;
    if (apb_pready !== 1'b0) u_ref.fail("apb_pready high in reset");
  end
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  @(negedge clk);
  regs_first_edge = 1;
  rst_n = 1'b1;
  @(posedge clk);
  @(negedge clk);
  coal_hold = 1'b0;
  accepted = regs_first_accept;
endtask

task automatic atomic_reset_traffic(line_addr_t pool[$], int unsigned steps);
  for (int unsigned n = 0; n < steps; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    bit wide = $urandom_range(3, 0) == 0;
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 40) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, 1'b0, $urandom_range(3, 0) == 0 ? SCOPE_SYS : SCOPE_DEV,
                        atomic_operands(wide)));
    end else if (kind < 60) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, 1'b1, scope_e'($urandom_range(2, 1)), atomic_operands(wide)));
    end else if (kind < 75) begin
      void'(send_load(w, l, random_mask()));
    end else if (kind < 85) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 93) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end
  end
endtask

// reset with atomics in flight, an atomic in the first cycle after it, then checked traffic
task automatic test_atomic_reset();
  line_addr_t pool[$];
  int unsigned open_resets = 0;
  int unsigned sending_resets = 0;
  int unsigned return_resets = 0;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(24 + i % 3, 30 + i));
  for (int unsigned round = 0; round < 12; round++) begin
    req_t first;
    bit accepted;
    bit wide = round[2];
    int unsigned open_lines;
    int unsigned sending;
    int unsigned returns;
    u_l2.set_random_latency(30, 120);
    u_l2.set_credit_delay(0, 12);
    u_coal.set_backpressure(round % 2 ? 100 : 0, 100, 0, 100);
    set_cmb_timeout(round % 3 == 0 ? 30 : 600);
    atomic_reset_traffic(pool, $urandom_range(300, 40));
    wait_cycles($urandom_range(round % 2 ? 40 : 4, 0));

    // requests not yet offered are dropped, and the one offered is taken first
    while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
    while (u_coal.req_valid_o) @(posedge clk);
    open_lines = atomic_open_line.num();
    sending = atomic_reduce_tag.num();
    returns = atomic_returns_outstanding();
    $display("reset %0d: %0d lines with reductions not yet sent, %0d REDUCE messages unacknowledged, %0d write messages with data to send, %0d returning atomics outstanding",
             round, open_lines, sending, u_l2.awaiting_data.size(), returns);
    open_resets += open_lines != 0;
    sending_resets += sending != 0;
    return_resets += returns != 0;
    first = atomic_req(round % Waves, pool[round%pool.size()], atomic_mask(wide, sparse_lanes()),
                       amo_e'(round % 8), wide, round[0], SCOPE_DEV, atomic_operands(wide));
    atomic_reset_now(first, accepted);
    if (!accepted) u_ref.fail($sformatf("reset %0d: atomic not accepted in the first cycle", round));

    // checked traffic after the reset, then quiet
    u_coal.set_backpressure(0, 0, 0, 0);
    atomic_reset_traffic(pool, 80);
    regs_settle();
  end
  if (open_resets == 0 || sending_resets == 0 || return_resets == 0) begin
    u_ref.fail($sformatf(
               "resets with open reductions %0d, with REDUCE messages in flight %0d, with returning atomics outstanding %0d",
               open_resets, sending_resets, return_resets));
  end
  drain_all();
endtask

// A workgroup atomic on a resident line that a store or an in-place atomic of another wave wrote
// since its fill, 0 to 5 cycles behind that write and in every fourth round behind the release
// that sends it. It must go to the L2 behind that write, so a returning one sees its bytes. In
// odd rounds the write fails, and the atomic must work on the value from before it. In every third
// round the atomic adds or xors zero, so it leaves its words as the write left them.
task automatic test_atomic_written();
  u_l2.set_random_latency(4, 40);
  for (int unsigned round = 0; round < 48; round++) begin
    line_addr_t x = fresh_line();
    int unsigned w = round % Waves;
    int unsigned v = (round + 1) % Waves;
    bit fail_write = round[0];
    bit by_atomic = round[1];
    bit ret = !round[2] || round[4];
    bit wide = round[3];
    int unsigned gap = round % 6;
    byte_mask_t mask = atomic_mask(wide, round[4] ? 32'h0000_0001 : sparse_lanes() | 32'h1);
    int unsigned sent_before = u_ref.atomic_msgs + u_ref.reduce_msgs;
    int unsigned rel_before = u_ref.rel_done[v];
    longint start;

    void'(send_load(w, x));
    void'(send_load(v, x));
    wait_quiet();
    if (fail_write) begin
      u_l2.set_error_kinds(8'(1 << LINK_WRITE));
      u_l2.set_ack_error_rate(1000);
    end

    if (by_atomic) begin
      void'(send_atomic(v, x, mask, round[0] ? AMO_XOR : AMO_ADD, wide, round[5], SCOPE_WG,
                        random_line()));
    end else begin
      void'(send_store(v, x, mask));
    end
    if (round % 4 == 3) void'(send_release(v));
    wait_cycles(gap);
    void'(send_atomic(w, x, mask, round[5] ? AMO_ADD : AMO_XOR, wide, ret, SCOPE_WG,
                      round % 3 == 1 ? '0 : random_line()));
    if (round % 3 == 0) void'(send_load(w, x));
    void'(send_release(v));
    void'(send_release(w));
    start = u_ref.cycle;
    while (u_ref.rel_done[v] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
    wait_quiet();
    u_l2.set_ack_error_rate(0);
    u_l2.set_error_kinds('1);

    if (u_ref.atomic_msgs + u_ref.reduce_msgs == sent_before) begin
      u_ref.fail($sformatf("round %0d: the atomic on line %h ran in place on a written copy", round,
                           x));
    end
    if (fail_write) regs_clear_errors();

    void'(send_load(w, x));
    void'(send_load(v, x));
    wait_quiet();
  end
  drain_all();
endtask

`TB_TEST("atomic_hot_counter", test_atomic_hot_counter(1'b0))
`TB_TEST("atomic_hot_release", test_atomic_hot_counter(1'b1))
`TB_TEST("atomic_hot_counter_remote", test_atomic_hot_counter(1'b0, 1'b1))
`TB_TEST("atomic_random_remote", test_atomic_random_remote())
`TB_TEST("atomic_ret_error", test_atomic_ret_error())
`TB_TEST("atomic_ack_error", test_atomic_ack_error())
`TB_TEST("atomic_reset", test_atomic_reset())
`TB_TEST("atomic_load_pending", test_atomic_load_pending())
`TB_TEST("atomic_dr1_fill", test_atomic_dr1())
`TB_TEST("atomic_dr4_release", test_atomic_dr4())
`TB_TEST("atomic_store_reduce", test_atomic_store_reduce())
`TB_TEST("atomic_dr13_drain", test_atomic_dr13())
`TB_TEST("atomic_return", test_atomic_return())
`TB_TEST("atomic_illegal", test_atomic_illegal())
`TB_TEST("atomic_random", test_atomic_random())
`TB_TEST("atomic_written", test_atomic_written())
