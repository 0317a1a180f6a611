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

`TB_TEST("refuse_on_request", test_refuse_on_request())
`TB_TEST("write_error_remote_wg", test_write_error_remote_wg())
