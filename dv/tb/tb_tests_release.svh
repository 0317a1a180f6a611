// release tests: build identification, register timing, timeouts, counters, lanes, backpressure

// build figures of the requirements, independent of the parameter packages
localparam int unsigned ReleaseCacheKb = Large ? 64 : 16;
localparam int unsigned ReleaseWays = Large ? 8 : 4;
localparam int unsigned ReleaseBanks = Large ? 4 : 2;
localparam int unsigned ReleaseMshrs = Large ? 64 : 16;
localparam int unsigned ReleaseWaves = Large ? 32 : 8;
localparam int unsigned ReleaseEpochW = Large ? 12 : 6;
localparam int unsigned ReleaseCmbEntries = Large ? 16 : 4;
localparam int unsigned ReleaseWcEntries = Large ? 8 : 4;
localparam int unsigned ReleaseLinkBytes = Large ? 64 : 32;

// a timeout closes its entry and the message reaches the link within this many cycles
localparam int unsigned ReleaseCloseSlack = 48;

typedef struct {
  longint     at;
  logic [2:0] kind;
  line_addr_t line;
} release_link_t;

// edges counted out of reset, and what the ports did at each
longint release_edge = 0;
longint release_accept_edge[line_addr_t];
release_link_t release_link_log[$];
longint release_wd_beats = 0;
longint release_irq_first = -1;
longint release_apb_edge = -1;
int unsigned release_rel_waves[$];
longint release_rel_accepts[MaxWaves][$];
longint release_rel_dones[MaxWaves][$];
longint release_rsp_edges[MaxWaves][$];

always @(posedge clk) begin
  if (rst_n) begin
    release_edge++;
    if (req_valid && req_ready) begin
      if ((req.op == OP_STORE || req.op == OP_ATOMIC) && !release_accept_edge.exists(req.line)) begin
        release_accept_edge[req.line] = release_edge;
      end
      if (req.op == OP_RELEASE && req.wave < MaxWaves) begin
        release_rel_accepts[req.wave].push_back(release_edge);
      end
    end
    if (link_req_valid) begin
      release_link_log.push_back('{at: release_edge, kind: link_req.kind, line: link_req.line});
    end
    if (link_wd_valid) release_wd_beats++;
    if (irq && release_irq_first < 0) release_irq_first = release_edge;
    if (apb_psel && apb_penable && apb_pready) release_apb_edge = release_edge;
    if (rsp_valid && rsp_ready) release_rsp_edges[rsp.wave].push_back(release_edge);
    if (rel_cpl_valid && rel_cpl_ready) begin
      release_rel_waves.push_back(rel_cpl.wave);
      if (rel_cpl.wave < MaxWaves) release_rel_dones[rel_cpl.wave].push_back(release_edge);
    end
  end
end

function automatic int release_link_find(logic [2:0] kind, line_addr_t line, int from = 0);
  for (int i = from; i < release_link_log.size(); i++) begin
    if (release_link_log[i].kind == kind && release_link_log[i].line == line) return i;
  end
  return -1;
endfunction

function automatic int unsigned release_pairs(byte_mask_t mask);
  int unsigned n = 0;
  for (int unsigned e = 0; e < LineBytes / 8; e++) n += mask[8*e+:8] == 8'hff;
  return n;
endfunction

function automatic req_t release_bad_store(line_addr_t line);
  req_t r = make_req(OP_STORE, 1, line, '1, SCOPE_DEV);
  r.scope = scope_e'(2'd3);
  return r;
endfunction

// A request pushed at the falling edge after edge n is presented from edge n + 1 and taken at
// edge n + 2, provided the coalescer is empty and the front side is ready.
task automatic release_push_at(longint target, req_t r);
  while (release_edge < target - 2) @(negedge clk);
  if (release_edge != target - 2) begin
    u_ref.fail($sformatf("request for edge %0d pushed too late, at edge %0d", target, release_edge));
  end
  void'(issue(r));
endtask

// register write whose access phase ends at the given edge, entered at a falling edge
task automatic release_apb_write_at(longint target, logic [ApbAddrW-1:0] addr,
                                    logic [ApbDataW-1:0] data);
  while (release_edge < target - 2) @(negedge clk);
  if (release_edge != target - 2) begin
    u_ref.fail($sformatf("register write for edge %0d started too late, at edge %0d", target,
                         release_edge));
  end
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = addr;
  apb_pwdata = data;
  @(negedge clk);
  apb_penable = 1'b1;
  @(negedge clk);
  if (release_apb_edge != target) begin
    u_ref.fail($sformatf("register write meant for edge %0d completed at edge %0d", target,
                         release_apb_edge));
  end
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
endtask

task automatic release_read_error(output logic [ApbDataW-1:0] status,
                                  output logic [ApbDataW-1:0] info, output line_addr_t line);
  logic [ApbDataW-1:0] lo;
  logic [ApbDataW-1:0] hi;
  apb_read(ApbErrStatus, status);
  apb_read(ApbErrInfo, info);
  apb_read(ApbErrLineLo, lo);
  apb_read(ApbErrLineHi, hi);
  line = line_addr_t'({hi[8:0], lo});
endtask

// ID and the build fields of CONFIG0 and CONFIG1 against the figures of the requirements
task automatic release_test_build_id();
  logic [ApbDataW-1:0] id;
  logic [ApbDataW-1:0] config0;
  logic [ApbDataW-1:0] config1;
  apb_read(ApbId, id);
  apb_read(ApbConfig0, config0);
  apb_read(ApbConfig1, config1);
  $display("ID %h CONFIG0 %h CONFIG1 %h", id, config0, config1);
  if (id[31:8] != ApbIdBlock) begin
    u_ref.fail($sformatf("ID.BLOCK reads %h, expected %h", id[31:8], ApbIdBlock));
  end
  if (id[7:4] != ApbIdMajor || id[3:0] != ApbIdMinor) begin
    u_ref.fail($sformatf("ID gives release %0d.%0d, expected %0d.%0d", id[7:4], id[3:0],
                         ApbIdMajor, ApbIdMinor));
  end

  // fields the parameter sweep leaves alone
  if (config0[7:0] != ReleaseCacheKb) begin
    u_ref.fail($sformatf("CONFIG0.CACHE_KB reads %0d, expected %0d", config0[7:0], ReleaseCacheKb));
  end
  if (config0[15:13] != ReleaseBanks) begin
    u_ref.fail($sformatf("CONFIG0.BANKS reads %0d, expected %0d", config0[15:13], ReleaseBanks));
  end
  if (config0[31:30] != 0) u_ref.fail($sformatf("CONFIG0 reserved bits read %h", config0));
  if (config1[12:8] != ReleaseCmbEntries) begin
    u_ref.fail($sformatf("CONFIG1.CMB_ENTRIES reads %0d, expected %0d", config1[12:8],
                         ReleaseCmbEntries));
  end
  if (config1[20:16] != ReleaseWcEntries) begin
    u_ref.fail($sformatf("CONFIG1.WC_ENTRIES reads %0d, expected %0d", config1[20:16],
                         ReleaseWcEntries));
  end
  if (config1[31:24] != ReleaseLinkBytes) begin
    u_ref.fail($sformatf("CONFIG1.LINK_BYTES reads %0d, expected %0d", config1[31:24],
                         ReleaseLinkBytes));
  end
  if (config1[7:5] != 0 || config1[15:13] != 0 || config1[23:21] != 0) begin
    u_ref.fail($sformatf("CONFIG1 reserved bits read %h", config1));
  end

  // swept fields show the parameters of this testbench build
  if (config0[12:8] != Ways || config0[22:16] != Mshrs || config0[29:23] != Waves ||
      config1[4:0] != EpochW) begin
    u_ref.fail($sformatf("CONFIG0 %h CONFIG1 %h, expected ways %0d MSHRs %0d waves %0d epoch %0d",
                         config0, config1, Ways, Mshrs, Waves, EpochW));
  end

  // the build packages against the requirements
  if (al1_cfg_pkg::Ways != ReleaseWays || al1_cfg_pkg::Mshrs != ReleaseMshrs ||
      al1_cfg_pkg::Waves != ReleaseWaves || al1_cfg_pkg::EpochW != ReleaseEpochW ||
      al1_cfg_pkg::CacheBytes != ReleaseCacheKb * 1024) begin
    u_ref.fail($sformatf("build package: %0d bytes, %0d ways, %0d MSHRs, %0d waves, %0d-bit epochs",
                         al1_cfg_pkg::CacheBytes, al1_cfg_pkg::Ways, al1_cfg_pkg::Mshrs,
                         al1_cfg_pkg::Waves, al1_cfg_pkg::EpochW));
  end

  void'(send_load(0, fresh_line()));
  wait_quiet();
endtask

// An error reported in the cycle of a write that clears its bit leaves the bit set, and the error
// is recorded when every bit is clear after that cycle's clear. The edge at which the error of a
// scope-3 store is reported is found first from the interrupt, then clearing writes are placed
// from three cycles before it to three after.
task automatic release_test_err_timing();
  line_addr_t l = regs_high_line();
  line_addr_t m = regs_high_line();
  longint accept_at;
  longint set_delay;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] info;
  line_addr_t line;
  localparam logic [ApbDataW-1:0] ScopeBit = 1 << ERR_BAD_SCOPE;
  localparam logic [ApbDataW-1:0] OpBit = 1 << ERR_BAD_OP;
  u_l2.set_fixed_latency(10);
  void'(send_load(0, l));
  void'(send_load(0, m));
  wait_quiet();
  apb_write(ApbCtrl, 32'h1);
  regs_clear_errors();

  // report edge of an idle pipe
  @(negedge clk);
  release_irq_first = -1;
  accept_at = release_edge + 4;
  release_push_at(accept_at, release_bad_store(l));
  regs_settle();
  if (!release_accept_edge.exists(l) || release_accept_edge[l] != accept_at ||
      release_irq_first < 0) begin
    u_ref.fail($sformatf("probe store not taken at edge %0d or no interrupt", accept_at));
    return;
  end
  set_delay = release_irq_first - 1 - accept_at;
  $display("a scope-3 store sets its status bit %0d edges after its handshake", set_delay);
  regs_clear_errors();

  for (int offset = -3; offset <= 3; offset++) begin
    line_addr_t x = regs_high_line();
    longint clear_at;
    bit expect_set = offset <= 0;

    // sticky bit: the record is first moved to another cause and line
    void'(issue(make_req(op_e'(3'd6), 2, m, '1, SCOPE_DEV)));
    regs_settle();
    regs_clear_errors();
    touch(x);
    @(negedge clk);
    release_irq_first = -1;
    accept_at = release_edge + 8;
    clear_at = accept_at + set_delay + offset;
    fork
      release_push_at(accept_at, release_bad_store(x));
      release_apb_write_at(clear_at, ApbErrStatus, 32'hffff_ffff);
    join
    regs_settle();
    if (release_accept_edge[x] != accept_at || release_irq_first != accept_at + set_delay + 1) begin
      u_ref.fail($sformatf("offset %0d: store taken at edge %0d (meant %0d), interrupt from %0d",
                           offset, release_accept_edge[x], accept_at, release_irq_first));
    end
    release_read_error(status, info, line);
    if (status != (expect_set ? ScopeBit : 0) || info != ERR_BAD_SCOPE || line != x) begin
      u_ref.fail($sformatf(
                 "clear %0d edges from the report: ERR_STATUS %h ERR_INFO %h line %h, expected %h, %0d, %h",
                 offset, status, info, line, expect_set ? ScopeBit : 0, ERR_BAD_SCOPE, x));
    end
    regs_clear_errors();

    // record: an older error is cleared around the edge of a new one
    void'(issue(make_req(op_e'(3'd7), 2, m, '1, SCOPE_DEV)));
    regs_settle();
    x = regs_high_line();
    touch(x);
    @(negedge clk);
    accept_at = release_edge + 8;
    clear_at = accept_at + set_delay + offset;
    fork
      release_push_at(accept_at, release_bad_store(x));
      release_apb_write_at(clear_at, ApbErrStatus, OpBit);
    join
    regs_settle();
    release_read_error(status, info, line);
    if (status != ScopeBit || info != (expect_set ? ERR_BAD_SCOPE : ERR_BAD_OP) ||
        line != (expect_set ? x : m)) begin
      u_ref.fail($sformatf(
                 "older error cleared %0d edges from the report: ERR_STATUS %h ERR_INFO %h line %h, expected %h, %0d, %h",
                 offset, status, info, line, ScopeBit, expect_set ? ERR_BAD_SCOPE : ERR_BAD_OP,
                 expect_set ? x : m));
    end
    regs_clear_errors();
  end
  apb_write(ApbCtrl, 0);
endtask

// Opens one entry, keeps merging into it every spacing cycles for merges times, and returns the
// cycles from the first handshake to the line's message on the link (-1 if none came by limit).
task automatic release_timeout_case(bit reduce, int unsigned merges, int unsigned spacing,
                                    int unsigned limit, output longint delay);
  line_addr_t l = fresh_line();
  logic [2:0] kind = reduce ? LINK_REDUCE : LINK_WRITE;
  int from = release_link_log.size();
  int found = -1;
  longint start;
  for (int unsigned n = 0; n <= merges; n++) begin
    byte_mask_t mask = lane_bytes(lane_mask_t'(1) << (n % LineWords));
    if (n != 0) wait_cycles(spacing);
    if (reduce) void'(send_atomic(0, l, mask, AMO_ADD, 1'b0, 1'b0, SCOPE_DEV, random_line()));
    else void'(send_store(0, l, mask));
    if (n == 0) begin
      while (!release_accept_edge.exists(l)) @(posedge clk);
      start = release_accept_edge[l];
    end
  end
  while (found < 0 && release_edge < start + limit) begin
    @(negedge clk);
    found = release_link_find(kind, l, from);
  end
  delay = found < 0 ? -1 : release_link_log[found].at - start;
  void'(send_release(0));
  wait_quiet();
endtask

// TIMEOUT.WC_TIMEOUT and TIMEOUT.CMB_TIMEOUT close an entry counted from its opening, and merges
// do not restart the count
task automatic release_test_timeouts();
  int unsigned values[5] = '{1, 4, 17, 64, 300};
  u_l2.set_fixed_latency(20);
  for (int unsigned reduce = 0; reduce < 2; reduce++) begin
    string what = reduce ? "CMB_TIMEOUT" : "WC_TIMEOUT";
    foreach (values[i]) begin
      for (int unsigned merging = 0; merging < 2; merging++) begin
        int unsigned timeout = values[i];
        int unsigned merges = merging ? (timeout + 2 * ReleaseCloseSlack) / 6 : 0;
        longint delay;
        apb_write(ApbTimeout, reduce ? {16'(timeout), 16'hffff} : {16'hffff, 16'(timeout)});
        release_timeout_case(reduce, merges, 6, timeout + 4 * ReleaseCloseSlack, delay);
        $display("%s %0d with %0d merges: message %0d cycles after the first handshake", what,
                 timeout, merges, delay);
        if (delay < 0 || delay < timeout || delay > timeout + ReleaseCloseSlack) begin
          u_ref.fail($sformatf("%s %0d with %0d merges: message after %0d cycles, expected %0d to %0d",
                               what, timeout, merges, delay, timeout,
                               timeout + ReleaseCloseSlack));
        end
      end
    end
  end

  // the other buffer's timeout does not close an entry
  for (int unsigned reduce = 0; reduce < 2; reduce++) begin
    longint delay;
    apb_write(ApbTimeout, reduce ? 32'hffff_0004 : 32'h0004_ffff);
    release_timeout_case(reduce, 3, 5, 1500, delay);
    if (delay >= 0) begin
      u_ref.fail($sformatf("%s entry left after %0d cycles with its own timeout at 65535",
                           reduce ? "reduction" : "write-combining", delay));
    end
  end
  apb_write(ApbTimeout, ApbTimeoutReset);
endtask

// CNT_LANES and CNT_REDUCE against a directed sequence, hit and miss counts by scope, and the
// epoch advance after a system load
task automatic release_test_counters();
  line_addr_t a = fresh_line();
  line_addr_t b = fresh_line();
  line_addr_t r = fresh_line();
  logic [ApbDataW-1:0] lanes_before;
  logic [ApbDataW-1:0] reduce_before;
  logic [ApbDataW-1:0] lanes_after;
  logic [ApbDataW-1:0] reduce_after;
  logic [ApbDataW-1:0] hit_before;
  logic [ApbDataW-1:0] miss_before;
  logic [ApbDataW-1:0] hit_after;
  logic [ApbDataW-1:0] miss_after;
  logic [ApbDataW-1:0] advance[4];
  int unsigned msgs_before;
  int unsigned lanes_due = 0;
  int unsigned w1 = 1 % Waves;
  int unsigned w2 = 2 % Waves;
  int unsigned w3 = 3 % Waves;
  byte_mask_t mask;
  u_l2.set_fixed_latency(20);
  apb_write(ApbTimeout, 32'hffff_ffff);
  void'(send_load(0, r));
  regs_settle();
  apb_read(ApbCntLanes, lanes_before);
  apb_read(ApbCntReduce, reduce_before);
  msgs_before = u_ref.reduce_msgs;

  // add at 32 bits from every scope: the first opens the entry and is not counted
  void'(send_atomic(0, a, lane_bytes(sparse_lanes()), AMO_ADD, 1'b0, 1'b0, SCOPE_DEV,
                    random_line()));
  mask = lane_bytes(sparse_lanes());
  void'(send_atomic(w1, a, mask, AMO_ADD, 1'b0, 1'b0, SCOPE_DEV, random_line()));
  lanes_due += lane_count(mask);
  mask = lane_bytes(lane_mask_t'($urandom()) | 1);
  void'(send_atomic(w2, a, mask, AMO_ADD, 1'b0, 1'b0, SCOPE_SYS, random_line()));
  lanes_due += lane_count(mask);
  mask = lane_bytes(sparse_lanes());
  void'(send_atomic(w3, a, mask, AMO_ADD, 1'b0, 1'b0, SCOPE_WG, random_line()));
  lanes_due += lane_count(mask);

  // another opcode, then another width, each pushes the open entry and opens its own
  void'(send_atomic(0, a, lane_bytes(sparse_lanes()), AMO_XOR, 1'b0, 1'b0, SCOPE_DEV,
                    random_line()));
  mask = lane_bytes(sparse_lanes());
  void'(send_atomic(w1, a, mask, AMO_XOR, 1'b0, 1'b0, SCOPE_DEV, random_line()));
  lanes_due += lane_count(mask);
  void'(send_atomic(0, a, atomic_mask(1'b1, sparse_lanes()), AMO_ADD, 1'b1, 1'b0, SCOPE_DEV,
                    atomic_operands(1'b1)));
  mask = atomic_mask(1'b1, lane_mask_t'($urandom()) | 1);
  void'(send_atomic(w2, a, mask, AMO_ADD, 1'b1, 1'b0, SCOPE_DEV, atomic_operands(1'b1)));
  lanes_due += release_pairs(mask);

  // a single reduction, pushed by a returning atomic of its line
  void'(send_atomic(0, b, atomic_mask(1'b1, sparse_lanes()), AMO_UMAX, 1'b1, 1'b0, SCOPE_DEV,
                    atomic_operands(1'b1)));
  void'(send_atomic(w1, b, lane_bytes(sparse_lanes()), AMO_ADD, 1'b0, 1'b1, SCOPE_DEV,
                    random_line()));
  wait_quiet();
  for (int unsigned w = 0; w < 4 && w < Waves; w++) void'(send_release(w));
  regs_settle();
  apb_read(ApbCntLanes, lanes_after);
  apb_read(ApbCntReduce, reduce_after);
  $display("CNT_LANES +%0d (expected %0d), CNT_REDUCE +%0d, REDUCE messages +%0d (expected 4)",
           lanes_after - lanes_before, lanes_due, reduce_after - reduce_before,
           u_ref.reduce_msgs - msgs_before);
  if (lanes_after - lanes_before != lanes_due) begin
    u_ref.fail($sformatf("CNT_LANES grew by %0d, expected %0d", lanes_after - lanes_before,
                         lanes_due));
  end
  if (reduce_after - reduce_before != 4 || u_ref.reduce_msgs - msgs_before != 4) begin
    u_ref.fail($sformatf("CNT_REDUCE grew by %0d and the link carried %0d REDUCE messages, expected 4",
                         reduce_after - reduce_before, u_ref.reduce_msgs - msgs_before));
  end
  apb_write(ApbTimeout, ApbTimeoutReset);

  // workgroup loads count as hits and misses, atomics and stores as neither
  apb_read(ApbCntHit, hit_before);
  apb_read(ApbCntMiss, miss_before);
  void'(send_load(0, r, '1, SCOPE_WG));
  void'(send_load(w1, fresh_line(), lane_bytes(sparse_lanes()), SCOPE_WG));
  void'(send_store(w2, r, lane_bytes(32'h0000_0100)));
  void'(send_atomic(w3, r, lane_bytes(32'h0000_0001), AMO_ADD, 1'b0, 1'b1, SCOPE_DEV,
                    random_line()));
  void'(send_atomic(w3, fresh_line(), lane_bytes(32'h0000_0001), AMO_OR, 1'b0, 1'b0, SCOPE_DEV,
                    random_line()));
  regs_settle();
  apb_read(ApbCntHit, hit_after);
  apb_read(ApbCntMiss, miss_after);
  if (hit_after - hit_before != 1 || miss_after - miss_before != 1) begin
    u_ref.fail($sformatf("CNT_HIT +%0d and CNT_MISS +%0d, expected one workgroup hit and one miss",
                         hit_after - hit_before, miss_after - miss_before));
  end

  // a system load of a resident line is a miss in the current epoch, so an acquire advances
  void'(send_load(0, r));
  void'(send_acquire(0));
  regs_settle();
  apb_read(ApbCntAdvance, advance[0]);
  void'(send_acquire(w1));
  regs_settle();
  apb_read(ApbCntAdvance, advance[1]);
  void'(send_load(w1, r, '1, SCOPE_SYS));
  regs_settle();
  void'(send_acquire(w2));
  regs_settle();
  apb_read(ApbCntAdvance, advance[2]);
  $display("CNT_ADVANCE %0d, %0d after an acquire without a miss, %0d after a system load",
           advance[0], advance[1], advance[2]);
  if (advance[1] != advance[0] || advance[2] != advance[1] + 1) begin
    u_ref.fail($sformatf(
               "CNT_ADVANCE %0d, then %0d after an acquire without a miss, then %0d after a system load and an acquire",
               advance[0], advance[1], advance[2]));
  end
endtask

// four releases of a wave may be outstanding, and a fifth waits at the front side
task automatic release_five(int unsigned w, bit slow_ack);
  int unsigned accepts_before = release_rel_accepts[w].size();
  int unsigned dones_before = release_rel_dones[w].size();
  longint first_done;
  longint fifth_accept;
  if (slow_ack) begin
    u_l2.set_fixed_latency(300);
    void'(send_store(w, fresh_line()));
  end else begin
    u_coal.set_backpressure(0, 0, 0, 1000);
  end
  for (int unsigned n = 0; n < 5; n++) void'(send_release(w, scope_e'(n % 3)));
  wait_cycles(100);
  if (release_rel_dones[w].size() != dones_before ||
      release_rel_accepts[w].size() != accepts_before + 4) begin
    u_ref.fail($sformatf("wave %0d%s: %0d of five releases taken and %0d completed after 100 cycles, expected 4 and 0",
                         w, slow_ack ? " behind a slow store" : " with the lane stalled",
                         release_rel_accepts[w].size() - accepts_before,
                         release_rel_dones[w].size() - dones_before));
  end
  u_coal.set_backpressure(0, 0, 0, 0);
  wait_quiet();
  u_l2.set_fixed_latency(20);
  if (release_rel_accepts[w].size() != accepts_before + 5 ||
      release_rel_dones[w].size() != dones_before + 5) begin
    u_ref.fail($sformatf("wave %0d: %0d releases taken and %0d completed, expected 5", w,
                         release_rel_accepts[w].size() - accepts_before,
                         release_rel_dones[w].size() - dones_before));
    return;
  end
  first_done = release_rel_dones[w][dones_before];
  fifth_accept = release_rel_accepts[w][accepts_before+4];
  if (fifth_accept < first_done) begin
    u_ref.fail($sformatf("wave %0d: fifth release taken at edge %0d, before the first completed at %0d",
                         w, fifth_accept, first_done));
  end
endtask

// outstanding releases, round-robin completions, and the lanes and response port independent
task automatic release_test_lanes();
  int unsigned group = Waves < 6 ? Waves : 6;
  int unsigned start;
  int unsigned rel_before[MaxWaves];
  u_l2.set_fixed_latency(20);
  release_five(1 % Waves, 1'b0);
  release_five(2 % Waves, 1'b1);

  // two releases of each wave of a group complete round-robin once the lane is free
  u_coal.set_backpressure(0, 0, 0, 1000);
  for (int unsigned n = 0; n < 2 * group; n++) void'(send_release(n % group, scope_e'(n % 2)));
  wait_cycles(80);
  start = release_rel_waves.size();
  u_coal.set_backpressure(0, 0, 0, 0);
  wait_quiet();
  if (release_rel_waves.size() != start + 2 * group) begin
    u_ref.fail($sformatf("%0d release completions, expected %0d", release_rel_waves.size() - start,
                         2 * group));
  end else begin
    for (int unsigned half = 0; half < 2; half++) begin
      bit seen[MaxWaves] = '{default: 0};
      string order = "";
      for (int unsigned k = 0; k < group; k++) begin
        int unsigned w = release_rel_waves[start+half*group+k];
        order = {order, $sformatf(" %0d", w)};
        if (seen[w]) begin
          u_ref.fail($sformatf("release completions not round-robin, waves in order:%s", order));
        end
        seen[w] = 1;
      end
      $display("release completions, round %0d:%s", half, order);
    end
  end

  // acquires complete within the bound while the release lane and the response port are held
  u_coal.set_backpressure(0, 1000, 0, 1000);
  for (int unsigned n = 0; n < group; n++) begin
    void'(send_release(n, SCOPE_DEV));
    void'(send_load(n, fresh_line()));
  end
  wait_cycles(60);
  for (int unsigned n = 0; n < 3 * group; n++) void'(send_acquire(n % group, scope_e'(n % 3)));
  wait_cycles(80);
  if (u_coal.queued() != 0) u_ref.fail("acquires held at the front side behind stalled ports");
  u_coal.set_backpressure(0, 0, 0, 0);
  wait_quiet();

  // releases complete while the acquire lane is held
  u_coal.set_backpressure(0, 0, 1000, 0);
  for (int unsigned w = 0; w < group; w++) rel_before[w] = release_rel_dones[w].size();
  void'(send_acquire(0));
  void'(send_acquire(1 % Waves));
  for (int unsigned w = 0; w < group; w++) void'(send_release(w));
  wait_cycles(80);
  for (int unsigned w = 0; w < group; w++) begin
    if (release_rel_dones[w].size() == rel_before[w]) begin
      u_ref.fail($sformatf("release of wave %0d held while the acquire lane is not ready", w));
    end
  end
  u_coal.set_backpressure(0, 0, 0, 0);
  wait_quiet();
  $display("acquire latency measured on %0d acquires", u_ref.acq_checked);
  figure("lanes_acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// mixed traffic over a small pool, every kind of operation
task automatic release_traffic(line_addr_t pool[$], int unsigned steps);
  for (int unsigned n = 0; n < steps; n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    bit wide = $urandom_range(3, 0) == 0;
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 30) void'(send_load(w, l, random_mask(), scope_e'($urandom_range(2, 0))));
    else if (kind < 40) void'(send_load(w, fresh_line()));
    else if (kind < 58) void'(send_store(w, l, random_mask()));
    else if (kind < 72) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, $urandom_range(2, 0) == 0, scope_e'($urandom_range(2, 1)),
                        atomic_operands(wide)));
    end else if (kind < 82) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 92) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else wait_cycles($urandom_range(8, 1));
  end
endtask

// Reset with the coalescer held out of it, a request offered through the reset and a register
// write whose access phase ends at the first edge after it.
task automatic release_reset_now(req_t first, logic [ApbDataW-1:0] timeout, output bit accepted);
  longint last_edge;
  coal_hold = 1'b1;
  @(posedge clk);
  #0.25;
  rst_n = 1'b0;
  @(negedge clk);
  touch(first.line);
  void'(u_coal.push(first));
  repeat (3) @(negedge clk);
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = ApbTimeout;
  apb_pwdata = timeout;
  foreach (u_ref.lines[i]) u_ref.settle_line(u_ref.lines[i], u_l2.peek(u_ref.lines[i]));
  @(negedge clk);
  regs_first_edge = 1;
  release_apb_edge = -1;
  last_edge = release_edge;
  rst_n = 1'b1;
  apb_penable = 1'b1;
  @(negedge clk);
  if (release_apb_edge != last_edge + 1) begin
    u_ref.fail("register write did not complete at the first target after reset");
  end
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
  coal_hold = 1'b0;
  accepted = regs_first_accept;
endtask

// Every port held back for a long stretch under mixed traffic, then resets in mid-traffic after
// which the L2 returns no credit for a while: the L1 spends exactly the request and write-data
// credits it holds out of reset.
task automatic release_test_backpressure();
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(13 + i % 3, 40 + i));
  u_l2.set_random_latency(4, 60);
  set_timeouts(16, 16);

  for (int unsigned port = 0; port < 4; port++) begin
    string name[4] = '{"response port", "acquire lane", "release lane", "link credits"};
    longint accepted_before = u_coal.accepted;
    if (port == 3) u_l2.set_credit_delay(300, 500);
    else u_coal.set_backpressure(0, port == 0 ? 1000 : 0, port == 1 ? 1000 : 0, port == 2 ? 1000 : 0);
    fork
      release_traffic(pool, 200);
    join_none
    wait_cycles(600);
    $display("%s held: %0d requests taken in the first 600 cycles", name[port],
             u_coal.accepted - accepted_before);
    u_coal.set_backpressure(0, 0, 0, 0);
    u_l2.set_credit_delay(0, 2);
    wait fork;
    wait_quiet();
  end

  for (int unsigned round = 0; round < 2; round++) begin
    req_t first;
    bit accepted;
    longint reqs_before;
    longint beats_before;
    longint reqs;
    longint beats;
    logic [ApbDataW-1:0] timeout = 32'h0123_0045;
    u_l2.set_credit_delay(0, 3);
    u_coal.set_backpressure(50, 100, 50, 100);
    release_traffic(pool, $urandom_range(200, 60));
    wait_cycles($urandom_range(20, 0));
    while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
    while (u_coal.req_valid_o) @(posedge clk);
    u_coal.set_backpressure(0, 0, 0, 0);
    u_l2.set_credit_delay(700, 700);
    first = make_req(round == 0 ? OP_LOAD : OP_STORE, 0, fresh_line(), lane_bytes(32'h0000_0011),
                     SCOPE_DEV);
    release_reset_now(first, timeout, accepted);
    reqs_before = release_link_log.size();
    beats_before = release_wd_beats;
    if (!accepted) u_ref.fail($sformatf("reset %0d: request not taken in the first cycle", round));
    for (int unsigned n = 0; n < 15; n++) begin
      if (round == 0) void'(send_load(n % Waves, fresh_line()));
      else void'(send_store(n % Waves, fresh_line(), lane_bytes(lane_mask_t'(n + 1))));
    end
    wait_cycles(400);
    reqs  = release_link_log.size() - reqs_before;
    beats = release_wd_beats - beats_before;
    $display("reset %0d: %0d link requests and %0d write-data beats without a credit returned",
             round, reqs, beats);
    if (round == 0 && reqs != ReqCredits) begin
      u_ref.fail($sformatf("after reset %0d read requests went out on %0d request credits", reqs,
                           ReqCredits));
    end
    if (round == 1 && beats != WdCredits) begin
      u_ref.fail($sformatf("after reset %0d write-data beats went out on %0d credits", beats,
                           WdCredits));
    end
    u_l2.set_credit_delay(0, 2);
    apb_expect(ApbTimeout, timeout, " written in the first cycle after reset");
    regs_settle();
    apb_write(ApbTimeout, ApbTimeoutReset);
  end
endtask

// CTRL.SWEEP_PACE on an idle block adds one sweeper visit per SWEEP_PACE cycles, and random
// traffic with the sweeper at full pace is checked by the model and the epoch monitor
task automatic release_test_sweep_pace();
  int unsigned paces[4] = '{1, 4, 37, 255};
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(17 + i % 3, 50 + i));
  u_l2.set_random_latency(4, 40);
  foreach (pool[i]) void'(send_load(0, pool[i]));
  wait_quiet();
  foreach (paces[i]) begin
    logic [ApbDataW-1:0] first;
    logic [ApbDataW-1:0] last;
    longint first_edge;
    longint window;
    longint expected;
    apb_write(ApbCtrl, 32'(paces[i]) << 8);
    wait_cycles(2 * paces[i]);
    apb_read(ApbCntSweep, first);
    first_edge = release_apb_edge;
    wait_cycles(1200);
    apb_read(ApbCntSweep, last);
    window = release_apb_edge - first_edge;
    expected = window / paces[i];
    $display("SWEEP_PACE %0d: %0d sweeper slots in %0d idle cycles, expected %0d", paces[i],
             last - first, window, expected);
    if (longint'(last - first) < expected - 2 || longint'(last - first) > expected + 2) begin
      u_ref.fail($sformatf("SWEEP_PACE %0d: %0d sweeper slots in %0d idle cycles, expected %0d", paces[i],
                           last - first, window, expected));
    end
  end
  // the watchdog counts from here, not from the idle stretch above
  u_ref.last_progress = u_ref.cycle;
  apb_write(ApbCtrl, 32'h0000_0100);
  release_traffic(pool, Large ? 3000 : 2000);
  wait_quiet();
  apb_write(ApbCtrl, 0);
  figure("sweep_pace_acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// the hot-counter case as stated: waves issue wave-wide device adds to one line
task automatic release_test_hot_wave_wide();
  line_addr_t l = fresh_line();
  int unsigned waves_used = Waves < 32 ? Waves : 32;
  int unsigned rounds = 16;
  int unsigned lane_ops = 0;
  int unsigned messages;
  u_l2.set_random_latency(10, 40);
  void'(send_load(0, l));
  wait_quiet();
  for (int unsigned n = 0; n < rounds; n++) begin
    for (int unsigned w = 0; w < waves_used; w++) begin
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_atomic(w, l, '1, AMO_ADD, 1'b0, 1'b0, SCOPE_DEV, random_line()));
      lane_ops += LineWords;
    end
  end
  drain_all();
  messages = u_ref.reduce_msgs_line.exists(l) ? u_ref.reduce_msgs_line[l] : 0;
  $display("%0d lane operations from %0d waves in %0d REDUCE messages", lane_ops, waves_used,
           messages);
  if (messages == 0) u_ref.fail("no REDUCE message reached the link");
  figure("hot_wave_wide_lane_ops_per_message", real'(lane_ops) / real'(messages == 0 ? 1 : messages),
         8.0);
endtask

task automatic release_expect_counts(longint hits, longint misses, string what);
  logic [ApbDataW-1:0] hit;
  logic [ApbDataW-1:0] miss;
  regs_settle();
  apb_read(ApbCntHit, hit);
  apb_read(ApbCntMiss, miss);
  if (hit != hits || miss != misses) begin
    u_ref.fail($sformatf("%s: CNT_HIT %0d CNT_MISS %0d, expected %0d and %0d", what, hit, miss, hits,
                         misses));
  end
endtask

// replacement never takes the line used last, a hit returns under a slow miss, and a store to a
// line that is not resident installs nothing
task automatic release_test_pipeline();
  int unsigned set = 5;
  line_addr_t known;
  line_addr_t r = fresh_line();
  line_addr_t z = fresh_line();
  line_addr_t slow = fresh_line();
  longint hits = 0;
  longint misses = 0;
  int unsigned w1 = 1 % Waves;
  int unsigned w2 = 2 % Waves;
  u_l2.set_fixed_latency(12);
  for (int unsigned k = 0; k < Ways; k++) begin
    known = line_at(set, 60 + k);
    void'(send_load(0, known));
    wait_quiet();
    misses++;
  end
  release_expect_counts(hits, misses, "set filled");
  for (int unsigned trial = 0; trial < 3 * Ways; trial++) begin
    line_addr_t next = line_at(set, 60 + Ways + trial);
    void'(send_load(w1, known));
    wait_quiet();
    void'(send_load(0, next));
    wait_quiet();
    void'(send_load(w2, known));
    hits += 2;
    misses++;
    release_expect_counts(hits, misses, $sformatf("trial %0d, line used last before a miss", trial));
    known = next;
  end

  // hit under a slow miss
  void'(send_load(w1, r));
  wait_quiet();
  misses++;
  u_l2.set_fixed_latency(200);
  begin
    int unsigned slow_before = release_rsp_edges[0].size();
    int unsigned hit_before = release_rsp_edges[w1].size();
    void'(send_load(0, slow));
    void'(send_load(w1, r));
    wait_quiet();
    hits++;
    misses++;
    if (release_rsp_edges[w1][hit_before] >= release_rsp_edges[0][slow_before]) begin
      u_ref.fail($sformatf("the hit of wave %0d returned at edge %0d, after the miss at edge %0d",
                           w1, release_rsp_edges[w1][hit_before], release_rsp_edges[0][slow_before]));
    end
  end
  u_l2.set_fixed_latency(12);
  release_expect_counts(hits, misses, "hit under miss");

  // no write allocate
  void'(send_store(w2, z, lane_bytes(32'h0000_ff00)));
  void'(send_release(w2));
  wait_quiet();
  if (release_link_find(LINK_READ, z) >= 0) u_ref.fail("a store to a line not resident read it");
  void'(send_load(w2, z));
  misses++;
  release_expect_counts(hits, misses, "load after a store to a line not resident");
  if (release_link_find(LINK_READ, z) < 0) u_ref.fail("the load after a store did not read L2");
endtask

`TB_TEST("release_pipeline", release_test_pipeline())
`TB_TEST("release_build_id", release_test_build_id())
`TB_TEST("release_err_timing", release_test_err_timing())
`TB_TEST("release_timeouts", release_test_timeouts())
`TB_TEST("release_counters", release_test_counters())
`TB_TEST("release_lanes", release_test_lanes())
`TB_TEST("release_backpressure", release_test_backpressure())
`TB_TEST("release_sweep_pace", release_test_sweep_pace())
`TB_TEST("release_hot_wave_wide", release_test_hot_wave_wide())
