// remote operations on the words of workgroup atomics, included in the body of tb_top after the
// atomic tests

function automatic amo_e wg_amo(int unsigned round);
  return round[0] ? AMO_XOR : AMO_ADD;
endfunction

task automatic wg_remote_op(line_addr_t l, byte_mask_t mask, bit reduce);
  if (reduce) remote_reduce(l, mask, AMO_ADD, 1'b0, random_line());
  else remote(l, mask, random_line());
endtask

// Workgroup atomics meet remote writes and adds on their words, one fresh line per round. Every
// variant but 6 first fills the line for the atomic's wave, so the atomic runs in place unless
// the wave acquires again or a store or in-place atomic has written the copy.
//   0  remote operation applied, then the atomic
//   1  remote operation applied, then the atomic of another wave that did not fill the line
//   2  the atomic, then a remote operation 0 to 12 cycles after its handshake, or in half of
//      the rounds a release that sends the write-through and the remote operation 0 to 44
//      cycles after the release's handshake
//   3  remote operation applied, then an acquire of the wave, so the atomic misses
//   4  remote operation, atomic, a second remote operation, a second atomic of the same wave
//   5  remote operation, a store of another wave to part of the atomic's words, then the atomic,
//      which goes to L2 because the store wrote the copy
//   6  line not resident: a device atomic of another wave and the atomic, a remote operation
//      0 to 12 cycles later
//   7  remote operation, atomic, release, then a second remote operation before the loads
// Each round ends with loads of both waves, their releases, an acquire and a load of the wave.
// Where the atomic runs in place on a copy that lacks the remote operation (variants 0, 1, 4
// and 7), the reference model must have found that the write-through overwrote it, and in
// variant 5 it must not.
task automatic test_atomic_remote_wg();
  int unsigned rounds = 96;
  int unsigned overwrites = 0;
  u_l2.set_random_latency(6, 30);
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t l = fresh_line();
    int unsigned variant = round % 8;
    int unsigned w = round % Waves;
    int unsigned v = (round + 1) % Waves;
    bit ret = round[3];
    bit wide = round[4];
    bit reduce = round[5] ^ round[6];
    int unsigned delay = (round / 8) % 13;
    amo_e amo = wg_amo(round / 8);
    lane_mask_t lanes = sparse_lanes();
    byte_mask_t mask;
    byte_mask_t remote_mask;
    int unsigned skipped_before = u_ref.wg_remote_skipped;
    longint unsigned id;

    if (variant == 5) lanes |= 32'h0000_0c03;
    mask = atomic_mask(wide, lanes);
    remote_mask = mask | lane_bytes(sparse_lanes());

    if (variant != 6) begin
      void'(send_acquire(w));
      void'(send_load(w, l));
      wait_quiet();
    end

    case (variant)
      0: begin
        wg_remote_op(l, remote_mask, reduce);
        void'(send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line()));
      end
      1: begin
        wg_remote_op(l, remote_mask, reduce);
        void'(send_atomic(v, l, mask, amo, wide, ret, SCOPE_WG, random_line()));
      end
      2: begin
        id = send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line());
        if ((round / 16) % 2 == 1) begin
          id = send_release(w);
          delay *= 4;
        end
        wait_accepted(id);
        wait_cycles(delay);
        wg_remote_op(l, remote_mask, reduce);
      end
      3: begin
        wg_remote_op(l, remote_mask, reduce);
        void'(send_acquire(w));
        void'(send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line()));
      end
      4: begin
        wg_remote_op(l, remote_mask, reduce);
        id = send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line());
        wait_accepted(id);
        wg_remote_op(l, mask, !reduce);
        void'(send_atomic(w, l, mask, amo, wide, !ret, SCOPE_WG, random_line()));
      end
      5: begin
        wg_remote_op(l, remote_mask, reduce);
        void'(send_store(v, l, 128'h0000_000f));
        void'(send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line()));
      end
      6: begin
        void'(send_atomic(v, l, mask, amo, wide, 1'b0, SCOPE_DEV, random_line()));
        id = send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line());
        wait_accepted(id);
        wait_cycles(delay);
        wg_remote_op(l, remote_mask, reduce);
      end
      default: begin
        wg_remote_op(l, remote_mask, reduce);
        void'(send_atomic(w, l, mask, amo, wide, ret, SCOPE_WG, random_line()));
        void'(send_release(w));
        wait_quiet();
        wg_remote_op(l, remote_mask, !reduce);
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

    if (variant == 5 && u_ref.wg_remote_skipped != skipped_before) begin
      u_ref.fail($sformatf("round %0d variant 5: the atomic on line %h ran in place on a written copy",
                           round, l));
    end
    if (variant inside {0, 1, 4, 7}) begin
      if (u_ref.wg_remote_skipped == skipped_before) begin
        u_ref.fail($sformatf(
                   "round %0d variant %0d: the in-place atomic on line %h kept the remote operation that L2 applied after the fill",
                   round,
                   variant,
                   l
                   ));
      end
      overwrites++;
    end
  end
  drain_all();
  $display("%0d rounds, %0d with an in-place atomic over a remote operation", rounds, overwrites);
  $display("remote operations on pending workgroup atomics %0d, copies without a remote operation %0d, with every one %0d, choice checks %0d",
           u_ref.remote_met_workgroup, u_ref.wg_remote_skipped, u_ref.wg_remote_taken,
           u_ref.wg_choice_checks);
  if (u_ref.remote_met_workgroup == 0)
    u_ref.fail("no remote operation reached L2 while a workgroup atomic was pending");
endtask

// Random atomics of every scope with remote units writing and reducing the same lines, workgroup
// atomics included. Workgroup atomics and device no-return atomics add or xor random operands, so
// that none leaves its words unchanged and every write message has one reading.
task automatic test_atomic_random_remote_wg();
  line_addr_t shared[$];
  for (int unsigned i = 0; i < Ways + 1; i++) shared.push_back(line_at(6, 8 + i));
  shared.push_back(line_at(7, 8));
  shared.push_back(line_at(7, 9));
  u_l2.set_random_latency(2, 60);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_rsp_gap_rate(100);
  set_cmb_timeout($urandom_range(40, 4));
  atomic_remote_run = 1'b1;
  fork
    begin
      for (int unsigned n = 0; n < (Large ? 5000 : 3000); n++) begin
        int unsigned w = $urandom_range(Waves - 1, 0);
        line_addr_t l = shared[$urandom_range(shared.size()-1, 0)];
        int unsigned kind = $urandom_range(99, 0);
        bit wide = $urandom_range(3, 0) == 0;
        scope_e scope = $urandom_range(1, 0) ? SCOPE_WG : scope_e'($urandom_range(2, 1));
        if (n % 1000 == 0) begin
          int unsigned phase = (n / 1000) % 3;
          u_coal.set_backpressure(phase == 0 ? 0 : 150, phase == 1 ? 300 : 50,
                                  phase == 2 ? 300 : 0, phase == 1 ? 300 : 100);
        end
        while (u_coal.queued() > 3) @(posedge clk);
        if (kind < 40) begin
          bit ret = $urandom_range(2, 0) == 0;
          amo_e amo = $urandom_range(1, 0) ? AMO_ADD : AMO_XOR;
          line_data_t operands = random_line();
          if (ret && scope != SCOPE_WG) begin
            amo = amo_e'($urandom_range(7, 0));
            operands = atomic_operands(wide);
          end
          void'(send_atomic(w, l, atomic_mask(wide, sparse_lanes()), amo, wide, ret, scope,
                            operands));
        end else if (kind < 62) begin
          void'(send_load(w, l, random_mask(), $urandom_range(19, 0) == 0 ? SCOPE_SYS : SCOPE_DEV));
        end else if (kind < 76) begin
          void'(send_store(w, l, random_mask()));
        end else if (kind < 85) begin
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
    atomic_remote_unit(shared, 1'b1, 16);
  join
  u_coal.set_backpressure(0, 0, 0, 0);
  drain_all();
  $display("%0d remote operations, %0d of them met pending atomics of this block, %0d pending workgroup atomics",
           u_ref.remote_ops_applied, u_ref.remote_met_pending, u_ref.remote_met_workgroup);
  $display("copies without a remote operation %0d, with every one %0d, choice checks %0d",
           u_ref.wg_remote_skipped, u_ref.wg_remote_taken, u_ref.wg_choice_checks);
  if (u_ref.remote_met_workgroup == 0)
    u_ref.fail("no remote operation reached L2 while a workgroup atomic was pending");
  if (u_ref.wg_remote_skipped == 0)
    u_ref.fail("no in-place atomic worked on a copy that lacked a remote operation");
endtask

`TB_TEST("atomic_remote_wg", test_atomic_remote_wg())
`TB_TEST("atomic_random_remote_wg", test_atomic_random_remote_wg())
