// write-combining tests, included in the body of tb_top after the corner tests

localparam int unsigned WcTimeoutLong = 1000;
localparam int unsigned WcTimeouts[3] = '{20, 45, 90};

// cycles in which write data wait at the L1 with no write-data credit left
longint wc_wd_starved = 0;

always @(posedge clk) begin
  if (rst_n && u_l2.awaiting_data.size() != 0 && u_l2.l1_wd_credits == 0) wc_wd_starved++;
end

// cycles in which the write-data channel, with a credit, waits for a write-combining entry whose
// in-place result is written in that cycle
longint wc_stage_holds = 0;

`ifndef AL1_GATES
always @(posedge clk) begin
  if (rst_n && u_dut.u_store_path.through_done && !u_dut.u_link.wd_empty &&
      u_dut.u_link.wd_credits_q != 0 && u_dut.u_link.wd_head_src_q == DATA_WC &&
      32'(u_dut.u_store_path.through_head) == 32'(u_dut.u_link.wd_head_q) &&
      !u_dut.u_link.wd_send) begin
    wc_stage_holds++;
  end
end
`endif

// one byte, one word, a few words, random bytes, sparse bytes or the whole line, never empty
function automatic byte_mask_t wc_mask();
  byte_mask_t mask;
  case ($urandom_range(
      5, 0
  ))
    0: mask = byte_mask_t'(1) << $urandom_range(LineBytes - 1, 0);
    1: mask = lane_bytes(lane_mask_t'(1) << $urandom_range(LineWords - 1, 0));
    2: mask = lane_bytes(lane_mask_t'($urandom()));
    3: mask = byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    4: begin
      mask = byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      mask &= byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      mask &= byte_mask_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    default: mask = '1;
  endcase
  if (mask == '0) mask = byte_mask_t'(1) << $urandom_range(LineBytes - 1, 0);
  return mask;
endfunction

function automatic byte_mask_t wc_bytes(int unsigned count);
  byte_mask_t mask = '0;
  for (int unsigned i = 0; i < count; i++) mask[$urandom_range(LineBytes-1, 0)] = 1'b1;
  return mask;
endfunction

function automatic int unsigned wc_msgs(logic [2:0] kind, line_addr_t line, int from);
  int unsigned n = 0;
  for (int i = from; i < release_link_log.size(); i++) begin
    if (release_link_log[i].kind == kind && release_link_log[i].line == line) n++;
  end
  return n;
endfunction

function automatic int unsigned wc_kind_count(logic [2:0] kind, int from);
  int unsigned n = 0;
  for (int i = from; i < release_link_log.size(); i++) n += release_link_log[i].kind == kind;
  return n;
endfunction

// every wave released, then every request answered and the L2 idle
task automatic wc_settle();
  for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
  regs_settle();
endtask

function automatic int unsigned wc_wave(int unsigned n);
  return n % Waves;
endfunction

// a burst of stores to one line in consecutive cycles from random waves
function automatic void wc_burst(line_addr_t line, int unsigned count, int unsigned waves);
  for (int unsigned i = 0; i < count; i++) begin
    void'(send_store($urandom_range(waves - 1, 0), line, wc_mask()));
  end
endfunction

// Merges by byte mask into one entry, and each cause that closes an entry, checked at the link,
// then random store bursts over more lines than there are entries.
task automatic wc_test_merge();
  int unsigned waves_used = Waves < 8 ? Waves : 8;
  int from;
  u_l2.set_random_latency(4, 40);
  u_l2.set_credit_delay(0, 2);
  set_timeouts(WcTimeoutLong, WcTimeoutLong);

  // merges, then a load of another wave, a load of a merged wave or a release
  for (int unsigned round = 0; round < 9; round++) begin
    line_addr_t  l = fresh_line();
    int unsigned stores = 6 + 3 * round;
    from = release_link_log.size();
    for (int unsigned n = 0; n < stores; n++) void'(send_store(wc_wave(n % 4), l, wc_mask()));
    wait_quiet();
    wait_cycles(40);
    if (wc_msgs(LINK_WRITE, l, from) != 0) begin
      u_ref.fail($sformatf("merge round %0d: an open entry left before any cause", round));
    end
    case (round % 3)
      0: void'(send_load(wc_wave(5), l, wc_mask()));
      1: void'(send_load(wc_wave(round % 4), l));
      default: void'(send_release(0));
    endcase
    wait_quiet();
    wait_cycles(40);
    if (wc_msgs(LINK_WRITE, l, from) != 1) begin
      u_ref.fail($sformatf(
                 "merge round %0d: %0d stores left in %0d WRITE messages, expected one",
                 round,
                 stores,
                 wc_msgs(
                     LINK_WRITE, l, from
                 )
                 ));
    end
    wc_settle();
  end

  // a release of a wave outside the entry leaves it open
  for (int unsigned round = 0; round < 2; round++) begin
    line_addr_t l = fresh_line();
    from = release_link_log.size();
    wc_burst(l, 3, 1);
    void'(send_release(wc_wave(1 + round)));
    wait_quiet();
    wait_cycles(60);
    if (wc_msgs(LINK_WRITE, l, from) != 0) begin
      u_ref.fail("a release of a wave outside the entry closed it");
    end
    wc_settle();
  end

  // a full buffer closes its oldest open entry, and the entries leave in opening order
  for (int unsigned round = 0; round < 3; round++) begin
    line_addr_t lines[$];
    int unsigned seen = 0;
    from = release_link_log.size();
    for (int unsigned i = 0; i < ReleaseWcEntries + 2 + round; i++) begin
      line_addr_t l = fresh_line();
      lines.push_back(l);
      if (i == ReleaseWcEntries - 2) begin
        wait_cycles(30);
        if (wc_kind_count(LINK_WRITE, from) != 0) begin
          u_ref.fail($sformatf("an entry left with %0d of %0d entries open", i, ReleaseWcEntries));
        end
      end
      for (int unsigned n = 0; n <= i % 3; n++) begin
        void'(send_store(wc_wave(i + n), l, wc_mask()));
        wait_quiet();
        wait_cycles(4);
      end
    end
    wait_cycles(60);
    for (int i = from; i < release_link_log.size(); i++) begin
      if (release_link_log[i].kind != LINK_WRITE) continue;
      if (seen >= lines.size() || release_link_log[i].line != lines[seen]) begin
        u_ref.fail($sformatf(
                   "full buffer: WRITE %0d went to line %h, expected the oldest entry",
                   seen,
                   release_link_log[i].line
                   ));
      end
      seen++;
    end
    $display("full buffer round %0d: %0d of %0d lines left before any release", round, seen,
             lines.size());
    if (seen < 2 + round) begin
      u_ref.fail($sformatf(
                 "full buffer: %0d entries left for %0d lines on %0d entries",
                 seen,
                 lines.size(),
                 ReleaseWcEntries
                 ));
    end
    wc_settle();
    foreach (lines[i]) begin
      if (wc_msgs(LINK_WRITE, lines[i], from) != 1) begin
        u_ref.fail($sformatf(
                   "full buffer: line %0d left in %0d WRITE messages",
                   i,
                   wc_msgs(
                       LINK_WRITE, lines[i], from
                   )
                   ));
      end
    end
  end

  // a timeout closes the entry with every merge made before it
  for (int unsigned i = 0; i < 3; i++) begin
    int unsigned timeout = WcTimeouts[i];
    line_addr_t l = fresh_line();
    longint start;
    int found = -1;
    from = release_link_log.size();
    set_timeouts(timeout, WcTimeoutLong);
    void'(send_store(0, l, wc_mask()));
    while (!release_accept_edge.exists(l)) @(posedge clk);
    start = release_accept_edge[l];
    while (release_edge < start + timeout - 12) begin
      void'(send_store(wc_wave(1 + release_edge % 3), l, wc_mask()));
      wait_cycles(3);
    end
    while (found < 0 && release_edge < start + timeout + 4 * ReleaseCloseSlack) begin
      @(negedge clk);
      found = release_link_find(LINK_WRITE, l, from);
    end
    wait_cycles(20);
    if (found < 0 || release_link_log[found].at - start < timeout ||
        release_link_log[found].at - start > timeout + ReleaseCloseSlack ||
        wc_msgs(
            LINK_WRITE, l, from
        ) != 1) begin
      u_ref.fail($sformatf(
                 "WC_TIMEOUT %0d: %0d WRITE messages, first %0d cycles after opening",
                 timeout,
                 wc_msgs(
                     LINK_WRITE, l, from
                 ),
                 found < 0 ? -1 : release_link_log[found].at - start
                 ));
    end
    wc_burst(l, 2, 2);
    wc_settle();
    if (wc_msgs(LINK_WRITE, l, from) != 2) begin
      u_ref.fail($sformatf(
                 "WC_TIMEOUT %0d: stores after the timeout left in %0d messages",
                 timeout,
                 wc_msgs(
                     LINK_WRITE, l, from
                 ) - 1
                 ));
    end
  end

  // random bursts over more lines than entries, some of them resident
  begin
    line_addr_t pool[$];
    int unsigned timeouts[5] = '{8, 24, 64, 200, WcTimeoutLong};
    int unsigned stores_before = store_count;
    from = release_link_log.size();
    for (int unsigned i = 0; i < ReleaseWcEntries + 3; i++) pool.push_back(line_at(30 + i, 60));
    for (int unsigned i = 0; i < pool.size(); i += 2) void'(send_load(0, pool[i]));
    wait_quiet();
    for (int unsigned round = 0; round < 5; round++) begin
      set_timeouts(timeouts[round], 64);
      u_coal.set_backpressure(round % 2 ? 100 : 0, 50, 0, 50);
      for (int unsigned n = 0; n < (Large ? 400 : 300); n++) begin
        int unsigned kind = $urandom_range(99, 0);
        int unsigned w = $urandom_range(waves_used - 1, 0);
        line_addr_t  l = pool[$urandom_range(pool.size()-1, 0)];
        while (u_coal.queued() > 6) @(posedge clk);
        if (kind < 55) wc_burst(l, $urandom_range(6, 1), waves_used);
        else if (kind < 72) void'(send_load(w, l, wc_mask(), kind < 60 ? SCOPE_SYS : SCOPE_DEV));
        else if (kind < 80) void'(send_release(w, scope_e'($urandom_range(2, 0))));
        else if (kind < 85) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
        else if (kind < 88) remote(l, wc_mask(), random_line());
        else wait_cycles($urandom_range(timeouts[round] / 2 + 1, 1));
      end
      wait_quiet();
    end
    u_coal.set_backpressure(0, 0, 0, 0);
    wc_settle();
    $display("random bursts: %0d stores left in %0d WRITE messages", store_count - stores_before,
             wc_kind_count(LINK_WRITE, from));
    if (wc_kind_count(LINK_WRITE, from) >= store_count - stores_before) begin
      u_ref.fail("random bursts: no two stores were merged into one WRITE message");
    end
  end
endtask

// Full-line and single-byte stores interleaved on resident and other lines, with loads of the
// same and other waves and acquires between them.
task automatic wc_test_line_byte();
  int unsigned waves_used = Waves < 6 ? Waves : 6;
  line_addr_t pool[$];
  int unsigned last_writer[line_addr_t];
  u_l2.set_random_latency(4, 30);
  u_l2.set_credit_delay(0, 2);
  for (int unsigned i = 0; i < 6; i++) begin
    pool.push_back(line_at(40 + i, 64));
    last_writer[pool[i]] = 0;
  end

  // directed: full line, single bytes of two waves, loads in between at gaps of zero to three
  for (int unsigned resident = 0; resident < 2; resident++) begin
    for (int unsigned gap = 0; gap < 4; gap++) begin
      for (int unsigned variant = 0; variant < 4; variant++) begin
        line_addr_t  l = fresh_line();
        int unsigned a = wc_wave(variant);
        int unsigned b = wc_wave(variant + 1);
        int unsigned c = wc_wave(variant + 2);
        set_timeouts(variant < 2 ? WcTimeoutLong : 16, 64);
        if (resident) begin
          void'(send_load(c, l));
          wait_quiet();
        end
        void'(send_store(a, l, '1));
        if (gap != 0) wait_cycles(gap - 1);
        void'(send_store(b, l, wc_bytes(1)));
        if (variant[0]) void'(send_load(a, l));
        void'(send_store(b, l, wc_bytes(1)));
        if (gap != 0) wait_cycles(gap);
        void'(send_load(c, l, variant[1] ? '1 : wc_bytes(3)));
        void'(send_store(a, l, wc_bytes(1)));
        void'(send_load(b, l));
        void'(send_store(c, l, '1));
        void'(send_store(a, l, wc_bytes(2)));
        void'(send_acquire(b, variant[0] ? SCOPE_SYS : SCOPE_DEV));
        void'(send_load(b, l));
        void'(send_load(a, l, '1, SCOPE_SYS));
        void'(send_release(a));
        void'(send_load(c, l));
        wait_quiet();
      end
    end
  end
  wc_settle();

  // random over the pool, half of it resident at the start
  for (int unsigned i = 0; i < pool.size(); i += 2) void'(send_load(0, pool[i]));
  wait_quiet();
  for (int unsigned round = 0; round < 4; round++) begin
    set_timeouts($urandom_range(300, 12), 64);
    u_coal.set_backpressure(round % 2 ? 80 : 0, 100, 50, 50);
    for (int unsigned n = 0; n < (Large ? 600 : 450); n++) begin
      int unsigned kind = $urandom_range(99, 0);
      int unsigned w = $urandom_range(waves_used - 1, 0);
      line_addr_t  l = pool[$urandom_range(pool.size()-1, 0)];
      while (u_coal.queued() > 5) @(posedge clk);
      if (kind < 22) begin
        void'(send_store(w, l, '1));
        last_writer[l] = w;
      end else if (kind < 44) begin
        void'(send_store(w, l, wc_bytes(1)));
        last_writer[l] = w;
      end else if (kind < 50) begin
        void'(send_store(w, l, wc_bytes($urandom_range(4, 2))));
        last_writer[l] = w;
      end else if (kind < 62) void'(send_load(last_writer[l], l));
      else if (kind < 74) void'(send_load(w, l, wc_mask()));
      else if (kind < 78) void'(send_load(w, l, '1, SCOPE_SYS));
      else if (kind < 84) begin
        void'(send_acquire(w, kind < 81 ? SCOPE_DEV : SCOPE_SYS));
        void'(send_load(w, l));
      end else if (kind < 89) void'(send_release(w, scope_e'($urandom_range(2, 0))));
      else if (kind < 91) remote(l, wc_bytes($urandom_range(8, 1)), random_line());
      else wait_cycles($urandom_range(12, 1));
    end
    wait_quiet();
  end
  u_coal.set_backpressure(0, 0, 0, 0);
  wc_settle();
endtask

// Workgroup atomics on resident lines with combined stores pending, and stores of other waves to
// the same line in the cycles around them.
task automatic wc_test_inplace();
  int unsigned waves_used = Waves < 8 ? Waves : 8;
  line_addr_t pool[$];
  int from;
  int unsigned atomics = 0;
  u_l2.set_random_latency(4, 30);
  u_l2.set_credit_delay(0, 2);
  set_cmb_timeout(200);
  for (int unsigned i = 0; i < 4; i++) pool.push_back(line_at(48 + i, 72));

  // Every line is resident and fresh for every wave. A workgroup atomic runs in place until a
  // store or an in-place atomic writes the line, and goes to L2 after that.
  for (int unsigned round = 0; round < 3; round++) begin
    set_timeouts(round == 0 ? WcTimeoutLong : $urandom_range(120, 10), 200);
    foreach (pool[i]) void'(send_load(0, pool[i]));
    wait_quiet();
    from = release_link_log.size();
    for (int unsigned n = 0; n < (Large ? 300 : 200); n++) begin
      line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
      int unsigned a = $urandom_range(waves_used - 1, 0);
      int unsigned b = $urandom_range(waves_used - 1, 0);
      int unsigned c = $urandom_range(waves_used - 1, 0);
      bit wide = $urandom_range(2, 0) == 0;
      lane_mask_t lanes = sparse_lanes();
      while (u_coal.queued() > 4) @(posedge clk);
      repeat ($urandom_range(3, 0)) void'(send_store(a, l, wc_mask()));
      void'(send_atomic(
          b,
          l,
          atomic_mask(
              wide, lanes
          ),
          amo_e'($urandom_range(
              7, 0
          )),
          wide,
          $urandom_range(
              3, 0
          ) == 0,
          SCOPE_WG,
          atomic_operands(
              wide)
      ));
      atomics++;
      case ($urandom_range(
          4, 0
      ))
        0: void'(send_store(c, l, atomic_mask(wide, lanes)));
        1: void'(send_store(c, l, wc_mask()));
        2: begin
          void'(send_atomic(
              c,
              l,
              atomic_mask(
                  wide, lanes
              ),
              amo_e'($urandom_range(
                  7, 0
              )),
              wide,
              1'b0,
              SCOPE_WG,
              atomic_operands(
                  wide)
          ));
          atomics++;
          void'(send_store(a, l, wc_bytes(2)));
        end
        3: void'(send_load(c, l, wc_mask()));
        default: void'(send_release(b));
      endcase
      if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(4, 1));
    end
    wait_quiet();
    foreach (pool[i]) begin
      int unsigned sent = wc_msgs(LINK_REDUCE, pool[i], from) + wc_msgs(LINK_ATOMIC, pool[i], from);
      if (sent == 0) begin
        u_ref.fail($sformatf("round %0d: no workgroup atomic on written line %h went to L2", round,
                             pool[i]));
      end
    end
    wc_settle();
  end
  $display("%0d workgroup atomics on resident lines", atomics);

  // the in-place result is pushed at once: a load of a wave that acquired after the fill misses,
  // a device atomic or a release closes the entry, or a store of another wave merges into it
  for (int unsigned round = 0; round < 40; round++) begin
    line_addr_t x = fresh_line();
    bit wide = round[0];
    int unsigned gap = round / 2 % 4;
    lane_mask_t lanes = sparse_lanes() | lane_mask_t'(1);
    set_timeouts(WcTimeoutLong, 200);
    void'(send_load(0, x));
    wait_quiet();
    void'(send_acquire(1));
    wait_quiet();
    wc_burst(x, $urandom_range(3, 1), 3);
    void'(send_atomic(
        0,
        x,
        atomic_mask(
            wide, lanes
        ),
        amo_e'(round % 8),
        wide,
        round[3],
        SCOPE_WG,
        atomic_operands(
            wide)
    ));
    if (gap > 0) wait_cycles(gap);
    case (round / 8)
      0: void'(send_load(1, x));
      1:
      void'(send_atomic(
          1, x, atomic_mask(wide, lanes), AMO_ADD, wide, 1'b0, SCOPE_DEV, atomic_operands(wide)
      ));
      2: void'(send_release(0));
      3: begin
        void'(send_store(2, x, atomic_mask(wide, lanes)));
        void'(send_load(1, x));
      end
      default: begin
        void'(send_store(2, x, wc_bytes(1)));
        void'(send_release(2));
        void'(send_load(0, x));
      end
    endcase
    void'(send_load(2, x));
    wait_quiet();
    wc_settle();
  end
  drain_all();
endtask

// Write-data credits held back or returned slowly while stores keep arriving, with loads of the
// stored lines from other waves and a line that opens a new entry while its last one is sending.
task automatic wc_test_wd_backpressure();
  int unsigned waves_used = Waves < 8 ? Waves : 8;
  line_addr_t pool[$];
  int unsigned delay_lo[4] = '{200, 20, 0, 60};
  int unsigned delay_hi[4] = '{400, 40, 12, 60};
  int unsigned steps[4] = '{120, 350, 350, 250};
  u_l2.set_random_latency(4, 30);
  u_l2.set_credit_delay(0, 2);
  for (int unsigned i = 0; i < ReleaseWcEntries + 2; i++) pool.push_back(line_at(52 + i, 76));

  for (int unsigned phase = 0; phase < 4; phase++) begin
    longint starved = wc_wd_starved;
    set_timeouts(phase == 3 ? WcTimeoutLong : $urandom_range(64, 8), 64);
    u_l2.set_wd_credit_delay(delay_lo[phase], delay_hi[phase]);
    for (int unsigned n = 0; n < steps[phase]; n++) begin
      int unsigned kind = $urandom_range(99, 0);
      int unsigned w = $urandom_range(waves_used - 1, 0);
      line_addr_t  l = pool[$urandom_range(pool.size()-1, 0)];
      while (u_coal.queued() > 6) @(posedge clk);
      if (kind < 60) wc_burst(l, $urandom_range(4, 1), waves_used);
      else if (kind < 78) void'(send_load(w, l, wc_mask()));
      else if (kind < 84) void'(send_load(w, l, '1, SCOPE_SYS));
      else if (kind < 92) void'(send_release(w));
      else if (kind < 95) void'(send_acquire(w));
      else wait_cycles($urandom_range(10, 1));
    end
    wait_quiet();
    u_l2.set_wd_credit_delay(0, 2);
    wc_settle();
    $display("write-data delay %0d to %0d: %0d cycles with data waiting and no credit",
             delay_lo[phase], delay_hi[phase], wc_wd_starved - starved);
    if (phase < 2 && wc_wd_starved - starved < 20) begin
      u_ref.fail($sformatf(
                 "write-data delay %0d to %0d: data waited for a credit in only %0d cycles",
                 delay_lo[phase],
                 delay_hi[phase],
                 wc_wd_starved - starved
                 ));
    end
  end

  // a store opens a second entry of a line whose message is still waiting for its data
  for (int unsigned round = 0; round < 12; round++) begin
    line_addr_t l = fresh_line();
    int from = release_link_log.size();
    longint start;
    u_l2.set_wd_credit_delay(30 + round, 40 + round);
    set_timeouts(WcTimeoutLong, 64);
    for (int unsigned k = 0; k < 3; k++) begin
      line_addr_t other = fresh_line();
      void'(send_store(wc_wave(3), other, '1));
      void'(send_release(wc_wave(3)));
    end
    void'(send_store(0, l, wc_mask()));
    void'(send_store(1, l, wc_mask()));
    void'(send_release(0));
    start = u_ref.cycle;
    while (release_link_find(
        LINK_WRITE, l, from
    ) < 0 && u_ref.cycle - start < 500) begin
      @(posedge clk);
    end
    wait_cycles(round % 4);
    void'(send_store(2, l, wc_bytes(round % 3 + 1)));
    void'(send_store(1, l, wc_mask()));
    void'(send_load(4 % Waves, l, wc_mask()));
    void'(send_store(2, l, wc_bytes(1)));
    void'(send_release(1));
    void'(send_load(0, l));
    wait_quiet();
    u_l2.set_wd_credit_delay(0, 2);
    wc_settle();
    if (wc_msgs(LINK_WRITE, l, from) < 2) begin
      u_ref.fail($sformatf(
                 "round %0d: the stores after the push left in %0d WRITE messages",
                 round,
                 wc_msgs(
                     LINK_WRITE, l, from
                 )
                 ));
    end
  end
  u_l2.set_wd_credit_delay(-1, 0);
endtask

// reset with write-combining entries open or sending, a store in the first cycle after it, then
// sparse stores and loads to the same lines
task automatic wc_test_reset();
  int unsigned waves_used = Waves < 8 ? Waves : 8;
  line_addr_t pool[$];
  int unsigned pending_resets = 0;
  int unsigned sending_resets = 0;
  int from;
  for (int unsigned i = 0; i < 6; i++) pool.push_back(line_at(56 + i % 3, 80 + i));
  for (int unsigned round = 0; round < 12; round++) begin
    req_t first;
    bit accepted;
    int unsigned pending;
    int unsigned sending;
    int unsigned steps = $urandom_range(160, 30);
    u_l2.set_random_latency(4, 60);
    u_l2.set_credit_delay(0, 3);
    u_l2.set_wd_credit_delay(round % 3 == 2 ? 10 : 0, round % 3 == 2 ? 40 : 3);
    u_coal.set_backpressure(round % 2 ? 80 : 0, 100, 0, 100);
    set_timeouts(round % 2 ? WcTimeoutLong : $urandom_range(80, 10), 64);
    foreach (pool[i]) if (i % 2 == round % 2) void'(send_load(0, pool[i]));
    for (int unsigned n = 0; n < steps; n++) begin
      int unsigned kind = $urandom_range(99, 0);
      int unsigned w = $urandom_range(waves_used - 1, 0);
      line_addr_t l = pool[$urandom_range(pool.size()-1, 0)];
      bit wide = $urandom_range(1, 0);
      while (u_coal.queued() > 4) @(posedge clk);
      if (kind < 55) wc_burst(l, $urandom_range(4, 1), waves_used);
      else if (kind < 70) void'(send_load(w, l, wc_mask()));
      else if (kind < 80) begin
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
            SCOPE_WG,
            atomic_operands(
                wide)
        ));
      end else if (kind < 88) void'(send_release(w));
      else if (kind < 92) void'(send_acquire(w));
      else wait_cycles($urandom_range(6, 1));
    end
    wait_cycles($urandom_range(round % 2 ? 12 : 3, 0));

    // requests not yet offered are dropped, and the one offered is taken first
    while (u_coal.pending.size() != 0) void'(u_coal.pending.pop_back());
    while (u_coal.req_valid_o) @(posedge clk);
    pending = u_ref.unperformed_stores();
    sending = u_l2.awaiting_data.size();
    $display("reset %0d: %0d stores not performed, %0d messages waiting for write data", round,
             pending, sending);
    pending_resets += pending != 0;
    sending_resets += sending != 0;
    first = make_req(OP_STORE, round % waves_used, pool[round%pool.size()], wc_bytes(round % 3 + 1),
                     SCOPE_DEV);
    atomic_reset_now(first, accepted);
    if (!accepted) u_ref.fail($sformatf("reset %0d: store not accepted in the first cycle", round));

    // sparse stores right behind, loads of other waves, then a release of every wave
    u_coal.set_backpressure(0, 0, 0, 0);
    u_l2.set_wd_credit_delay(-1, 0);
    for (int unsigned n = 0; n < 24; n++) begin
      int unsigned w = $urandom_range(waves_used - 1, 0);
      line_addr_t  l = pool[(round+n/4)%pool.size()];
      if (n % 4 == 3) void'(send_load(w, l, n % 8 == 3 ? '1 : wc_mask()));
      else void'(send_store(w, l, n % 4 == 0 ? wc_mask() : wc_bytes($urandom_range(3, 1))));
    end
    wc_settle();

    // every entry is free again, so the buffer is not full with all but two of them open
    set_timeouts(WcTimeoutLong, 64);
    from = release_link_log.size();
    for (int unsigned i = 0; i < ReleaseWcEntries - 2; i++) begin
      void'(send_store(wc_wave(i), fresh_line(), wc_mask()));
      wait_quiet();
      wait_cycles(4);
    end
    wait_cycles(30);
    if (wc_kind_count(LINK_WRITE, from) != 0) begin
      u_ref.fail($sformatf(
                 "reset %0d: an entry left with %0d of %0d entries open",
                 round,
                 ReleaseWcEntries - 2,
                 ReleaseWcEntries
                 ));
    end
    wc_settle();
  end
  if (pending_resets < 6 || sending_resets == 0) begin
    u_ref.fail($sformatf(
               "resets with stores pending %0d, with write data waiting %0d",
               pending_resets,
               sending_resets
               ));
  end
endtask

// A workgroup atomic meets the entry of a store to its line in the cycle its timeout closes it,
// while a drain admitted for another closed entry reaches C next. The release and atomic are
// swept across the timeout cycle. The store wrote the resident copy, so every atomic must go to
// L2 behind the store's write. Before atomics stopped running in place on written copies, this
// traffic merged the in-place result into the closing entry and made the channel wait for the
// result's write, which no longer happens and is only counted.
task automatic wc_test_stage_race();
  int unsigned timeout = 24;
  longint holds = wc_stage_holds;
  int from = release_link_log.size();
  line_addr_t written[$];
  u_l2.set_random_latency(4, 20);
  u_l2.set_credit_delay(0, 1);
  set_cmb_timeout(200);
  set_timeouts(timeout, 200);
  for (int unsigned round = 0; round < 48; round++) begin
    line_addr_t r = fresh_line();
    line_addr_t q = fresh_line();
    int unsigned offset = timeout - 12 + round / 3;
    int unsigned gap = round % 3;
    bit wide = round[2];
    lane_mask_t lanes = sparse_lanes() | lane_mask_t'(1);
    void'(send_load(0, r));
    wait_quiet();
    void'(send_store(0, r, wc_mask()));
    void'(send_store(1, q, wc_mask()));
    wait_cycles(offset);
    void'(send_release(1));
    wait_cycles(gap);
    void'(send_atomic(
        0,
        r,
        atomic_mask(
            wide, lanes
        ),
        amo_e'(round % 8),
        wide,
        1'b0,
        SCOPE_WG,
        atomic_operands(
            wide)
    ));
    wait_quiet();
    wc_settle();
    written.push_back(r);
  end
  drain_all();
  $display("%0d cycles in which a beat waited for the write of its result", wc_stage_holds - holds);
  foreach (written[i]) begin
    if (wc_msgs(LINK_REDUCE, written[i], from) == 0) begin
      u_ref.fail($sformatf("round %0d: the atomic on written line %h did not go to L2", i,
                           written[i]));
    end
  end
endtask

// the watched line's empty store, its writes with their acknowledgements, and release offers
line_addr_t wc_empty_line = '0;
longint wc_empty_accept = -1;
longint wc_empty_writes[$];
link_tag_t wc_empty_tags[$];
longint wc_empty_acks[link_tag_t];
bit wc_empty_ack_errors[link_tag_t];
longint wc_rel_offers[MaxWaves][$];
bit wc_rel_errors[MaxWaves][$];
bit wc_rel_waiting = 1'b0;

always @(posedge clk) begin
  if (rst_n) begin
    if (req_valid && req_ready && req.op == OP_STORE && req.mask == '0 &&
        req.line == wc_empty_line) begin
      wc_empty_accept = u_ref.cycle;
    end
    if (link_req_valid && link_req.kind == LINK_WRITE && link_req.line == wc_empty_line) begin
      wc_empty_writes.push_back(u_ref.cycle);
      wc_empty_tags.push_back(link_req.tag);
    end
    if (link_rsp_valid && link_rsp.kind == LINK_RSP_ACK) begin
      foreach (wc_empty_tags[i]) begin
        if (wc_empty_tags[i] == link_rsp.tag && !wc_empty_acks.exists(link_rsp.tag)) begin
          wc_empty_acks[link_rsp.tag] = u_ref.cycle;
          wc_empty_ack_errors[link_rsp.tag] = link_rsp.error;
        end
      end
    end
    if (rel_cpl_valid && !wc_rel_waiting && rel_cpl.wave < MaxWaves) begin
      wc_rel_offers[rel_cpl.wave].push_back(u_ref.cycle);
      wc_rel_errors[rel_cpl.wave].push_back(rel_cpl.error);
    end
    wc_rel_waiting = rel_cpl_valid && !rel_cpl_ready;
  end else begin
    wc_rel_waiting = 1'b0;
  end
end

// A store with an empty mask, alone or joining an entry that another wave's store opened, with
// the entry written at the release or earlier at its timeout, and the write performed or
// acknowledged with the error flag. The empty store's release is offered only after that write's
// acknowledgement, and it reports the failed write, as does the other wave's release.
task automatic wc_test_empty_mask();
  u_l2.set_fixed_latency(60);
  apb_write(ApbCtrl, 32'h1);
  for (int unsigned round = 0; round < 16; round++) begin
    int unsigned w = round % Waves;
    int unsigned v = (round + 1) % Waves;
    bit joined = round[0];
    bit fail = round[1];
    bit early = round[2];
    line_addr_t x = fresh_line();
    int first = -1;
    longint ack = -1;
    string what = $sformatf("round %0d (%s, %s, %s)", round, joined ? "joined" : "alone",
                            early ? "written at its timeout" : "written at the release",
                            fail ? "failed" : "performed");

    if (round[3]) begin
      void'(send_load(v, x));
      wait_quiet();
    end
    set_timeouts(early ? 12 : WcTimeoutLong, 64);
    regs_clear_errors();
    wc_empty_line = x;
    wc_empty_accept = -1;
    wc_empty_writes.delete();
    wc_empty_tags.delete();
    wc_empty_acks.delete();
    wc_empty_ack_errors.delete();
    wc_rel_offers[w].delete();
    wc_rel_errors[w].delete();
    wc_rel_offers[v].delete();
    wc_rel_errors[v].delete();
    if (fail) begin
      u_l2.set_error_kinds(8'(1 << LINK_WRITE));
      u_l2.set_ack_error_rate(1000);
      u_ref.allow_rel_error = 1'b1;
    end

    if (joined) void'(send_store(w, x, lane_bytes(32'h0000_0f0f)));
    void'(send_store(v, x, '0));
    if (early) wait_cycles(40);
    void'(send_release(v));
    if (joined) void'(send_release(w));
    wait_quiet();
    u_l2.set_ack_error_rate(0);
    u_l2.set_error_kinds('1);
    u_ref.allow_rel_error = 1'b0;

    // the write that carries the empty store, and its acknowledgement
    foreach (wc_empty_writes[i]) begin
      if (first < 0 && wc_empty_accept >= 0 && wc_empty_writes[i] > wc_empty_accept) first = i;
    end
    if (wc_empty_accept < 0) begin
      u_ref.fail($sformatf("%s: the empty store was never accepted", what));
    end else if (first < 0) begin
      u_ref.fail($sformatf("%s: no write of line %h after the empty store", what, x));
    end else if (!wc_empty_acks.exists(wc_empty_tags[first])) begin
      u_ref.fail($sformatf("%s: the write of line %h was never acknowledged", what, x));
    end else begin
      ack = wc_empty_acks[wc_empty_tags[first]];
      if (wc_empty_ack_errors[wc_empty_tags[first]] != fail) begin
        u_ref.fail($sformatf("%s: the write was acknowledged with error %0d", what,
                             wc_empty_ack_errors[wc_empty_tags[first]]));
      end
    end

    // releases: each waits for the write and reports its failure
    if (wc_rel_offers[v].size() != 1) begin
      u_ref.fail($sformatf("%s: %0d release offers of wave %0d, expected 1", what,
                           wc_rel_offers[v].size(), v));
    end else begin
      if (ack >= 0 && wc_rel_offers[v][0] <= ack) begin
        u_ref.fail($sformatf(
                   "%s: the release of wave %0d was offered at cycle %0d, not after the acknowledgement of the write at %0d",
                   what, v, wc_rel_offers[v][0], ack));
      end
      if (wc_rel_errors[v][0] != fail) begin
        u_ref.fail($sformatf("%s: the release of wave %0d completed with error %0d", what, v,
                             wc_rel_errors[v][0]));
      end
    end
    if (joined && (wc_rel_offers[w].size() != 1 || wc_rel_errors[w][0] != fail)) begin
      u_ref.fail($sformatf("%s: the release of wave %0d did not complete once with error %0d",
                           what, w, fail));
    end
    regs_settle();
    regs_expect_error(fail ? ApbDataW'(1) << ERR_LINK_ACK : '0, fail ? int'(ERR_LINK_ACK) : -1,
                      '0, what);
    regs_clear_errors();
  end
  wc_empty_line = '0;
  set_timeouts(64, 64);
  apb_write(ApbCtrl, 0);
endtask

`TB_TEST("wc_merge", wc_test_merge())
`TB_TEST("wc_line_byte", wc_test_line_byte())
`TB_TEST("wc_inplace", wc_test_inplace())
`TB_TEST("wc_wd_backpressure", wc_test_wd_backpressure())
`TB_TEST("wc_reset", wc_test_reset())
`TB_TEST("wc_stage_race", wc_test_stage_race())
`TB_TEST("wc_empty_mask", wc_test_empty_mask())
