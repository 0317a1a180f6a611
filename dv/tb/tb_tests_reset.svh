// resets of one and two clock edges, at power-up and timed on the front-side operations at
// stages T and C

localparam int unsigned ShortClasses = 5;
localparam int unsigned ShortRounds = 36;
localparam int unsigned ShortMaxRounds = 48;

typedef enum int unsigned {
  SHORT_REL_WG,
  SHORT_REL_DEV,
  SHORT_REL_SYS,
  SHORT_STORE,
  SHORT_ACQUIRE,
  SHORT_OTHER
} short_class_e;

// front-side requests taken at the last two edges, which sit at T and at C until the next edge
bit short_t_valid = 1'b0;
bit short_c_valid = 1'b0;
req_t short_t_req;
req_t short_c_req;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    short_t_valid <= 1'b0;
    short_c_valid <= 1'b0;
  end else begin
    short_c_valid <= short_t_valid;
    short_c_req   <= short_t_req;
    short_t_valid <= req_valid && req_ready;
    short_t_req   <= req;
  end
end

// resets that found each class at T (index 0) and at C (index 1), by reset length
int unsigned short_found[2][2][ShortClasses] = '{default: 0};
bit short_power_up_taken = 1'b0;
req_t short_power_up_req;

function automatic int unsigned short_missing();
  int unsigned missing = 0;
  for (int unsigned e = 0; e < 2; e++) begin
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned k = 0; k < ShortClasses; k++) missing += short_found[e][s][k] == 0;
    end
  end
  return missing;
endfunction

function automatic short_class_e short_class(req_t r);
  if (r.op == OP_RELEASE && r.scope == SCOPE_WG) return SHORT_REL_WG;
  if (r.op == OP_RELEASE && r.scope == SCOPE_DEV) return SHORT_REL_DEV;
  if (r.op == OP_RELEASE && r.scope == SCOPE_SYS) return SHORT_REL_SYS;
  if (r.op == OP_STORE) return SHORT_STORE;
  if (r.op == OP_ACQUIRE) return SHORT_ACQUIRE;
  return SHORT_OTHER;
endfunction

function automatic string short_show(bit valid, req_t r);
  if (!valid) return "empty";
  return $sformatf("%s wave %0d", r.op == OP_RELEASE ? $sformatf("release %s", r.scope.name()) :
                   r.op == OP_ACQUIRE ? $sformatf("acquire %s", r.scope.name()) : r.op.name(),
                   r.wave);
endfunction

function automatic req_t short_req(short_class_e kind, int unsigned wave, line_addr_t line);
  case (kind)
    SHORT_REL_WG: return make_req(OP_RELEASE, wave, '0, '0, SCOPE_WG);
    SHORT_REL_DEV: return make_req(OP_RELEASE, wave, '0, '0, SCOPE_DEV);
    SHORT_REL_SYS: return make_req(OP_RELEASE, wave, '0, '0, SCOPE_SYS);
    SHORT_STORE: return make_req(OP_STORE, wave, line, random_mask(), SCOPE_DEV);
    default: return make_req(OP_ACQUIRE, wave, '0, '0, scope_e'($urandom_range(2, 0)));
  endcase
endfunction

// The power-up reset of this test lasts one edge. The coalescer is reset with the block, then
// held out of reset to offer a request that must be taken at the first edge after it.
task automatic reset_short_power_up();
  line_addr_t line = line_at(9, 100);
  #0.25;
  rst_n = 1'b0;
  #0.25;
  coal_hold = 1'b1;
  case (seed % 3)
    0: short_power_up_req = make_req(OP_STORE, 0, line, lane_bytes(32'h0000_0f0f), SCOPE_DEV);
    1: short_power_up_req = make_req(OP_LOAD, 0, line, '1, SCOPE_DEV);
    default: short_power_up_req = make_req(OP_RELEASE, 0, '0, '0, SCOPE_SYS);
  endcase
  touch(line);
  void'(u_coal.push(short_power_up_req));
  @(posedge clk);
  #0.25;
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  @(negedge clk);
  regs_first_edge = 1'b1;
  rst_n = 1'b1;
  @(posedge clk);
  @(negedge clk);
  coal_hold = 1'b0;
  short_power_up_taken = regs_first_accept;
endtask

task automatic short_traffic(line_addr_t pool[$], int unsigned steps);
  for (int unsigned n = 0; n < steps; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t l = kind < 6 ? fresh_line() : pool[$urandom_range(pool.size()-1, 0)];
    bit wide = $urandom_range(3, 0) == 0;
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 30) begin
      void'(send_load(w, l, random_mask(), $urandom_range(9, 0) == 0 ? SCOPE_SYS : SCOPE_DEV));
    end else if (kind < 54) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 62) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, $urandom_range(3, 0) == 0, scope_e'($urandom_range(2, 1)),
                        atomic_operands(wide)));
    end else if (kind < 76) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 86) begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 92) begin
      remote(l, lane_bytes(lane_mask_t'($urandom())), random_line());
    end else begin
      wait_cycles($urandom_range(6, 1));
    end
  end
endtask

// Called just after an edge. Requests not yet offered are dropped, the one offered stays through
// the reset, and a load is offered when there is none, so that one is taken at the first edge
// after the reset.
task automatic short_reset_now(int unsigned edges, line_addr_t pool[$], output bit accepted);
  while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
  coal_hold = 1'b1;
  rst_n = 1'b0;
  if (!u_coal.req_valid_o) begin
    req_t first = make_req(OP_LOAD, $urandom_range(Waves - 1, 0),
                           pool[$urandom_range(pool.size()-1, 0)], random_mask(), SCOPE_DEV);
    touch(first.line);
    void'(u_coal.push(first));
  end
  repeat (edges) @(posedge clk);
  #0.25;

  // what L2 performed stays; the rest of the pending stores is lost
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  @(negedge clk);
  regs_first_edge = 1'b1;
  rst_n = 1'b1;
  @(posedge clk);
  @(negedge clk);
  coal_hold = 1'b0;
  accepted  = regs_first_accept;
endtask

// the counters restart at reset, so after a quiet spell they match the model's counts since then
task automatic short_check_registers(int unsigned round);
  regs_counts_t c;
  regs_read_counts(c);
  if (c.acquire != u_ref.acq_completed || c.releases != u_ref.rel_completed ||
      c.hit + c.miss != u_ref.loads_legal) begin
    u_ref.fail($sformatf("reset %0d: counters %s, model %0d loads %0d acquires %0d releases",
                         round, regs_show(c), u_ref.loads_legal, u_ref.acq_completed,
                         u_ref.rel_completed));
  end
  apb_expect(ApbErrStatus, 0, $sformatf(" after reset %0d", round));
endtask

task automatic test_reset_short();
  line_addr_t pool[$];
  int unsigned rounds = 0;
  int unsigned with_stores = 0;
  int unsigned with_releases = 0;
  int unsigned missing;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(9 + i % 3, 100 + i));

  if (!short_power_up_taken) begin
    u_ref.fail($sformatf("%s offered through the power-up reset not taken in the first cycle",
                         short_power_up_req.op.name()));
  end
  short_traffic(pool, 60);
  regs_settle();
  short_check_registers(0);

  for (int unsigned round = 1; round <= ShortMaxRounds; round++) begin
    int unsigned edges = round % 3 == 0 ? 2 : 1;
    short_class_e kind = short_class_e'($urandom_range(ShortClasses - 1, 0));
    int unsigned stage = $urandom_range(1, 0);
    int unsigned w = $urandom_range(Waves - 1, 0);
    longint unsigned target;
    bit accepted;
    int unsigned unperformed;
    int unsigned releases = 0;
    bit aimed = 1'b0;
    bit stall = round[0];

    if (round > ShortRounds && short_missing() == 0) break;

    // aim at the first class and stage that no reset of this length has found yet
    for (int unsigned s = 0; s < 2 && !aimed; s++) begin
      for (int unsigned k = 0; k < ShortClasses && !aimed; k++) begin
        if (short_found[edges-1][s][k] == 0) begin
          kind  = short_class_e'(k);
          stage = s;
          aimed = 1'b1;
        end
      end
    end

    // traffic with slow acknowledgements, so stores and releases are still in flight
    u_l2.set_random_latency(20, 150);
    u_l2.set_credit_delay(0, 3);
    u_coal.set_backpressure(50, stall ? 100 : 0, stall ? 100 : 0, stall ? 200 : 0);
    short_traffic(pool, $urandom_range(120, 30));

    // A store, the aimed request of the same wave, and two more, back to back. The coalescer is
    // empty, so the aimed request is the second one taken from here, whatever earlier resets
    // dropped.
    while (u_coal.queued() != 0) @(posedge clk);
    #0.25;
    target = u_coal.accepted + 2;
    u_coal.set_backpressure(0, stall ? 100 : 0, stall ? 100 : 0, stall ? 200 : 0);
    void'(issue(short_req(SHORT_STORE, w, pool[$urandom_range(pool.size()-1, 0)])));
    void'(issue(short_req(kind, w, pool[$urandom_range(pool.size()-1, 0)])));
    for (int unsigned i = 0; i < 2; i++) begin
      void'(issue(short_req(short_class_e'($urandom_range(ShortClasses - 1, 0)),
                            $urandom_range(Waves - 1, 0), pool[$urandom_range(pool.size()-1, 0)])));
    end
    forever begin
      @(posedge clk);
      #0.25;
      if (u_coal.accepted >= target) break;
    end
    if (stage == 1) begin
      @(posedge clk);
      #0.25;
    end

    // what the reset meets
    unperformed = u_ref.unperformed_stores();
    for (int unsigned v = 0; v < Waves; v++) releases += u_ref.rel_q[v].size();
    with_stores += unperformed != 0;
    with_releases += releases != 0;
    if (short_t_valid && short_class(short_t_req) != SHORT_OTHER) begin
      short_found[edges-1][0][short_class(short_t_req)]++;
    end
    if (short_c_valid && short_class(short_c_req) != SHORT_OTHER) begin
      short_found[edges-1][1][short_class(short_c_req)]++;
    end
    $display("reset %0d of %0d edge%s aimed at %s at %s: T %s, C %s, %0d stores not performed, %0d releases outstanding",
             round, edges, edges == 1 ? "" : "s", kind.name(), stage == 0 ? "T" : "C",
             short_show(short_t_valid, short_t_req), short_show(short_c_valid, short_c_req),
             unperformed, releases);
    short_reset_now(edges, pool, accepted);
    rounds++;
    if (!accepted) u_ref.fail($sformatf("reset %0d: request not taken in the first cycle", round));

    // loads of every line from other waves, a store and a release of every scope, then traffic
    u_coal.set_backpressure(0, 0, 0, 0);
    foreach (pool[i]) void'(send_load($urandom_range(Waves - 1, 0), pool[i], random_mask()));
    for (int unsigned s = 0; s < 3; s++) begin
      int unsigned v = $urandom_range(Waves - 1, 0);
      void'(send_store(v, pool[$urandom_range(pool.size()-1, 0)], random_mask()));
      void'(send_release(v, scope_e'(s)));
    end
    u_l2.set_random_latency(4, 60);
    short_traffic(pool, $urandom_range(60, 20));
    u_coal.set_backpressure(0, 0, 0, 0);
    regs_settle();
    short_check_registers(round);
  end

  // every class at T and at C under resets of either length
  for (int unsigned e = 0; e < 2; e++) begin
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned k = 0; k < ShortClasses; k++) begin
        short_class_e kind = short_class_e'(k);
        $display("%0d-edge resets with %s at %s: %0d", e + 1, kind.name(), s == 0 ? "T" : "C",
                 short_found[e][s][k]);
      end
    end
  end
  missing = short_missing();
  $display("%0d resets, %0d with stores not performed, %0d with releases outstanding", rounds,
           with_stores, with_releases);
  if (missing != 0) u_ref.fail($sformatf("%0d class and stage pairs met by no reset", missing));
  if (with_stores < rounds / 2 || with_releases < rounds / 2) begin
    u_ref.fail($sformatf("of %0d resets only %0d met stores not performed and %0d releases outstanding",
                         rounds, with_stores, with_releases));
  end
endtask

`TB_TEST("reset_short", test_reset_short())

// reset pulses that fall and rise between two rising edges, at power-up and in mid-traffic

localparam int unsigned PulseRounds = 24;
localparam int unsigned PulseIdleEdges = 12;

longint pulse_wd_beats = 0;
bit pulse_power_up_taken = 1'b0;
req_t pulse_power_up_req;

// what each pulse met, taken just before it falls
int unsigned pulse_stores;
int unsigned pulse_loads;
int unsigned pulse_acquires;
int unsigned pulse_releases;
int unsigned pulse_req_credits;
int unsigned pulse_wd_credits;

always @(posedge clk) begin
  if (rst_n && link_wd_valid) pulse_wd_beats++;
end

// While rst_ni is low no port takes or offers a transfer, and the register port is not ready.
function automatic void pulse_check_quiet(string what);
  if (req_ready || rsp_valid || acq_cpl_valid || rel_cpl_valid || link_req_valid || link_wd_valid ||
      link_rsp_credit || apb_pready || irq) begin
    u_ref.fail($sformatf(
               {
                 "%s: req_ready %0b rsp_valid %0b acq %0b rel %0b link_req %0b link_wd %0b ",
                 "rsp_credit %0b apb_pready %0b irq %0b with rst_ni low"
               },
               what,
               req_ready,
               rsp_valid,
               acq_cpl_valid,
               rel_cpl_valid,
               link_req_valid,
               link_wd_valid,
               link_rsp_credit,
               apb_pready,
               irq
               ));
  end
endfunction

// The first edge after the pulse finds the register port ready.
task automatic pulse_first_edge(string what);
  @(posedge clk);
  if (apb_pready !== 1'b1) u_ref.fail($sformatf("%s: apb_pready low at the first edge", what));
endtask

// The power-up reset is a pulse before the first rising edge, from random initial state. The
// coalescer is reset by it and then held out of reset to offer a request that must be taken at
// the first edge.
task automatic reset_pulse_power_up();
  line_addr_t line = line_at(11, 100);
  if (seed % 2) #0.25;
  else #0.5;
  rst_n = 1'b0;
  #0.1;
  pulse_check_quiet("power-up pulse");
  coal_hold = 1'b1;
  case (seed % 3)
    0: pulse_power_up_req = make_req(OP_STORE, 0, line, lane_bytes(32'h0000_f00f), SCOPE_DEV);
    1: pulse_power_up_req = make_req(OP_LOAD, 0, line, '1, SCOPE_DEV);
    default: pulse_power_up_req = make_req(OP_RELEASE, 0, '0, '0, SCOPE_SYS);
  endcase
  touch(line);
  u_coal.offer_now(pulse_power_up_req);
  #0.1;
  pulse_check_quiet("power-up pulse with a request offered");
  regs_first_edge = 1'b1;
  rst_n = 1'b1;
  pulse_first_edge("power-up pulse");
  @(negedge clk);
  coal_hold = 1'b0;
  pulse_power_up_taken = regs_first_accept;
endtask

// A pulse before the next rising edge, called a quarter of a period after the last one. At place
// 0 it falls and rises before the falling edge of clk_i, at place 1 it spans that edge, and at
// place 2 it comes after it. With hold set the coalescer stays out of reset with the request it
// offers, or a load when it offers none, and that request must be taken at the first edge after
// the pulse. Without hold the coalescer is reset with the block. Requests not yet offered are
// dropped.
task automatic pulse_now(int unsigned place, bit hold, line_addr_t pool[$], output bit accepted);
  while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
  coal_hold = hold;
  if (place == 2) #1.0;
  pulse_stores = u_ref.unperformed_stores();
  pulse_loads = 0;
  pulse_acquires = 0;
  pulse_releases = 0;
  for (int unsigned v = 0; v < Waves; v++) begin
    pulse_loads += u_ref.load_q[v].size();
    pulse_acquires += u_ref.acq_q[v].size();
    pulse_releases += u_ref.rel_q[v].size();
  end
  pulse_req_credits = u_l2.l1_req_credits;
  pulse_wd_credits = u_l2.l1_wd_credits;
  $display("pulse falls at %0t", $realtime);
  rst_n = 1'b0;
  #0.1;
  pulse_check_quiet($sformatf("pulse at place %0d", place));

  // what L2 performed stays; the rest of the pending stores is lost
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  if (hold && !u_coal.req_valid_o) begin
    req_t first = make_req(OP_LOAD, $urandom_range(Waves - 1, 0),
                           pool[$urandom_range(pool.size()-1, 0)], random_mask(), SCOPE_DEV);
    touch(first.line);
    u_coal.offer_now(first);
  end
  if (place == 1) #1.1;
  else #0.2;
  pulse_check_quiet($sformatf("pulse at place %0d before its rise", place));
  regs_first_edge = hold;
  rst_n = 1'b1;
  pulse_first_edge($sformatf("pulse at place %0d", place));
  @(negedge clk);
  coal_hold = 1'b0;
  accepted  = regs_first_accept;
endtask

// Control, status and record at their reset values, and with counters set every counter at zero
// but the sweeper's, which can count idle slots.
task automatic pulse_check_registers(bit counters, longint since, string what);
  logic [ApbAddrW-1:0] zero[$] = '{
      ApbCntHit,
      ApbCntMiss,
      ApbCntMerge,
      ApbCntAdvance,
      ApbCntAcquire,
      ApbCntRelease,
      ApbCntLanes,
      ApbCntReduce
  };
  logic [ApbDataW-1:0] sweeps;
  apb_expect(ApbCtrl, 0, what);
  apb_expect(ApbTimeout, ApbTimeoutReset, what);
  apb_expect(ApbErrStatus, 0, what);
  apb_expect(ApbErrInfo, 0, what);
  apb_expect(ApbErrLineLo, 0, what);
  apb_expect(ApbErrLineHi, 0, what);
  if (!counters) return;
  foreach (zero[i]) apb_expect(zero[i], 0, what);
  apb_read(ApbCntSweep, sweeps);
  if (longint'(sweeps) > u_ref.cycle - since) begin
    u_ref.fail($sformatf("%s: CNT_SWEEP reads %0d, %0d cycles after the pulse", what, sweeps,
                         u_ref.cycle - since));
  end
endtask

// No response, completion, link transfer or credit in the edges after a pulse without requests.
task automatic pulse_check_idle(string what);
  repeat (PulseIdleEdges) begin
    @(posedge clk);
    if (rsp_valid || acq_cpl_valid || rel_cpl_valid || link_req_valid || link_wd_valid ||
        link_rsp_credit || irq) begin
      u_ref.fail($sformatf(
                 "%s: rsp_valid %0b acq %0b rel %0b link_req %0b link_wd %0b rsp_credit %0b irq %0b",
                 what,
                 rsp_valid,
                 acq_cpl_valid,
                 rel_cpl_valid,
                 link_req_valid,
                 link_wd_valid,
                 link_rsp_credit,
                 irq
                 ));
      break;
    end
  end
endtask

// With the L2 returning credits 150 cycles late, stores of five lines and then misses of twelve
// must spend exactly the write-data and request credits that the L1 holds after reset.
task automatic pulse_check_credits(string what);
  longint beats_before;
  longint reqs_before;
  int unsigned v = $urandom_range(Waves - 1, 0);
  u_l2.set_credit_delay(150, 150);
  beats_before = pulse_wd_beats;
  for (int unsigned i = 0; i < 5; i++) void'(send_store(v, fresh_line(), '1));
  void'(send_release(v));
  wait_cycles(100);
  if (pulse_wd_beats - beats_before != WdCredits) begin
    u_ref.fail($sformatf("%s: %0d write-data beats sent on %0d credits", what,
                         pulse_wd_beats - beats_before, WdCredits));
  end
  wait_quiet();
  wait_cycles(200);
  reqs_before = regs_link_reqs;
  for (int unsigned i = 0; i < 12; i++) void'(send_load(i % Waves, fresh_line()));
  wait_cycles(100);
  if (regs_link_reqs - reqs_before != ReqCredits) begin
    u_ref.fail($sformatf("%s: %0d link requests sent on %0d credits", what,
                         regs_link_reqs - reqs_before, ReqCredits));
  end
  u_l2.set_credit_delay(0, 3);
  wait_quiet();
endtask

task automatic test_reset_pulse();
  line_addr_t pool[$];
  int unsigned reads_at[$];
  int unsigned met_stores = 0;
  int unsigned met_loads = 0;
  int unsigned met_acquires = 0;
  int unsigned met_releases = 0;
  int unsigned short_req = 0;
  int unsigned short_wd = 0;
  int unsigned taken = 0;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(13 + i % 3, 100 + i));

  // the request offered through the power-up pulse, and the reset values
  if (!pulse_power_up_taken) begin
    u_ref.fail($sformatf("%s offered through the power-up pulse not taken at the first edge",
                         pulse_power_up_req.op.name()));
  end
  wait_quiet();
  apb_expect(ApbId, ApbIdValue, " after the power-up pulse");
  apb_expect(ApbConfig0, RegsConfig0, " after the power-up pulse");
  apb_expect(ApbConfig1, RegsConfig1, " after the power-up pulse");
  pulse_check_registers(1'b0, 0, " after the power-up pulse");
  short_traffic(pool, 60);
  regs_settle();
  short_check_registers(0);

  for (int unsigned round = 1; round <= PulseRounds; round++) begin
    int unsigned place = round % 3;
    bit hold = round[0];
    bit credits = round % 4 == 2;
    int unsigned w = $urandom_range(Waves - 1, 0);
    longint unsigned target;
    longint pulse_cycle;
    bit accepted;
    bit stall = round % 5 < 2;
    string what;

    // A nonzero control word and an error ahead of the traffic, so that the interrupt is high
    // when the pulse comes. Credits come back late before a credit check.
    apb_write(ApbCtrl, {16'h0, 8'($urandom_range(255, 1)), 8'h01});
    apb_write(ApbTimeout, {16'($urandom_range(2000, 65)), 16'($urandom_range(2000, 65))});
    void'(issue(regs_bad(OP_STORE, w, pool[0], 1)));
    u_l2.set_random_latency(20, 150);
    u_l2.set_credit_delay(credits ? 20 : 0, credits ? 40 : 3);
    u_coal.set_backpressure(50, stall ? 100 : 0, stall ? 100 : 0, stall ? 200 : 0);
    short_traffic(pool, $urandom_range(120, 30));

    // A store, releases and an acquire back to back, with more behind them, and the pulse zero
    // to three edges after the edge that takes the acquire.
    while (u_coal.queued() != 0) @(posedge clk);
    #0.25;
    target = u_coal.accepted + 3;
    u_coal.set_backpressure(0, stall ? 100 : 0, stall ? 100 : 0, stall ? 200 : 0);
    void'(send_store(w, pool[$urandom_range(pool.size()-1, 0)], random_mask()));
    void'(send_release(w, scope_e'($urandom_range(2, 0))));
    void'(send_acquire($urandom_range(Waves - 1, 0), scope_e'($urandom_range(2, 0))));
    void'(send_load($urandom_range(Waves - 1, 0), pool[$urandom_range(pool.size()-1, 0)]));
    void'(send_release(w, SCOPE_SYS));
    void'(send_store($urandom_range(Waves - 1, 0), pool[$urandom_range(pool.size()-1, 0)],
                     random_mask()));
    void'(send_load($urandom_range(Waves - 1, 0), fresh_line()));
    void'(send_release($urandom_range(Waves - 1, 0), scope_e'($urandom_range(2, 0))));
    forever begin
      @(posedge clk);
      #0.25;
      if (u_coal.accepted >= target) break;
    end
    repeat ($urandom_range(3, 0)) begin
      @(posedge clk);
      #0.25;
    end
    if (irq !== 1'b1) u_ref.fail($sformatf("pulse %0d: irq low before the pulse", round));

    reads_at.delete();
    foreach (pool[i]) reads_at.push_back(regs_reads_to(pool[i]));
    pulse_now(place, hold, pool, accepted);
    pulse_cycle = u_ref.cycle;
    what = $sformatf(" after pulse %0d", round);
    $display("pulse %0d at place %0d, %s: %0d stores not performed, %0d loads, %0d acquires and %0d releases outstanding, L1 held %0d request and %0d write-data credits",
             round, place, hold ? "request held" : "front side idle", pulse_stores, pulse_loads,
             pulse_acquires, pulse_releases, pulse_req_credits, pulse_wd_credits);
    met_stores += pulse_stores != 0;
    met_loads += pulse_loads != 0;
    met_acquires += pulse_acquires != 0;
    met_releases += pulse_releases != 0;
    if (hold) begin
      taken++;
      if (!accepted) u_ref.fail($sformatf("pulse %0d: request not taken at the first edge", round));
    end

    // nothing left from before the pulse, and every register at its reset value
    u_coal.set_backpressure(0, 0, 0, 0);
    if (!hold) pulse_check_idle(what);
    pulse_check_registers(!hold, pulse_cycle, what);
    if (credits) begin
      short_req += pulse_req_credits < ReqCredits;
      short_wd += pulse_wd_credits < WdCredits;
      pulse_check_credits(what);
    end
    u_l2.set_credit_delay(0, 3);

    // the cache is empty, so every line of the pool is read again
    foreach (pool[i]) void'(send_load((w + i) % Waves, pool[i], random_mask()));
    wait_quiet();
    foreach (pool[i]) begin
      if (regs_reads_to(pool[i]) == reads_at[i]) begin
        u_ref.fail($sformatf("pulse %0d: line %h hit without a read after the pulse", round,
                             pool[i]));
      end
    end

    // four releases of the wave that had releases outstanding, a store and a release of each
    // scope, then traffic
    for (int unsigned k = 0; k < 4; k++) void'(send_release(w, scope_e'(k % 3)));
    for (int unsigned s = 0; s < 3; s++) begin
      int unsigned v = $urandom_range(Waves - 1, 0);
      void'(send_store(v, pool[$urandom_range(pool.size()-1, 0)], random_mask()));
      void'(send_release(v, scope_e'(s)));
    end
    u_l2.set_random_latency(4, 60);
    short_traffic(pool, $urandom_range(60, 20));
    regs_settle();
    short_check_registers(round);
  end

  $display("%0d pulses: %0d met stores not performed, %0d loads, %0d acquires and %0d releases outstanding, %0d held a request",
           PulseRounds, met_stores, met_loads, met_acquires, met_releases, taken);
  if (met_stores < PulseRounds / 2 || met_loads < PulseRounds / 2 ||
      met_releases < PulseRounds / 2 || met_acquires < PulseRounds / 3) begin
    u_ref.fail("too few pulses met operations in flight");
  end
  if (short_req == 0 || short_wd == 0) begin
    u_ref.fail($sformatf("credit checks after pulses: %0d found request credits out, %0d write-data credits",
                         short_req, short_wd));
  end
endtask

`TB_TEST("reset_pulse", test_reset_pulse())
