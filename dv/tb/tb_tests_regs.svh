// register, error and reset tests

`include "tb_apb.svh"
`include "tb_tests_link.svh"

localparam logic [ApbDataW-1:0] RegsConfig0 = ApbDataW'(
    (CacheBytes / 1024) | (Ways << 8) | (al1_cfg_pkg::Banks << 13) | (Mshrs << 16) | (Waves << 23)
);
localparam logic [ApbDataW-1:0] RegsConfig1 = ApbDataW'(
    EpochW | (al1_cfg_pkg::CmbEntries << 8) | (al1_cfg_pkg::WcEntries << 16) | (LinkBytes << 24)
);
localparam line_addr_t RegsHighBase = line_addr_t'(41'h15A_C0DE_0000);

// link requests seen, for the counter and no-memory-effect checks
longint regs_link_reqs = 0;
longint regs_reads = 0;
int unsigned regs_reads_of[line_addr_t];
bit regs_first_edge = 0;
bit regs_first_accept = 0;

always @(posedge clk) begin
  if (rst_n && link_req_valid) begin
    regs_link_reqs++;
    if (link_req.kind == LINK_READ) begin
      regs_reads++;
      if (regs_reads_of.exists(link_req.line)) regs_reads_of[link_req.line]++;
      else regs_reads_of[link_req.line] = 1;
    end
  end
end

// no port takes or offers a transfer while the block is in reset
always @(posedge clk) begin
  if (!rst_n) begin
    if (req_ready || rsp_valid || acq_cpl_valid || rel_cpl_valid || link_req_valid ||
        link_wd_valid || link_rsp_credit || irq) begin
      u_ref.fail($sformatf(
                 {
                   "output active in reset: req_ready %0b rsp_valid %0b acq %0b rel %0b ",
                   "link_req %0b link_wd %0b rsp_credit %0b irq %0b"
                 },
                 req_ready,
                 rsp_valid,
                 acq_cpl_valid,
                 rel_cpl_valid,
                 link_req_valid,
                 link_wd_valid,
                 link_rsp_credit,
                 irq
                 ));
    end
  end else if (regs_first_edge) begin
    regs_first_edge   = 0;
    regs_first_accept = req_valid && req_ready;
  end
end

function automatic int unsigned regs_reads_to(line_addr_t line);
  return regs_reads_of.exists(line) ? regs_reads_of[line] : 0;
endfunction

function automatic line_addr_t regs_high_line();
  fresh_count++;
  return RegsHighBase + line_addr_t'(fresh_count);
endfunction

task automatic regs_settle();
  longint unsigned start;
  wait_quiet();
  start = u_ref.cycle;
  while (!u_l2.idle() && u_ref.cycle - start < 5000) @(posedge clk);
  if (!u_l2.idle()) u_ref.fail("L2 model not idle");
  wait_cycles(8);
endtask

// ERR_STATUS, ERR_INFO and the line, with the interrupt level. A negative cause leaves the record
// unchecked.
task automatic regs_expect_error(logic [ApbDataW-1:0] expected_status, int cause, line_addr_t line,
                                 string what);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  logic [ApbDataW-1:0] lo;
  logic [ApbDataW-1:0] hi;
  logic ctrl_irq;
  logic [ApbDataW-1:0] ctrl;
  apb_read(ApbErrStatus, status);
  apb_read(ApbErrInfo, info);
  apb_read(ApbErrLineLo, lo);
  apb_read(ApbErrLineHi, hi);
  apb_read(ApbCtrl, ctrl);
  ctrl_irq = ctrl[0];
  if (status != expected_status) begin
    u_ref.fail($sformatf("%s: ERR_STATUS %h, expected %h", what, status, expected_status));
  end
  if (cause >= 0 && info != ApbDataW'(cause)) begin
    u_ref.fail($sformatf("%s: ERR_INFO %h, expected %0d", what, info, cause));
  end
  if (cause >= 0 && ({hi[8:0], lo} != line || hi[31:9] != 0)) begin
    u_ref.fail($sformatf("%s: error line %h_%h, expected %h", what, hi, lo, line));
  end
  @(posedge clk);
  if (irq !== (ctrl_irq && status != 0)) begin
    u_ref.fail($sformatf("%s: irq %b with IRQ_EN %b and ERR_STATUS %h", what, irq, ctrl_irq, status
               ));
  end
endtask

// The first cause of a request in the order of the Errors section, ERR_NONE for a legal one.
function automatic err_cause_e regs_first_cause(req_t r);
  if (r.op > OP_RELEASE) return ERR_BAD_OP;
  if (r.scope == 2'd3) return ERR_BAD_SCOPE;
  if (r.wave >= Waves) return ERR_BAD_WAVE;
  if (r.op != OP_ATOMIC) return ERR_NONE;
  if (r.amo > AMO_XOR) return ERR_BAD_AMO;
  for (int unsigned k = 0; k < LineWords; k++) begin
    if (r.mask[4*k+:4] != 4'h0 && r.mask[4*k+:4] != 4'hf) return ERR_AMO_MASK;
  end
  if (r.amo_wide) begin
    for (int unsigned e = 0; e < LineBytes / 8; e++) begin
      if (r.mask[8*e+:8] != 8'h00 && r.mask[8*e+:8] != 8'hff) return ERR_AMO_ALIGN;
    end
  end
  return ERR_NONE;
endfunction

task automatic regs_clear_errors();
  apb_write(ApbErrStatus, 32'hffff_ffff);
  @(posedge clk);
  if (irq !== 1'b0) u_ref.fail("irq still high the cycle after every status bit was cleared");
  apb_expect(ApbErrStatus, 0, " after clearing every bit");
endtask

// The sweeper may use idle tag slots without traffic, so its counter is only bounded.
task automatic regs_expect_unwritten(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected,
                                     string what);
  logic [ApbDataW-1:0] data;
  if (addr != ApbCntSweep) begin
    apb_expect(addr, expected, what);
    return;
  end
  apb_read(addr, data);
  if (longint'(data) > u_ref.cycle) begin
    u_ref.fail($sformatf("CNT_SWEEP%s reads %h after %0d cycles", what, data, u_ref.cycle));
  end
endtask

// reset values, read-only fields, unmapped addresses
task automatic regs_test_access();
  logic [ApbAddrW-1:0] mapped[$] = '{
      ApbId,
      ApbConfig0,
      ApbConfig1,
      ApbCtrl,
      ApbTimeout,
      ApbErrStatus,
      ApbErrInfo,
      ApbErrLineLo,
      ApbErrLineHi,
      ApbCntHit,
      ApbCntMiss,
      ApbCntMerge,
      ApbCntAdvance,
      ApbCntSweep,
      ApbCntAcquire,
      ApbCntRelease,
      ApbCntLanes,
      ApbCntReduce
  };
  logic [ApbDataW-1:0] reset_value[$] = '{
      ApbIdValue,
      RegsConfig0,
      RegsConfig1,
      0,
      ApbTimeoutReset,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  bit is_mapped[logic [ApbAddrW-1:0]];
  logic [ApbDataW-1:0] data;
  logic [ApbDataW-1:0] value;
  logic slverr;

  // reset values, with the two low address bits ignored
  foreach (mapped[i]) begin
    is_mapped[mapped[i]] = 1;
    apb_expect(mapped[i], reset_value[i], " after reset");
    apb_access(1'b0, mapped[i] | ApbAddrW'($urandom_range(3, 1)), '0, data, slverr);
    if (slverr || data != reset_value[i]) begin
      u_ref.fail(
          $sformatf(
          "register 0x%03h read at a byte offset gives %h (pslverr %b)", mapped[i], data, slverr));
    end
  end

  // read-only registers and counters ignore writes without an error
  foreach (mapped[i]) begin
    if (mapped[i] inside {ApbCtrl, ApbTimeout, ApbErrStatus}) continue;
    apb_write(mapped[i], $urandom());
    apb_write(mapped[i], 32'hffff_ffff);
    regs_expect_unwritten(mapped[i], reset_value[i], " after a write");
  end

  // writable fields
  apb_write(ApbCtrl, 32'hffff_ffff);
  apb_expect(ApbCtrl, ApbCtrlMask, " (reserved bits)");
  for (int unsigned n = 0; n < 8; n++) begin
    value = $urandom();
    apb_write(ApbCtrl, value);
    apb_expect(ApbCtrl, value & ApbCtrlMask);
    value = $urandom();
    apb_write(ApbTimeout, value);
    apb_expect(ApbTimeout, value);
  end
  apb_write(ApbCtrl | 12'h2, 32'h0000_1201);
  apb_expect(ApbCtrl, 32'h0000_1201, " written at a byte offset");
  @(posedge clk);
  if (irq !== 1'b0) u_ref.fail("irq high with IRQ_EN set and no status bit");
  apb_write(ApbErrStatus, 32'hffff_ffff);
  apb_write(ApbErrStatus, 32'h0000_0000);
  apb_expect(ApbErrStatus, 0, " written with no error");

  // every other word answers with pslverr, reads zero and changes nothing
  for (int unsigned a = 0; a < 4096; a += 4) begin
    if (is_mapped.exists(ApbAddrW'(a))) continue;
    apb_access(1'b0, ApbAddrW'(a), '0, data, slverr);
    if (!slverr || data != 0) begin
      u_ref.fail($sformatf("unmapped read of 0x%03h: pslverr %b data %h", a, slverr, data));
    end
    apb_access(1'b1, ApbAddrW'(a | $urandom_range(3, 0)), 32'hffff_ffff, data, slverr);
    if (!slverr) u_ref.fail($sformatf("unmapped write of 0x%03h without pslverr", a));
  end
  apb_expect(ApbCtrl, 32'h0000_1201, " after unmapped writes");
  foreach (mapped[i]) begin
    if (mapped[i] inside {ApbCtrl, ApbTimeout}) continue;
    regs_expect_unwritten(mapped[i], reset_value[i], " after unmapped writes");
  end
  apb_write(ApbCtrl, 0);
  apb_write(ApbTimeout, ApbTimeoutReset);

  // some traffic, so the end of the test has something to compare; the watchdog counts from here
  u_ref.last_progress = u_ref.cycle;
  u_l2.set_fixed_latency(12);
  for (int unsigned i = 0; i < 8; i++) begin
    void'(send_load(i % Waves, line_at(i, 0)));
    void'(send_store((i + 1) % Waves, line_at(i, 0), lane_bytes(1 << i)));
  end
  wait_quiet();
endtask

// event counters against the model's counts of the traffic
typedef struct {
  longint hit;
  longint miss;
  longint merge;
  longint advance;
  longint sweep;
  longint acquire;
  longint releases;
  longint lanes;
  longint reduce;
} regs_counts_t;

task automatic regs_read_counts(output regs_counts_t c);
  logic [ApbDataW-1:0] v;
  apb_read(ApbCntHit, v);
  c.hit = v;
  apb_read(ApbCntMiss, v);
  c.miss = v;
  apb_read(ApbCntMerge, v);
  c.merge = v;
  apb_read(ApbCntAdvance, v);
  c.advance = v;
  apb_read(ApbCntSweep, v);
  c.sweep = v;
  apb_read(ApbCntAcquire, v);
  c.acquire = v;
  apb_read(ApbCntRelease, v);
  c.releases = v;
  apb_read(ApbCntLanes, v);
  c.lanes = v;
  apb_read(ApbCntReduce, v);
  c.reduce = v;
endtask

function automatic string regs_show(regs_counts_t c);
  return $sformatf(
      "hit %0d miss %0d merge %0d advance %0d sweep %0d acquire %0d release %0d",
      c.hit,
      c.miss,
      c.merge,
      c.advance,
      c.sweep,
      c.acquire,
      c.releases
  );
endfunction

task automatic regs_check_counts(regs_counts_t e, string step);
  regs_counts_t c;
  regs_settle();
  regs_read_counts(c);
  if (c.hit != e.hit || c.miss != e.miss || c.merge != e.merge || c.advance != e.advance ||
      c.acquire != e.acquire || c.releases != e.releases || c.lanes != 0 || c.reduce != 0) begin
    u_ref.fail($sformatf(
               "%s: counters %s lanes %0d reduce %0d, expected %s",
               step,
               regs_show(
                   c
               ),
               c.lanes,
               c.reduce,
               regs_show(
                   e
               )
               ));
  end
  if (c.hit + c.miss != u_ref.loads_legal || c.acquire != u_ref.acq_completed ||
      c.releases != u_ref.rel_completed || c.miss != c.merge + regs_reads) begin
    u_ref.fail($sformatf(
               "%s: counters %s against %0d loads, %0d acquires, %0d releases, %0d reads",
               step,
               regs_show(
                   c
               ),
               u_ref.loads_legal,
               u_ref.acq_completed,
               u_ref.rel_completed,
               regs_reads
               ));
  end
endtask

task automatic regs_test_counters();
  regs_counts_t e = '{default: 0};
  regs_counts_t c;
  regs_counts_t start_counts;
  line_addr_t a = fresh_line();
  line_addr_t b = fresh_line();
  line_addr_t pool[$];
  longint sweep_before;
  u_l2.set_fixed_latency(30);
  regs_check_counts(e, "after reset");

  // a cold miss, then hits from two waves
  void'(send_load(0, a));
  e.miss++;
  regs_check_counts(e, "cold miss");
  void'(send_load(0, a));
  void'(send_load(1 % Waves, a, lane_bytes(32'h0000_ff00)));
  e.hit += 2;
  regs_check_counts(e, "hits");

  // three loads of one cold line back to back: one read, two merges
  for (int unsigned w = 0; w < 3; w++) void'(send_load(w % Waves, b));
  e.miss += 3;
  e.merge += 2;
  regs_check_counts(e, "merges");

  // a system load of a resident line misses and never merges
  void'(send_load(0, a, '1, SCOPE_SYS));
  void'(send_load(1 % Waves, a, '1, SCOPE_SYS));
  e.miss += 2;
  regs_check_counts(e, "system loads");

  // an acquire after a tagged miss advances the epoch, a second one does not
  void'(send_acquire(0));
  e.acquire++;
  e.advance++;
  regs_check_counts(e, "first acquire");
  void'(send_acquire(1 % Waves, SCOPE_WG));
  e.acquire++;
  regs_check_counts(e, "acquire without a new miss");

  // the line fetched before the advance misses for the acquiring wave
  void'(send_load(0, a));
  e.miss++;
  regs_check_counts(e, "miss after acquire");
  void'(send_acquire(2 % Waves, SCOPE_SYS));
  e.acquire++;
  e.advance++;
  regs_check_counts(e, "system acquire");

  // releases with and without stores
  void'(send_release(0));
  void'(send_store(1 % Waves, a, lane_bytes(32'h0000_0001)));
  void'(send_release(1 % Waves, SCOPE_SYS));
  void'(send_release(2 % Waves, SCOPE_WG));
  e.releases += 3;
  regs_check_counts(e, "releases");

  // illegal loads count as neither hit nor miss, illegal acquires and releases complete
  begin
    req_t r = make_req(OP_LOAD, 0, a, '1, SCOPE_DEV);
    r.scope = scope_e'(2'd3);
    void'(issue(r));
    r = make_req(OP_ACQUIRE, 0, '0, '0, SCOPE_DEV);
    r.scope = scope_e'(2'd3);
    void'(issue(r));
    r = make_req(OP_RELEASE, Waves, '0, '0, SCOPE_DEV);
    void'(issue(r));
    r = make_req(OP_ATOMIC, 0, a, '1, SCOPE_DEV);
    r.amo_return = 1'b1;
    void'(issue(r));
  end
  e.acquire++;
  e.releases++;
  regs_check_counts(e, "illegal requests");
  regs_clear_errors();

  // random traffic: the sums and bounds that hold whatever hits
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(4 + i % 3, i));
  u_l2.set_random_latency(4, 50);
  regs_read_counts(start_counts);
  for (int unsigned n = 0; n < 1500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 50) void'(send_load(w, line, random_mask(), kind < 4 ? SCOPE_SYS : SCOPE_DEV));
    else if (kind < 70) void'(send_store(w, line, random_mask()));
    else if (kind < 82) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 95) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    else wait_cycles($urandom_range(10, 1));
  end
  regs_settle();
  regs_read_counts(c);
  $display("counters after random traffic: %s", regs_show(c));
  if (c.hit + c.miss != u_ref.loads_legal || c.acquire != u_ref.acq_completed ||
      c.releases != u_ref.rel_completed || c.miss != c.merge + regs_reads ||
      c.advance > c.acquire || c.advance > regs_reads || c.lanes != 0 || c.reduce != 0 ||
      c.hit < start_counts.hit || c.sweep < start_counts.sweep) begin
    u_ref.fail($sformatf(
               {
                 "random traffic: counters %s against %0d loads, %0d acquires, %0d releases, ",
                 "%0d reads"
               },
               regs_show(
                   c
               ),
               u_ref.loads_legal,
               u_ref.acq_completed,
               u_ref.rel_completed,
               regs_reads
               ));
  end
  if (c.hit == start_counts.hit || c.merge == start_counts.merge ||
      c.advance == start_counts.advance) begin
    u_ref.fail($sformatf("random traffic did not move every counter: %s", regs_show(c)));
  end
endtask

// illegal requests of every kind: status, cause, line, interrupt, and no memory effect
// The causes that the request carries are listed, and it reports only the first of them.
task automatic regs_illegal_case(req_t r, logic [ApbDataW-1:0] causes, string what);
  longint reqs_before;
  int unsigned errors_before = u_ref.error_responses;
  bit answers = r.op == OP_LOAD || r.op == OP_ACQUIRE || r.op == OP_RELEASE ||
      (r.op == OP_ATOMIC && r.amo_return);
  err_cause_e cause = regs_first_cause(r);
  if (cause == ERR_NONE || !causes[cause]) begin
    u_ref.fail($sformatf("%s: the request's first cause %0d is not among %h", what, cause, causes));
  end
  regs_settle();
  reqs_before = regs_link_reqs;
  void'(issue(r));
  regs_settle();
  if (regs_link_reqs != reqs_before) begin
    u_ref.fail($sformatf(
               "%s: %0d link requests for an illegal request", what, regs_link_reqs - reqs_before));
  end
  if ((r.op == OP_LOAD || (r.op == OP_ATOMIC && r.amo_return)) &&
      u_ref.error_responses != errors_before + 1) begin
    u_ref.fail($sformatf("%s: no error response", what));
  end
  regs_expect_error(answers ? 0 : ApbDataW'(1) << cause, answers ? -1 : int'(cause), r.line, what);
  regs_clear_errors();
  void'(send_load((r.wave + 1) % Waves, r.line));
  wait_quiet();
endtask

function automatic req_t regs_bad(op_e op, int unsigned wave, line_addr_t line, bit bad_scope);
  req_t r = make_req(op, wave, line, '1, SCOPE_DEV);
  r.data = random_line();
  if (bad_scope) r.scope = scope_e'(2'd3);
  return r;
endfunction

task automatic regs_test_illegal();
  line_addr_t l = regs_high_line();
  line_addr_t m = regs_high_line();
  localparam logic [ApbDataW-1:0] BadOp = 1 << ERR_BAD_OP;
  localparam logic [ApbDataW-1:0] BadScope = 1 << ERR_BAD_SCOPE;
  localparam logic [ApbDataW-1:0] BadAmo = 1 << ERR_BAD_AMO;
  localparam logic [ApbDataW-1:0] AmoAlign = 1 << ERR_AMO_ALIGN;
  localparam logic [ApbDataW-1:0] AmoMask = 1 << ERR_AMO_MASK;
  localparam logic [ApbDataW-1:0] BadWave = 1 << ERR_BAD_WAVE;
  localparam logic [ApbDataW-1:0] AmoCauses = BadAmo | AmoAlign | AmoMask;
  int unsigned bad_waves[$];
  req_t r;
  logic [ApbDataW-1:0] data;
  u_l2.set_fixed_latency(10);
  bad_waves.push_back(Waves);
  if (Waves < MaxWaves - 1) bad_waves.push_back(MaxWaves - 1);
  void'(send_load(0, l));
  void'(send_load(0, m));
  wait_quiet();

  // first error recorded, interrupt disabled
  void'(issue(regs_bad(OP_STORE, 1, l, 1)));
  regs_settle();
  regs_expect_error(BadScope, ERR_BAD_SCOPE, l, "store with scope 3, interrupt off");

  // enabling the interrupt raises it in the next cycle
  apb_write(ApbCtrl, 32'h1);
  @(posedge clk);
  if (irq !== 1'b1) u_ref.fail("irq low the cycle after IRQ_EN was set with a status bit set");

  // a second error keeps the first one's record
  void'(issue(regs_bad(op_e'(3'd5), 2, m, 0)));
  regs_settle();
  regs_expect_error(BadScope | BadOp, ERR_BAD_SCOPE, l, "second error");
  apb_expect(ApbErrStatus, BadScope | BadOp, " after two errors");
  apb_expect(ApbErrInfo, ERR_BAD_SCOPE, " after two errors");

  // clearing one bit keeps the other and the record
  apb_write(ApbErrStatus, BadScope);
  apb_expect(ApbErrStatus, BadOp, " after clearing one bit");
  apb_expect(ApbErrInfo, ERR_BAD_SCOPE, " after clearing one bit");
  @(posedge clk);
  if (irq !== 1'b1) u_ref.fail("irq dropped while a status bit is still set");

  // clearing IRQ_EN drops the interrupt, setting it raises it again
  apb_write(ApbCtrl, 32'h0);
  @(posedge clk);
  if (irq !== 1'b0) u_ref.fail("irq high the cycle after IRQ_EN was cleared");
  apb_write(ApbCtrl, 32'h1);
  @(posedge clk);
  if (irq !== 1'b1) u_ref.fail("irq low after IRQ_EN was set again");
  regs_clear_errors();
  apb_expect(ApbErrInfo, ERR_BAD_SCOPE, " after clearing the status");

  // every op code outside the five
  for (int unsigned op = 5; op < 8; op++) begin
    regs_illegal_case(regs_bad(op_e'(op), 1, l, 0), BadOp, $sformatf("op %0d", op));
    regs_illegal_case(regs_bad(op_e'(op), 2, m, 1), BadOp | BadScope, $sformatf("op %0d scope 3", op
                      ));
    foreach (bad_waves[i]) begin
      regs_illegal_case(regs_bad(op_e'(op), bad_waves[i], l, 0), BadOp | BadWave, $sformatf(
                        "op %0d wave %0d", op, bad_waves[i]));
    end
  end

  // scope 3 and wave slots beyond the build for each legal op code
  for (int unsigned op = 0; op < 5; op++) begin
    regs_illegal_case(regs_bad(op_e'(op), 1, m, 1),
                      op == OP_ATOMIC ? BadScope | AmoCauses : BadScope, $sformatf(
                      "op %0d scope 3", op));
    foreach (bad_waves[i]) begin
      regs_illegal_case(regs_bad(op_e'(op), bad_waves[i], l, 0),
                        op == OP_ATOMIC ? BadWave | AmoCauses : BadWave, $sformatf(
                        "op %0d wave %0d", op, bad_waves[i]));
    end
  end

  // illegal atomics: every opcode, both widths, returning or not, with the masks that make them
  // illegal; legal ones are left to the atomic tests
  for (int unsigned amo = 0; amo < 16; amo++) begin
    for (int unsigned flags = 0; flags < 4; flags++) begin
      for (int unsigned shape = 0; shape < 3; shape++) begin
        logic [ApbDataW-1:0] allowed = '0;
        r = regs_bad(OP_ATOMIC, amo % Waves, (amo + shape) % 2 ? l : m, 0);
        r.amo = amo_e'(amo);
        r.amo_wide = flags[0];
        r.amo_return = flags[1];
        r.scope = scope_e'((amo + flags) % 3);
        if (amo >= 8) allowed |= BadAmo;
        case (shape)
          0: begin
            lane_mask_t pick = lane_mask_t'($urandom()) | 1;
            lane_mask_t pairs = '0;
            for (int unsigned k = 0; k < LineWords / 2; k++) pairs[2*k+:2] = {2{pick[k]}};
            r.mask = lane_bytes(pairs);
          end
          1: begin
            r.mask = lane_bytes(32'h0000_0001);
            if (r.amo_wide) allowed |= AmoAlign;
            else r.mask = 128'h3;
            if (!r.amo_wide) allowed |= AmoMask;
          end
          default: begin
            // whole words, but not whole 8-byte pairs
            r.mask = 128'h0000_0000_00f0_0000_0000_0000_0000_0f00;
            if (r.amo_wide) allowed |= AmoAlign;
          end
        endcase
        if (amo < 8 && (shape == 0 || (shape == 2 && !r.amo_wide))) continue;
        regs_illegal_case(r, allowed, $sformatf("atomic %0d flags %0d shape %0d", amo, flags, shape));
      end
    end
  end
  apb_write(ApbCtrl, 0);
endtask

// read data errors: every waiter gets the error, nothing is installed
task automatic regs_test_read_error();
  line_addr_t pool[$];
  int unsigned errors_before;
  u_l2.set_fixed_latency(25);
  u_ref.allow_load_error   = 1;
  u_ref.strict_load_errors = 1;
  for (int unsigned round = 0; round < 6; round++) begin
    line_addr_t  x = fresh_line();
    int unsigned reads_before;
    int unsigned waiters = 2 + round % 4;
    if (round % 2) begin
      void'(send_load(0, x));
      wait_quiet();
      remote(x, '1, random_line());
      for (int unsigned w = 0; w <= waiters && w < Waves; w++) void'(send_acquire(w));
      wait_quiet();
    end
    u_l2.set_read_error_rate(1000);
    errors_before = u_ref.error_responses;
    for (int unsigned w = 0; w < waiters; w++) begin
      void'(send_load(w % Waves, x, lane_bytes(lane_mask_t'($urandom()) | 1)));
      if (round >= 4) wait_cycles(w + 3);
    end
    void'(send_load(waiters % Waves, x, '1, SCOPE_SYS));
    regs_settle();
    if (u_ref.error_responses != errors_before + waiters + 1) begin
      u_ref.fail($sformatf(
                 "round %0d: %0d of %0d loads of an error fill returned the error",
                 round,
                 u_ref.error_responses - errors_before,
                 waiters + 1
                 ));
    end
    if (round == 0) regs_expect_error(1 << ERR_LINK_DATA, ERR_LINK_DATA, '0, "read data error");
    regs_clear_errors();
    u_l2.set_read_error_rate(0);
    reads_before = regs_reads_to(x);
    void'(send_load(0, x));
    void'(send_load((waiters + 1) % Waves, x));
    wait_quiet();
    if (regs_reads_to(x) == reads_before) begin
      u_ref.fail($sformatf("round %0d: a load after the error fill of %h did not read L2", round, x
                 ));
    end
  end

  // random traffic with read errors
  for (int unsigned i = 0; i < 8; i++) pool.push_back(line_at(6 + i % 4, i));
  u_l2.set_random_latency(4, 50);
  u_l2.set_read_error_rate(80);
  errors_before = u_ref.error_responses;
  for (int unsigned n = 0; n < 2500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 55) void'(send_load(w, line, random_mask(), kind < 4 ? SCOPE_SYS : SCOPE_DEV));
    else if (kind < 75) void'(send_store(w, line, random_mask()));
    else if (kind < 85) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 93) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 97) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    else wait_cycles($urandom_range(10, 1));
  end
  regs_settle();
  u_l2.set_read_error_rate(0);
  $display("%0d read errors injected, %0d load responses with error", u_l2.read_errors_injected,
           u_ref.error_responses);
  if (u_ref.error_responses == errors_before) u_ref.fail("no load saw an injected read error");
  u_ref.strict_load_errors = 0;
  regs_clear_errors();
endtask

// write acknowledgement errors (DR-8)
task automatic regs_test_ack_error();
  line_addr_t pool[$];
  u_l2.set_fixed_latency(20);
  for (int unsigned round = 0; round < 8; round++) begin
    line_addr_t x = fresh_line();
    int unsigned writer = round % Waves;
    int unsigned other = (round + 1) % Waves;
    int unsigned reader = (round + 2) % Waves;
    int unsigned rel_before = u_ref.rel_done[writer];
    int unsigned reads_before;
    longint unsigned start;
    if (round % 4 != 3) begin
      void'(send_load(reader, x));
      wait_quiet();
    end
    u_l2.set_ack_error_rate(1000);
    void'(send_store(writer, x, lane_bytes(32'h0000_00ff)));
    if (round % 2) void'(send_store(other, x, lane_bytes(32'h0000_ff00)));
    void'(send_load(reader, x));
    void'(send_release(writer));
    if (round % 2) void'(send_release(other));
    start = u_ref.cycle;
    while (u_ref.rel_done[writer] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
    u_l2.set_ack_error_rate(0);
    wait_quiet();
    if (round == 0) regs_expect_error(1 << ERR_LINK_ACK, ERR_LINK_ACK, '0, "write acknowledgement error");
    reads_before = regs_reads_to(x);
    void'(send_load(reader, x));
    void'(send_load(writer, x));
    wait_quiet();
    // without a resident copy, a fill that read L2 after the failed write may be installed
    if (round % 4 != 3 && regs_reads_to(x) == reads_before) begin
      u_ref.fail($sformatf("round %0d: the line %h of a failed write was not invalidated", round, x
                 ));
    end
    // the next release of the writer carries no error
    void'(send_store(writer, x, lane_bytes(32'h0000_0f00)));
    void'(send_release(writer));
    void'(send_load(other, x));
    wait_quiet();
    regs_clear_errors();
  end
  if (u_l2.ack_errors_injected == 0) u_ref.fail("no acknowledgement error was injected");

  // random traffic with acknowledgement errors
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(10 + i % 3, i));
  u_l2.set_random_latency(4, 50);
  u_l2.set_ack_error_rate(60);
  for (int unsigned n = 0; n < 2500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 45) void'(send_load(w, line, random_mask(), kind < 3 ? SCOPE_SYS : SCOPE_DEV));
    else if (kind < 72) void'(send_store(w, line, random_mask()));
    else if (kind < 80) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 96) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    else wait_cycles($urandom_range(10, 1));
  end
  regs_settle();
  u_l2.set_ack_error_rate(0);
  $display("%0d acknowledgement errors injected", u_l2.ack_errors_injected);
  regs_clear_errors();
endtask

// response beats with unknown tags under traffic
task automatic regs_test_unknown_tag();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(14 + i % 3, i));
  u_l2.set_random_latency(4, 40);
  u_l2.set_unknown_tag_rate(40);
  for (int unsigned n = 0; n < 2000; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = kind < 20 ? fresh_line() : pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 55) void'(send_load(w, line, random_mask()));
    else if (kind < 80) void'(send_store(w, line, random_mask()));
    else if (kind < 87) void'(send_acquire(w));
    else if (kind < 95) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else wait_cycles($urandom_range(10, 1));
    if (n == 100) begin
      u_l2.set_unknown_tag_rate(0);
      regs_settle();
      if (u_l2.unknown_tags_injected != 0) begin
        regs_expect_error(1 << ERR_LINK_TAG, ERR_LINK_TAG, '0, "unknown tag");
        regs_clear_errors();
      end
      u_l2.set_unknown_tag_rate(40);
    end
  end
  u_l2.set_unknown_tag_rate(0);
  regs_settle();
  $display("%0d unknown-tag beats injected", u_l2.unknown_tags_injected);
  if (u_l2.unknown_tags_injected == 0) u_ref.fail("no unknown-tag beat was injected");
  else regs_expect_error(1 << ERR_LINK_TAG, ERR_LINK_TAG, '0, "unknown tags under traffic");
  regs_clear_errors();
endtask

// Unknown-tag beats that mostly carry the tag of the next write-pool request, so that many
// arrive in the cycle just before that request and must be dropped.
task automatic regs_test_unknown_tag_next();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(14 + i % 3, 10 + i));
  u_l2.set_random_latency(4, 40);
  u_l2.set_unknown_tag_lowest(1'b1);
  u_l2.set_unknown_tag_rate(300);
  for (int unsigned n = 0; n < 1500; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t  line = kind < 10 ? fresh_line() : pool[$urandom_range(pool.size()-1, 0)];
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 30) void'(send_load(w, line, random_mask()));
    else if (kind < 55) void'(send_store(w, line, random_mask()));
    else if (kind < 70) begin
      void'(send_atomic(w, line, '1, AMO_ADD, 1'b0, 1'b1, SCOPE_DEV, atomic_operands(1'b0)));
    end else if (kind < 80) void'(send_reduce(w, line, '1));
    else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else wait_cycles($urandom_range(10, 1));
  end
  u_l2.set_unknown_tag_rate(0);
  u_l2.set_unknown_tag_lowest(1'b0);
  regs_settle();
  $display("%0d unknown-tag beats injected, %0d of them in the cycle before a request with their tag",
           u_l2.unknown_tags_injected, u_l2.unknown_tags_early);
  if (u_l2.unknown_tags_early == 0) u_ref.fail("no unknown-tag beat came just before its request");
  regs_expect_error(1 << ERR_LINK_TAG, ERR_LINK_TAG, '0, "unknown tags of the next request");
  regs_clear_errors();
endtask

// reset in mid-traffic, with a request waiting at the front side through the reset
task automatic regs_reset_now(int unsigned kind);
  logic [ApbDataW-1:0] data;
  req_t first;
  line_addr_t line = line_at(20, kind % 3);
  bit held;
  req_t held_req;
  regs_counts_t c;
  bit advance_due;
  coal_hold = 1'b1;
  case (kind % 4)
    0: first = make_req(OP_LOAD, 0, line, '1, SCOPE_DEV);
    1: first = make_req(OP_STORE, 1 % Waves, line, lane_bytes(32'h0000_00f0), SCOPE_DEV);
    2: first = make_req(OP_ACQUIRE, 2 % Waves, '0, '0, SCOPE_DEV);
    default: first = make_req(OP_RELEASE, 3 % Waves, '0, '0, SCOPE_SYS);
  endcase
  touch(line);
  u_coal.set_backpressure(0, 100, 50, 100);
  #0.25;
  held = u_coal.req_valid_o;
  held_req = u_coal.req_o;
  rst_n = 1'b0;
  @(posedge clk);
  @(negedge clk);

  // the front side offers a request, and the register port a write, while in reset
  void'(u_coal.push(first));
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = ApbCtrl;
  apb_pwdata = 32'hffff_ffff;
  @(negedge clk);
  apb_penable = 1'b1;
  @(negedge clk);
  apb_paddr   = ApbTimeout;
  apb_penable = 1'b0;
  @(negedge clk);
  apb_penable = 1'b1;
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;

  // what L2 performed stays; the rest of the pending stores is lost
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  @(negedge clk);
  regs_first_edge = 1;
  rst_n = 1'b1;
  @(posedge clk);
  @(negedge clk);
  coal_hold = 1'b0;
  if (!regs_first_accept) begin
    u_ref.fail($sformatf("request kind %0d not accepted in the first cycle after reset", kind));
  end
  apb_expect(ApbCtrl, 0, " after a write during reset");
  apb_expect(ApbTimeout, ApbTimeoutReset, " after a write during reset");
  apb_expect(ApbErrStatus, 0, " after reset");
  apb_expect(ApbErrInfo, 0, " after reset");

  // counters start from zero: only the requests offered through the reset have counted
  wait_quiet();
  wait_cycles(8);
  regs_read_counts(c);
  // a held load misses and tags the epoch, so an acquire behind it advances
  // whether a system load tags the epoch is left open
  advance_due = held && held_req.op == OP_LOAD && first.op == OP_ACQUIRE;
  if ((c.advance != advance_due && !(held_req.scope == SCOPE_SYS && c.advance == 0)) ||
      c.acquire != u_ref.acq_completed ||
      c.releases != u_ref.rel_completed || c.hit + c.miss != u_ref.loads_legal) begin
    u_ref.fail($sformatf(
               {
                 "counters after reset, first request %0d, held request %0b op %0d: %s, ",
                 "model %0d loads %0d acquires %0d releases"
               },
               first.op,
               held,
               held_req.op,
               regs_show(
                   c
               ),
               u_ref.loads_legal,
               u_ref.acq_completed,
               u_ref.rel_completed
               ));
  end
endtask

task automatic regs_test_reset();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 8; i++) pool.push_back(line_at(20 + i % 4, i % 3));
  for (int unsigned round = 0; round < 12; round++) begin
    int unsigned steps = $urandom_range(400, 20);
    u_l2.set_random_latency(4, 60);
    u_l2.set_credit_delay(0, 3);
    u_coal.set_backpressure(round % 2 ? 100 : 0, 100, 50, 100);

    // an error before the reset, with the interrupt enabled
    if (round % 3 == 0) begin
      apb_write(ApbCtrl, 32'h1);
      void'(issue(regs_bad(OP_STORE, 0, pool[0], 1)));
      void'(issue(regs_bad(OP_RELEASE, 0, pool[0], 1)));
    end
    for (int unsigned n = 0; n < steps; n++) begin
      int unsigned w = $urandom_range(Waves - 1, 0);
      int unsigned kind = $urandom_range(99, 0);
      line_addr_t  line = kind < 15 ? fresh_line() : pool[$urandom_range(pool.size()-1, 0)];
      while (u_coal.queued() > 3) @(posedge clk);
      if (kind < 45) void'(send_load(w, line, random_mask(), kind < 3 ? SCOPE_SYS : SCOPE_DEV));
      else if (kind < 72) void'(send_store(w, line, random_mask()));
      else if (kind < 82) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
      else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
      else if (kind < 96) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
      else wait_cycles($urandom_range(6, 1));
    end
    wait_cycles($urandom_range(round % 2 ? 30 : 3, 0));
    // requests not yet taken by the block are dropped with the reset
    while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
    regs_reset_now(round);

    // traffic right after the reset, then quiet
    for (int unsigned n = 0; n < 40; n++) begin
      int unsigned w = $urandom_range(Waves - 1, 0);
      line_addr_t  line = pool[$urandom_range(pool.size()-1, 0)];
      if (n % 5 == 4) void'(send_store(w, line, random_mask()));
      else void'(send_load(w, line, random_mask()));
    end
    u_coal.set_backpressure(0, 0, 0, 0);
    regs_settle();
  end
endtask

`TB_TEST("regs_access", regs_test_access())
`TB_TEST("regs_counters", regs_test_counters())
`TB_TEST("regs_illegal", regs_test_illegal())
`TB_TEST("link_read_error", regs_test_read_error())
`TB_TEST("link_ack_error", regs_test_ack_error())
`TB_TEST("link_unknown_tag", regs_test_unknown_tag())
`TB_TEST("link_unknown_tag_next", regs_test_unknown_tag_next())
`TB_TEST("reset_traffic", regs_test_reset())
