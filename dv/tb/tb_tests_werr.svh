// write errors acknowledged in the request cycle, and write errors among remote operations and
// workgroup atomics, included in the body of tb_top after the remote tests

int unsigned werr_refused[8] = '{default: 0};

always @(posedge clk) begin
  if (rst_n && link_req_valid && link_rsp_valid && link_rsp.kind == LINK_RSP_ACK &&
      link_rsp.error && link_rsp.tag == link_req.tag) begin
    werr_refused[link_req.kind]++;
  end
end

// the model named every write refused in its request cycle
task automatic werr_check_named(string what);
  if (u_ref.early_acks != u_l2.refusals_injected || u_ref.early_named != u_ref.early_acks ||
      u_ref.early_open != 0) begin
    u_ref.fail($sformatf("%s: %0d writes refused in their request cycle, %0d error acknowledgements taken early, %0d named, %0d open",
                         what, u_l2.refusals_injected, u_ref.early_acks, u_ref.early_named,
                         u_ref.early_open));
  end
endtask

// One store, two stores of two waves, or two reductions of two waves, refused in the cycle of
// their message. Variant 3 stores to a line that is not resident.
task automatic werr_refuse_round(int unsigned round);
  line_addr_t x = fresh_line();
  int unsigned variant = round % 4;
  int unsigned writer = round % Waves;
  int unsigned other = (round + 1) % Waves;
  int unsigned reader = (round + 2) % Waves;
  bit wide = round[2];
  int unsigned refused_before = u_l2.refusals_injected;
  int unsigned rel_before = u_ref.rel_done[writer];
  int unsigned reads_before;
  longint start;
  string what = $sformatf("round %0d variant %0d", round, variant);

  if (variant != 3) begin
    void'(send_load(writer, x));
    void'(send_load(reader, x));
    wait_quiet();
  end
  u_l2.set_refuse_on_request(variant == 2 ? 8'(1 << LINK_REDUCE) : 8'(1 << LINK_WRITE), 1000);
  case (variant)
    1: begin
      void'(send_store(writer, x, lane_bytes(32'h0000_00ff)));
      void'(send_store(other, x, lane_bytes(32'h0000_ff00)));
      void'(send_load(reader, x));
      void'(send_release(other));
    end
    2: begin
      void'(send_atomic(writer, x, atomic_mask(wide, 32'h0000_00f3), AMO_ADD, wide, 1'b0,
                        SCOPE_DEV, random_line()));
      void'(send_atomic(other, x, atomic_mask(wide, 32'h0000_0f30), AMO_ADD, wide, 1'b0,
                        round[3] ? SCOPE_SYS : SCOPE_DEV, random_line()));
      void'(send_load(reader, x));
      void'(send_release(other));
    end
    default: begin
      void'(send_store(writer, x, lane_bytes(round[3] ? 32'h0000_00ff : 32'h8000_0001)));
      void'(send_load(reader, x));
    end
  endcase
  void'(send_release(writer));
  start = u_ref.cycle;
  while (u_ref.rel_done[writer] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
  u_l2.set_refuse_on_request('0, 0);
  wait_quiet();
  if (u_l2.refusals_injected == refused_before) u_ref.fail({what, ": nothing was refused"});
  if (round == 0) regs_expect_error(1 << ERR_LINK_ACK, ERR_LINK_ACK, '0, {what, ": refused write"});
  regs_clear_errors();

  // Past the grace every load reads L2. The load of the round refills a line whose reductions
  // failed, and a line that was not resident, from L2 after the failure.
  wait_cycles(20);
  reads_before = regs_reads_to(x);
  void'(send_load(reader, x));
  void'(send_load(writer, x));
  wait_quiet();
  if (variant < 2 && regs_reads_to(x) == reads_before) begin
    u_ref.fail($sformatf("%s: line %h was not invalidated after the refused write", what, x));
  end

  // the next write of the writer is clean
  void'(send_store(writer, x, lane_bytes(32'h0000_0f00)));
  void'(send_release(writer));
  void'(send_load(other, x));
  wait_quiet();
  werr_check_named(what);
endtask

// The L2 acknowledges writes and reductions with the error flag in the cycle of their request.
// Directed rounds first, then random traffic in which a share of the writes and reductions are
// refused so, others fail with a later error acknowledgement, and the rest are performed.
task automatic test_refuse_on_request();
  line_addr_t pool[$];
  u_l2.set_fixed_latency(20);
  for (int unsigned round = 0; round < 16; round++) werr_refuse_round(round);

  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(12 + i % 3, 40 + i));
  u_l2.set_random_latency(4, 50);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_wd_credit_delay(0, 10);
  u_l2.set_error_kinds(8'((1 << LINK_WRITE) | (1 << LINK_REDUCE)));
  u_l2.set_ack_error_rate(30);
  u_l2.set_refuse_on_request(8'((1 << LINK_WRITE) | (1 << LINK_REDUCE)), 150);
  for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
    int unsigned w = $urandom_range(Waves - 1, 0);
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
    bit wide = $urandom_range(3, 0) == 0;
    if (n % 1000 == 500) u_coal.set_backpressure(100, 200, 0, 200);
    if (n % 1000 == 0) u_coal.set_backpressure(0, 0, 0, 0);
    while (u_coal.queued() > 3) @(posedge clk);
    if (kind < 30) begin
      void'(send_load(w, l, random_mask(), kind < 2 ? SCOPE_SYS : SCOPE_DEV));
    end else if (kind < 52) begin
      void'(send_store(w, l, random_mask()));
    end else if (kind < 66) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), $urandom_range(1, 0) ? AMO_ADD :
                        AMO_XOR, wide, 1'b0, $urandom_range(3, 0) == 0 ? SCOPE_SYS : SCOPE_DEV,
                        random_line()));
    end else if (kind < 72) begin
      void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo_e'($urandom_range(7, 0)),
                        wide, 1'b1, SCOPE_DEV, atomic_operands(wide)));
    end else if (kind < 86) begin
      void'(send_release(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 93) begin
      void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    end else if (kind < 96) begin
      remote(l, lane_bytes(sparse_lanes()), random_line());
    end else begin
      wait_cycles($urandom_range(12, 1));
    end
  end
  u_coal.set_backpressure(0, 0, 0, 0);
  regs_settle();
  u_l2.set_refuse_on_request('0, 0);
  u_l2.set_ack_error_rate(0);
  u_l2.set_error_kinds('1);
  u_l2.set_wd_credit_delay(-1, 0);
  regs_clear_errors();
  drain_all();

  $display("refused in the request cycle: %0d writes, %0d reductions; %0d later acknowledgement errors",
           werr_refused[LINK_WRITE], werr_refused[LINK_REDUCE], u_l2.ack_errors_injected);
  $display("early acknowledgements %0d, named %0d; releases held for them %0d, stores excused %0d, loads checked leniently %0d",
           u_ref.early_acks, u_ref.early_named, u_ref.rel_deferred_total, u_ref.early_excused,
           u_ref.early_lenient_loads);
  werr_check_named("end of test");
  if (werr_refused[LINK_WRITE] == 0 || werr_refused[LINK_REDUCE] == 0) begin
    u_ref.fail("writes and reductions were not both refused in their request cycle");
  end
  if (werr_refused[LINK_WRITE] + werr_refused[LINK_REDUCE] != u_l2.refusals_injected) begin
    u_ref.fail($sformatf("%0d refusals seen at the ports, %0d sent by the L2 model",
                         werr_refused[LINK_WRITE] + werr_refused[LINK_REDUCE],
                         u_l2.refusals_injected));
  end
  if (u_l2.ack_errors_injected == 0) u_ref.fail("no later acknowledgement error was injected");
endtask

// A write that fails on a line where a remote unit writes or adds and workgroup atomics run.
//   0  remote operation, a store of another wave that fails, the atomic on other words
//   1  the atomic in place, a store of another wave to its words that fails, a remote operation
//      0 to 12 cycles later
//   2  a store of another wave that fails and is reported by its release, a remote operation,
//      then the atomic on the failed words, which must not see them
//   3  a store of another wave, a remote operation and the atomic on the same words, every write
//      message of the round failing
// Each round ends with loads of both waves, their releases, an acquire and a load of the wave.
task automatic werr_wg_round(int unsigned round);
  line_addr_t l = fresh_line();
  int unsigned variant = round % 4;
  int unsigned w = round % Waves;
  int unsigned v = (round + 1) % Waves;
  bit ret = round[2];
  bit wide = round[3];
  bit reduce = round[4];
  int unsigned delay = (round / 4) % 13;
  amo_e amo = wg_amo(round / 4);
  byte_mask_t low = atomic_mask(wide, 32'h0000_00f3);
  byte_mask_t high = atomic_mask(wide, 32'h00f3_0000);
  int unsigned rel_before = u_ref.rel_done[v];
  longint unsigned id;
  longint start;

  void'(send_acquire(w));
  void'(send_load(w, l));
  void'(send_load(v, l));
  wait_quiet();
  u_l2.set_error_kinds(8'(1 << LINK_WRITE));

  case (variant)
    0: begin
      wg_remote_op(l, low | high, reduce);
      u_l2.set_ack_error_rate(1000);
      void'(send_store(v, l, low));
      void'(send_release(v));
      while (u_ref.rel_done[v] == rel_before) @(posedge clk);
      u_l2.set_ack_error_rate(0);
      void'(send_atomic(w, l, high, amo, wide, ret, SCOPE_WG, random_line()));
    end
    1: begin
      id = send_atomic(w, l, low, amo, wide, ret, SCOPE_WG, random_line());
      void'(send_release(w));
      wait_quiet();
      u_l2.set_ack_error_rate(1000);
      id = send_store(v, l, low);
      void'(send_release(v));
      wait_accepted(id);
      wait_cycles(delay);
      wg_remote_op(l, low | high, reduce);
      start = u_ref.cycle;
      while (u_ref.rel_done[v] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
      u_l2.set_ack_error_rate(0);
    end
    2: begin
      u_l2.set_ack_error_rate(1000);
      void'(send_store(v, l, low));
      void'(send_release(v));
      start = u_ref.cycle;
      while (u_ref.rel_done[v] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
      u_l2.set_ack_error_rate(0);
      wait_cycles(delay);
      wg_remote_op(l, low | high, reduce);
      void'(send_atomic(w, l, low, amo, wide, ret, SCOPE_WG, random_line()));
    end
    default: begin
      u_l2.set_ack_error_rate(1000);
      void'(send_store(v, l, low));
      wg_remote_op(l, low, reduce);
      void'(send_atomic(w, l, low, amo, wide, ret, SCOPE_WG, random_line()));
      void'(send_release(v));
      void'(send_release(w));
      wait_quiet();
      u_l2.set_ack_error_rate(0);
    end
  endcase

  void'(send_load(w, l));
  void'(send_load(v, l));
  void'(send_release(w));
  void'(send_release(v));
  wait_quiet();
  void'(send_acquire(w));
  void'(send_load(w, l));
  wait_quiet();
  u_l2.set_error_kinds('1);
endtask

// Write errors on lines that remote units write and reduce and on which workgroup atomics run:
// directed rounds on fresh lines, then random traffic on shared lines with two remote units.
task automatic test_write_error_remote_wg();
  line_addr_t shared[$];
  int unsigned errors_before;
  int unsigned met_before;
  u_l2.set_random_latency(6, 30);
  for (int unsigned round = 0; round < 48; round++) werr_wg_round(round);
  if (u_l2.ack_errors_injected == 0) u_ref.fail("no write failed in the directed rounds");
  regs_clear_errors();

  for (int unsigned i = 0; i < 3; i++) shared.push_back(line_at(9, 12 + i));
  u_l2.set_random_latency(2, 50);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_error_kinds(8'(1 << LINK_WRITE));
  u_l2.set_ack_error_rate(60);
  set_cmb_timeout($urandom_range(40, 4));
  errors_before = u_l2.ack_errors_injected;
  met_before = u_ref.remote_met_workgroup;
  atomic_remote_run = 1'b1;
  fork
    begin
      for (int unsigned n = 0; n < (Large ? 3000 : 2000); n++) begin
        int unsigned w = $urandom_range(Waves - 1, 0);
        line_addr_t l = shared[$urandom_range(shared.size()-1, 0)];
        int unsigned kind = $urandom_range(99, 0);
        bit wide = $urandom_range(3, 0) == 0;
        while (u_coal.queued() > 3) @(posedge clk);
        if (kind < 35) begin
          void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), $urandom_range(1, 0) ? AMO_ADD
                            : AMO_XOR, wide, $urandom_range(2, 0) == 0, SCOPE_WG, random_line()));
        end else if (kind < 58) begin
          void'(send_load(w, l, random_mask()));
        end else if (kind < 74) begin
          void'(send_store(w, l, random_mask()));
        end else if (kind < 83) begin
          void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
        end else if (kind < 94) begin
          void'(send_release(w, scope_e'($urandom_range(2, 0))));
        end else begin
          wait_cycles($urandom_range(20, 1));
        end
      end
      wait_quiet();
      atomic_remote_run = 1'b0;
    end
    atomic_remote_unit(shared, 1'b1, 16);
  join
  u_l2.set_ack_error_rate(0);
  u_l2.set_error_kinds('1);
  drain_all();
  regs_clear_errors();

  $display("%0d acknowledgement errors, %0d in the random traffic; remote operations on pending workgroup atomics %0d, %0d in the random traffic",
           u_l2.ack_errors_injected, u_l2.ack_errors_injected - errors_before,
           u_ref.remote_met_workgroup, u_ref.remote_met_workgroup - met_before);
  $display("copies without a remote operation %0d, with every one %0d, choice checks %0d",
           u_ref.wg_remote_skipped, u_ref.wg_remote_taken, u_ref.wg_choice_checks);
  if (u_l2.ack_errors_injected == errors_before) u_ref.fail("no write failed in the random traffic");
  if (u_ref.remote_met_workgroup == met_before) begin
    u_ref.fail("no remote operation reached L2 while a workgroup atomic was pending in the random traffic");
  end
endtask

// In-place workgroup atomics against a write that the L2 fails late. In the store rounds a wave
// that holds the line fresh sends the atomic while a store of another wave waits for its error
// acknowledgement. In the atomic rounds the failing write is the write-through of an in-place
// atomic, and a second wave's atomic on the same word follows it.
typedef enum int unsigned {
  INPLACE_STORE_RETURN,
  INPLACE_STORE_SILENT,
  INPLACE_ATOMIC_FIRST
} inplace_e;

localparam int unsigned InplaceAckLatency = 60;
localparam int unsigned InplaceFillLatency = 2;
localparam logic [31:0] InplaceStoreWord = 32'h1111_1111;
localparam logic [31:0] InplaceFirstOperand = 32'h0001_0000;

// port events of the watched line, in cycles of tb_top
bit inplace_watch = 1'b0;
bit inplace_armed;
line_addr_t inplace_line;
longint inplace_taken[$];
rsp_t inplace_rsp[MaxWaves][$];
bit inplace_rel_error[MaxWaves][$];
int unsigned inplace_msgs[8];
bit inplace_write_seen;
link_tag_t inplace_tag;
longint inplace_write_at;
bit inplace_ack_seen;
bit inplace_ack_error;
longint inplace_ack_at;

always @(posedge clk) begin
  if (rst_n && inplace_watch) begin
    if (req_valid && req_ready) inplace_taken.push_back(cycle);
    if (rsp_valid && rsp_ready) inplace_rsp[rsp.wave].push_back(rsp);
    if (rel_cpl_valid && rel_cpl_ready) inplace_rel_error[rel_cpl.wave].push_back(rel_cpl.error);
    if (link_req_valid && link_req.line == inplace_line) begin
      inplace_msgs[link_req.kind]++;
      if (link_req.kind == LINK_WRITE && inplace_armed && !inplace_write_seen) begin
        inplace_write_seen = 1'b1;
        inplace_tag = link_req.tag;
        inplace_write_at = cycle;
      end
    end
    if (link_rsp_valid && link_rsp.kind == LINK_RSP_ACK && inplace_write_seen &&
        !inplace_ack_seen && link_rsp.tag == inplace_tag) begin
      inplace_ack_seen = 1'b1;
      inplace_ack_error = link_rsp.error;
      inplace_ack_at = cycle;
    end
  end
end

function automatic void inplace_watch_line(line_addr_t line);
  inplace_line = line;
  inplace_taken.delete();
  for (int unsigned w = 0; w < MaxWaves; w++) begin
    inplace_rsp[w].delete();
    inplace_rel_error[w].delete();
  end
  inplace_msgs = '{default: 0};
  inplace_armed = 1'b0;
  inplace_write_seen = 1'b0;
  inplace_ack_seen = 1'b0;
  inplace_watch = 1'b1;
endfunction

// A request offered at the falling edge before cycle at - 1 ends is accepted at cycle at when
// the front side is ready.
task automatic inplace_offer_at(longint at);
  @(negedge clk);
  while (cycle < at - 1) @(negedge clk);
endtask

task automatic inplace_wait_taken(int unsigned count);
  longint start = cycle;
  while (inplace_taken.size() < count && cycle - start < 2000) @(negedge clk);
endtask

// The atomic is offered so that it can be accepted offset cycles from the acknowledgement. The
// front side may hold it longer, and taken returns where it was accepted.
task automatic inplace_round(inplace_e kind, int offset, output bit in_place, output int taken);
  line_addr_t x = fresh_line();
  int unsigned failing = kind == INPLACE_ATOMIC_FIRST ? 0 : 1;
  int unsigned checked = kind == INPLACE_ATOMIC_FIRST ? 1 : 0;
  bit ret = kind != INPLACE_STORE_SILENT;
  string names[3] = '{"store, returning atomic", "store, no-return atomic", "atomic, atomic"};
  string what = $sformatf("%s, atomic at %0d from the error acknowledgement", names[kind], offset);
  int unsigned pushed = 0;
  logic [31:0] start_value;
  logic [31:0] expect_old;
  logic [31:0] expect_final;
  logic [31:0] held;
  longint origin;
  longint ack_plan;
  longint atomic_at;
  longint atomic_seq;
  longint first_seq;
  longint start;
  line_data_t operand = '0;
  req_t r;

  wait_quiet();
  touch(x);
  start_value = u_ref.model_line(x)[31:0];
  inplace_watch_line(x);
  origin = cycle;

  // fill of the line for wave 0
  inplace_offer_at(origin + 4);
  void'(send_load(0, x));
  pushed++;

  // the failing write: a store of wave 1, or the write-through of an atomic of wave 0
  inplace_offer_at(origin + 31);
  if (inplace_rsp[0].size() != 1 || regs_reads_to(x) != 1) begin
    u_ref.fail($sformatf("%s: the fill of line %h was not back by cycle 31 of the round (%0d reads, %0d responses)",
                         what, x, regs_reads_to(x), inplace_rsp[0].size()));
  end
  u_l2.fail_next_write(x, InplaceAckLatency);
  inplace_armed = 1'b1;
  first_seq = u_ref.seq + 1;
  if (kind == INPLACE_ATOMIC_FIRST) begin
    operand[31:0] = InplaceFirstOperand;
    void'(send_atomic(failing, x, lane_bytes(32'h1), AMO_ADD, 1'b0, 1'b1, SCOPE_WG, operand));
  end else begin
    r = make_req(OP_STORE, failing, x, lane_bytes(32'h1), SCOPE_DEV);
    r.data[31:0] = InplaceStoreWord;
    void'(issue(r));
  end
  void'(send_release(failing));
  pushed += 2;

  // atomic placed against the acknowledgement that the L2 model will send
  start = cycle;
  while (!inplace_write_seen && cycle - start < 500) @(negedge clk);
  if (!inplace_write_seen) begin
    u_ref.fail($sformatf("%s: no write of line %h left on the link", what, x));
    u_l2.clear_write_fault();
    wait_quiet();
    inplace_watch = 1'b0;
    return;
  end
  ack_plan = inplace_write_at + InplaceAckLatency;
  inplace_offer_at(ack_plan + offset);
  if (cycle > ack_plan + offset - 1) begin
    u_ref.fail($sformatf("%s: the write left at cycle %0d of the round, too late to place the atomic",
                         what, inplace_write_at - origin));
  end
  atomic_seq = u_ref.seq + 1;
  operand = '0;
  operand[31:0] = 32'h1;
  void'(send_atomic(checked, x, lane_bytes(32'h1), AMO_ADD, 1'b0, ret, SCOPE_WG, operand));
  pushed++;
  inplace_wait_taken(pushed);
  atomic_at = inplace_taken[pushed-1];
  if (u_ref.seq != atomic_seq || !u_ref.atomic_class.exists(atomic_seq)) begin
    u_ref.fail($sformatf("%s: another request was accepted with the atomic", what));
  end

  // release of the atomic's wave, at the acknowledgement plus 7 unless the atomic is later
  inplace_offer_at(ack_plan + 7 > atomic_at + 2 ? ack_plan + 7 : atomic_at + 2);
  void'(send_release(checked));
  pushed++;
  wait_quiet();
  start = cycle;
  while (!u_l2.idle() && cycle - start < 2000) @(negedge clk);
  wait_cycles(4);

  // placement
  if (!inplace_ack_seen || !inplace_ack_error || inplace_ack_at != ack_plan) begin
    u_ref.fail($sformatf("%s: the write was acknowledged %s at cycle %0d of the round, planned with the error flag at %0d",
                         what, inplace_ack_error ? "with the error flag" : "without error",
                         inplace_ack_seen ? inplace_ack_at - origin : -1, ack_plan - origin));
  end
  taken = int'(atomic_at - ack_plan);
  in_place = inplace_msgs[LINK_ATOMIC] == 0 && inplace_msgs[LINK_REDUCE] == 0;

  // release flags: the failing wave is told, the atomic's wave is not
  if (inplace_rel_error[failing].size() != 1 || !inplace_rel_error[failing][0]) begin
    u_ref.fail($sformatf("%s: wave %0d's release after its failed write completed %s", what,
                         failing, inplace_rel_error[failing].size() == 1 ? "without error" :
                         "other than once"));
  end
  if (inplace_rel_error[checked].size() != 1 || inplace_rel_error[checked][0]) begin
    u_ref.fail($sformatf("%s: wave %0d's release after the atomic completed %s", what, checked,
                         inplace_rel_error[checked].size() == 1 ? "with the error flag" :
                         "other than once"));
  end

  // expected values from the reference model, which must have left the failed write out
  expect_old = u_ref.word_ahead(x, 0, atomic_seq);
  expect_final = u_ref.model_line(x)[31:0];
  if (expect_old !== start_value || expect_final !== start_value + 32'h1) begin
    u_ref.fail($sformatf("%s: the reference model expects old value %h and final value %h, the L2 held %h before the round",
                         what, expect_old, expect_final, start_value));
  end
  if (kind == INPLACE_ATOMIC_FIRST) begin
    logic [31:0] first_old = u_ref.word_ahead(x, 0, first_seq);
    if (inplace_rsp[failing].size() != 2 || inplace_rsp[failing][1].error ||
        inplace_rsp[failing][1].data[31:0] !== first_old) begin
      u_ref.fail($sformatf("%s: the failing atomic did not return its old value %h", what,
                           first_old));
    end
  end
  if (ret) begin
    if (inplace_rsp[checked].size() == 0) begin
      u_ref.fail($sformatf("%s: the atomic did not return", what));
    end else begin
      rsp_t got = inplace_rsp[checked][$];
      if (got.error || got.lanes != 32'h1 || got.data[31:0] !== expect_old) begin
        u_ref.fail($sformatf("%s: the atomic returned %h with error %0d, expected old value %h",
                             what, got.data[31:0], got.error, expect_old));
      end
    end
  end
  held = u_l2.peek(x)[31:0];
  if (held != expect_final) begin
    u_ref.fail($sformatf("%s: the L2 ends with %h in word 0 of line %h, expected %h", what,
                         held, x, expect_final));
  end

  // the no-return atomic is seen by a load after an acquire
  if (kind == INPLACE_STORE_SILENT) begin
    void'(send_acquire(checked));
    void'(send_load(checked, x));
    pushed += 2;
    wait_quiet();
    if (inplace_rsp[checked].size() < 2 || inplace_rsp[checked][$].data[31:0] !== expect_final) begin
      u_ref.fail($sformatf("%s: a load after an acquire returned %h, expected %h", what,
                           inplace_rsp[checked][$].data[31:0], expect_final));
    end
  end
  inplace_watch = 1'b0;
  $display("%s: accepted at %0d, %s, old value %s, L2 %h, expected %h and %h", what, taken,
           in_place ? "in place" : "at the L2", ret && inplace_rsp[checked].size() != 0 ?
           $sformatf("%h", inplace_rsp[checked][$].data[31:0]) : "none", held, expect_old,
           expect_final);
endtask

// The brief's sequence first, then the returning atomic swept over offsets from the error
// acknowledgement, then no-return atomics and atomics behind a failing atomic.
task automatic test_write_inplace_error();
  int sweep[$];
  int silent[$] = '{-55, -30, -8, -3, 0, 3, 6};
  int second[$] = '{-50, -30, -8, -3, -1, 0, 3, 6};
  string accepted = "";
  int unsigned rounds = 0;
  int unsigned local_rounds = 0;
  bit in_place;
  int taken;

  sweep.push_back(-55);
  for (int offset = -56; offset < -8; offset += 4) sweep.push_back(offset);
  for (int offset = -8; offset <= 8; offset++) sweep.push_back(offset);
  u_l2.set_fixed_latency(InplaceFillLatency);

  foreach (sweep[i]) begin
    inplace_round(INPLACE_STORE_RETURN, sweep[i], in_place, taken);
    accepted = {accepted, $sformatf(" %0d", taken)};
    rounds++;
    local_rounds += in_place;
  end
  foreach (silent[i]) begin
    inplace_round(INPLACE_STORE_SILENT, silent[i], in_place, taken);
    rounds++;
    local_rounds += in_place;
  end
  foreach (second[i]) begin
    inplace_round(INPLACE_ATOMIC_FIRST, second[i], in_place, taken);
    rounds++;
    local_rounds += in_place;
  end
  $display("returning atomics behind a failed store accepted at%s from the acknowledgement",
           accepted);
  $display("%0d rounds, %0d with the atomic performed in place, %0d returning atomics answered before an earlier write settled, %0d checked again after one failed",
           rounds, local_rounds, u_ref.atomic_checks_held, u_ref.atomic_rechecks);
endtask

// Operands under which opcode amo leaves every element of value unchanged: zero for add, or and
// xor, all ones for and, and the value itself for the minimum and maximum.
function automatic line_data_t identity_operands(amo_e amo, line_data_t value);
  case (amo)
    AMO_ADD, AMO_OR, AMO_XOR: return '0;
    AMO_AND: return '1;
    default: return value;
  endcase
endfunction

// A workgroup atomic on a line that a store or an in-place atomic of another wave wrote since its
// fill, so it must go to the L2 behind that write. Its operand leaves the words as the write left
// them, so the link data cannot tell it apart from an atomic carried inside the write. In two
// rounds of three the L2 refuses the write.
task automatic test_atomic_identity_behind_error();
  int unsigned rounds = 64;
  int unsigned refused = 0;
  int unsigned returned = 0;
  u_l2.set_random_latency(4, 40);
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t x = fresh_line();
    int unsigned w = round % Waves;
    int unsigned v = (round + 1) % Waves;
    amo_e amo = amo_e'(round % 8);
    bit ret = round[3];
    bit wide = round[4];
    bit by_atomic = round[5];
    bit fail_write = round % 3 != 2;
    bit release_first = $urandom_range(3, 0) == 0;
    byte_mask_t mask = atomic_mask(wide, sparse_lanes() | 32'h1);
    byte_mask_t write_mask = $urandom_range(1, 0) ? '1 : mask;
    int unsigned sent_before = u_ref.atomic_msgs + u_ref.reduce_msgs;
    int unsigned rel_before = u_ref.rel_done[v];
    line_data_t original;
    line_data_t written;
    line_data_t held;
    line_data_t operands;
    int unsigned size = wide ? 8 : 4;
    longint unsigned writer;
    longint start;

    void'(send_load(w, x));
    void'(send_load(v, x));
    wait_quiet();
    original = u_l2.peek(x);
    if (fail_write) begin
      u_l2.set_error_kinds(8'(1 << LINK_WRITE));
      u_l2.set_ack_error_rate(1000);
    end

    // the write, then the identity atomic behind it
    if (by_atomic) begin
      writer = send_atomic(v, x, write_mask == '1 ? atomic_mask(wide, '1) : mask, AMO_ADD, wide,
                           1'b0, SCOPE_WG, random_line());
    end else begin
      writer = send_store(v, x, write_mask);
    end
    if (release_first) void'(send_release(v));
    wait_accepted(writer);
    @(negedge clk);
    written = u_ref.model_line(x);
    wait_cycles($urandom_range(5, 0));
    operands = identity_operands(amo, written);
    void'(send_atomic(w, x, mask, amo, wide, ret, SCOPE_WG, operands));
    if (round % 3 == 0) void'(send_load(w, x));
    void'(send_release(v));
    void'(send_release(w));
    start = u_ref.cycle;
    while (u_ref.rel_done[v] == rel_before && u_ref.cycle - start < 2000) @(posedge clk);
    wait_quiet();
    u_l2.set_ack_error_rate(0);
    u_l2.set_error_kinds('1);

    // the atomic went to the L2 and worked on the write's bytes, or on those from before it
    if (u_ref.atomic_msgs + u_ref.reduce_msgs == sent_before) begin
      u_ref.fail($sformatf("round %0d: the atomic on line %h ran in place on a written copy", round,
                           x));
    end
    held = u_l2.peek(x);
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      logic [63:0] base = u_ref.element_of(fail_write ? original : written, size, e);
      logic [63:0] expected = u_ref.amo_apply(amo, wide, base, u_ref.element_of(operands, size, e));
      if (size == 4) expected[63:32] = '0;
      if (mask[size*e] && u_ref.element_of(held, size, e) != expected) begin
        u_ref.fail($sformatf("round %0d: element %0d of line %h is %h at the L2, expected %h", round,
                             e, x, u_ref.element_of(held, size, e), expected));
        break;
      end
    end
    if (fail_write) regs_clear_errors();
    refused += fail_write;
    returned += ret;

    void'(send_load(w, x));
    void'(send_load(v, x));
    wait_quiet();
  end
  $display("%0d rounds, %0d with the write refused, %0d with a returning atomic", rounds, refused,
           returned);
  drain_all();
endtask

`TB_TEST("refuse_on_request", test_refuse_on_request())
`TB_TEST("write_error_remote_wg", test_write_error_remote_wg())
`TB_TEST("write_inplace_error", test_write_inplace_error())
`TB_TEST("atomic_identity_behind_error", test_atomic_identity_behind_error())
