// epoch, sweeper and release tests

`include "tb_apb.svh"

typedef struct {
  longint     cycle;
  line_data_t data;
  logic       error;
} epoch_rsp_t;

typedef epoch_rsp_t epoch_rsp_q_t[$];
typedef longint epoch_cycle_q_t[$];

// responses, acquire completions and L2 reads seen while a test watches them
bit epoch_capture = 0;
epoch_rsp_q_t epoch_rsp_log[MaxWaves];
epoch_cycle_q_t epoch_acq_log[MaxWaves];
line_addr_t epoch_watch_line;
bit epoch_watch_read = 0;

always @(posedge clk) begin
  if (rst_n && epoch_capture) begin
    if (rsp_valid && rsp_ready) begin
      epoch_rsp_log[rsp.wave].push_back('{cycle: u_ref.cycle, data: rsp.data, error: rsp.error});
    end
    if (acq_cpl_valid && acq_cpl_ready) epoch_acq_log[acq_cpl.wave].push_back(u_ref.cycle);
    if (l2_rd_valid && l2_rd_line == epoch_watch_line) epoch_watch_read = 1;
  end
end

function automatic void epoch_clear_logs();
  foreach (epoch_rsp_log[w]) epoch_rsp_log[w].delete();
  foreach (epoch_acq_log[w]) epoch_acq_log[w].delete();
endfunction

// a load of one line, returning its response once it arrives
task automatic epoch_load(int unsigned wave, line_addr_t line, output epoch_rsp_t result,
                          input scope_e scope = SCOPE_DEV);
  int unsigned count_before = epoch_rsp_log[wave].size();
  void'(send_load(wave, line, '1, scope));
  while (epoch_rsp_log[wave].size() <= count_before) @(posedge clk);
  result = epoch_rsp_log[wave][count_before];
endtask

task automatic epoch_acquire(int unsigned wave, scope_e scope = SCOPE_DEV);
  int unsigned count_before = u_ref.acq_done[wave];
  void'(send_acquire(wave, scope));
  while (u_ref.acq_done[wave] == count_before) @(posedge clk);
endtask

task automatic epoch_release(int unsigned wave, scope_e scope = SCOPE_DEV);
  int unsigned count_before = u_ref.rel_done[wave];
  void'(send_release(wave, scope));
  while (u_ref.rel_done[wave] == count_before) @(posedge clk);
endtask

function automatic int unsigned epoch_wave(int unsigned n);
  return n % Waves;
endfunction

// Remote units and L1 waves pass data through a flag line. A remote producer writes the payload
// and then the flag; consumer waves poll the flag with an acquire before each load and must then
// read the payload. An L1 producer stores the payload, releases, then stores the flag; a remote
// consumer that sees the flag in L2 must see the payload there too.
task automatic test_remote_flag();
  int unsigned rounds = 12;
  int unsigned consumers = Waves < 4 ? Waves : 4;
  line_addr_t flag_in = fresh_line();
  line_addr_t flag_out = fresh_line();
  u_l2.set_random_latency(4, 40);
  u_l2.set_credit_delay(0, 2);
  epoch_capture = 1;
  for (int unsigned round = 1; round <= rounds; round++) begin
    line_addr_t payload_in = fresh_line();
    line_addr_t payload_out = fresh_line();
    line_data_t payload = random_line();
    line_data_t flag_data = '0;
    req_t produce;
    bit consumer_done[MaxWaves];
    epoch_rsp_t seen;
    flag_data[31:0] = round;

    // stale copies of the payload and flag in the cache
    for (int unsigned c = 0; c < consumers; c++) begin
      void'(send_load(c, payload_in));
      void'(send_load(c, flag_in));
      consumer_done[c] = 0;
    end
    wait_quiet();

    fork
      begin
        wait_cycles($urandom_range(60, 0));
        remote(payload_in, '1, payload);
        wait_cycles($urandom_range(20, 0));
        remote(flag_in, 128'hf, flag_data);
      end
      begin
        for (int unsigned c = 0; c < consumers; c++) begin
          fork
            automatic int unsigned wave = c;
            begin
              int unsigned polls = 0;
              while (!consumer_done[wave]) begin
                epoch_acquire(wave, scope_e'((wave + polls) % 3));
                epoch_load(wave, flag_in, seen);
                if (seen.data[31:0] == round) begin
                  epoch_load(wave, payload_in, seen);
                  if (seen.data != payload) begin
                    u_ref.fail($sformatf(
                               "round %0d wave %0d saw the flag but not the payload of line %h",
                               round,
                               wave,
                               payload_in
                               ));
                  end
                  consumer_done[wave] = 1;
                end else if (++polls > 400) begin
                  u_ref.fail($sformatf("round %0d wave %0d never saw the flag", round, wave));
                  consumer_done[wave] = 1;
                end
              end
            end
          join_none
        end
        wait fork;
      end
      begin
        // L1 producer, and a remote consumer that reads L2 once the flag is there
        int unsigned producer = epoch_wave(round + 1);
        req_t flag_store;
        longint unsigned start;
        produce = make_req(OP_STORE, producer, payload_out, '1, SCOPE_DEV);
        void'(issue(produce));
        epoch_release(producer, scope_e'(round % 3));
        flag_store = make_req(OP_STORE, producer, flag_out, 128'hf, SCOPE_DEV);
        void'(issue(flag_store));
        void'(send_release(producer));
        start = u_ref.cycle;
        while (u_l2.peek(flag_out)[31:0] != flag_store.data[31:0] && u_ref.cycle - start < 2000)
          @(posedge clk);
        if (u_l2.peek(flag_out)[31:0] != flag_store.data[31:0]) begin
          u_ref.fail($sformatf("round %0d: the flag store never reached L2", round));
        end else if (u_l2.peek(payload_out) != produce.data) begin
          u_ref.fail($sformatf("round %0d: flag in L2 count_before the payload of line %h", round,
                               payload_out));
        end
      end
    join
    wait_quiet();
  end
  epoch_capture = 0;
endtask

// A miss is read by L2, a remote write then changes the line, and an acquire and a load follow
// while the fill is still queued behind other fills. The waiter from before the acquire may get
// the old data; the load after the acquire must not merge into the older miss. With same_wave
// the acquiring wave is the one that missed, otherwise another wave.
task automatic epoch_fill_race(bit same_wave);
  int unsigned fillers = Mshrs > 8 ? (Mshrs - 6 > 12 ? 12 : Mshrs - 6) : 0;
  int unsigned reached = 0;
  u_l2.set_fixed_latency(40);
  epoch_capture = 1;
  for (int unsigned iteration = 0; iteration < 24; iteration++) begin
    line_addr_t x = fresh_line();
    int unsigned miss_wave = 0;
    int unsigned acq_wave = same_wave ? 0 : 1;
    int unsigned bystander = 2 % Waves;
    longint unsigned id;
    longint acq_cycle;
    epoch_clear_logs();

    // a tagged miss since the last advance, so the acquire below advances the epoch
    void'(send_load(bystander, fresh_line()));
    wait_quiet();
    for (int unsigned f = 0; f < fillers; f++) void'(send_load(bystander, fresh_line()));
    epoch_watch_line = x;
    epoch_watch_read = 0;
    id = send_load(miss_wave, x);
    if (!same_wave) void'(send_load(acq_wave, x));
    while (!epoch_watch_read) @(posedge clk);
    remote(x, lane_bytes(lane_mask_t'($urandom())) | 128'hf, random_line());
    wait_cycles(iteration % 5);
    void'(send_acquire(acq_wave, scope_e'(iteration % 3)));
    void'(send_load(acq_wave, x));
    void'(send_load(bystander, x));
    wait_quiet();
    acq_cycle = epoch_acq_log[acq_wave].size() != 0 ? epoch_acq_log[acq_wave][0] : -1;
    if (epoch_rsp_log[miss_wave].size() != 0 && epoch_rsp_log[miss_wave][0].cycle > acq_cycle) begin
      reached++;
    end
  end
  epoch_capture = 0;
  $display("fill returned after the acquire in %0d of 24 rounds", reached);
  if (reached == 0) u_ref.fail("no fill returned after the acquire, so the corner was not reached");
endtask

// wraparound under continuous acquires: a tagged miss and an acquire per step, with probe lines
// that stale waves and remote writes keep changing
//
// With full set the run lasts two and a half turns of the counter at any width. The last wave then
// leaves the acquire rotation and acquires once per half range, so it is clamped between acquires
// while it keeps loading probes.
task automatic test_epoch_wrap(bit full = 1'b0);
  int unsigned steps = EpochW > 8 ? 600 : ((3 << EpochW) > 2400 ? 2400 : (3 << EpochW));
  int unsigned rotation = full ? Waves - 1 : Waves;
  int unsigned idle_wave = Waves - 1;
  int unsigned half_range = 1 << (EpochW - 1);
  line_addr_t probe[$];
  logic [ApbDataW-1:0] advances_start;
  logic [ApbDataW-1:0] advances_end;
  for (int unsigned i = 0; i < 8; i++) probe.push_back(line_at(i * 3 % Sets, i));
  u_l2.set_random_latency(2, 30);
  foreach (probe[i]) void'(send_load(epoch_wave(i), probe[i]));
  wait_quiet();
  apb_read(ApbCntAdvance, advances_start);
  if (full) steps = 5 * half_range;
  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned w = epoch_wave(step);
    while (u_coal.queued() > 4) @(posedge clk);
    void'(send_load(w, fresh_line()));
    void'(send_acquire((step + 1) % rotation, scope_e'(step % 3)));
    if (step % 5 == 0) begin
      remote(probe[$urandom_range(7, 0)], lane_bytes(lane_mask_t'($urandom())), random_line());
    end
    if (step % 3 == 0) void'(send_load(epoch_wave($urandom()), probe[$urandom_range(7, 0)]));
    if (step % 11 == 0) begin
      void'(send_store(epoch_wave(step + 2), probe[$urandom_range(7, 0)], random_mask()));
    end
    if (step % 37 == 0) void'(send_release(epoch_wave(step + 2)));
    if (full && step % 7 == 0) void'(send_load(idle_wave, probe[$urandom_range(7, 0)]));
    if (full && step % half_range == half_range - 1) void'(send_acquire(idle_wave));
    // a wave that loads a probe, sleeps for about one epoch period, acquires and loads again
    if (step % (1 << (EpochW > 8 ? 8 : EpochW)) == 3) begin
      int unsigned sleeper = (step + 3) % rotation;
      void'(send_load(sleeper, probe[step % 8]));
      void'(send_acquire(sleeper));
      void'(send_load(sleeper, probe[step % 8]));
    end
  end
  wait_quiet();
  apb_read(ApbCntAdvance, advances_end);
  $display("%0d epoch advances over %0d steps at %0d-bit epochs", advances_end - advances_start,
           steps, EpochW);
  if ((full || EpochW <= 8) && advances_end - advances_start < (2 << EpochW)) begin
    u_ref.fail("the epoch counter did not wrap twice, so wraparound was not exercised");
  end
endtask

// DR-5: a system release right behind stores that still sit in the write-combining buffer
task automatic test_dr5_sys_release();
  for (int unsigned variant = 0; variant < 12; variant++) begin
    int unsigned w = epoch_wave(variant);
    int unsigned other = epoch_wave(variant + 1);
    line_addr_t shared = fresh_line();
    if (variant % 2 == 0) u_l2.set_fixed_latency(20 + 10 * variant);
    else u_l2.set_random_latency(5, 120);
    if (variant == 6) apb_write(ApbTimeout, 32'hffff_ffff);
    for (int unsigned k = 0; k < 1 + variant % 4; k++) begin
      void'(send_store(w, fresh_line(), random_mask()));
    end
    void'(send_store(other, shared, lane_bytes(32'h0000_00ff)));
    void'(send_store(w, shared, lane_bytes(32'h0000_ff00)));
    void'(send_release(w, SCOPE_SYS));
    if (variant % 3 == 1) void'(send_store(w, shared, lane_bytes(32'h00ff_0000)));
    if (variant % 3 == 2) void'(send_release(w, SCOPE_SYS));
    void'(send_load(other, shared));
    wait_quiet();
  end
  apb_write(ApbTimeout, ApbTimeoutReset);
  if (u_ref.sys_rel_msgs == 0) u_ref.fail("no SYS_REL message was sent");
endtask

// DR-7: two releases back to back with a store between them and the combining timeouts at their
// maximum, so only the deferred release's own phase flip can close the second store's entry
task automatic test_dr7_release_pair();
  watchdog_limit = 1500;
  apb_write(ApbTimeout, 32'hffff_ffff);
  for (int unsigned variant = 0; variant < 8; variant++) begin
    int unsigned w = epoch_wave(variant);
    line_addr_t x = fresh_line();
    line_addr_t y = variant % 2 != 0 ? x : fresh_line();
    longint unsigned start;
    int unsigned count_before = u_ref.rel_done[w];
    u_l2.set_fixed_latency(100 + 20 * variant);
    void'(send_store(w, x));
    void'(send_release(w, variant % 4 == 3 ? SCOPE_WG : SCOPE_DEV));
    void'(send_store(w, y, lane_bytes(32'h0000_f0f0)));
    if (variant >= 4) void'(send_store(epoch_wave(w + 1), y, lane_bytes(32'h0f00_0000)));
    void'(send_release(w, variant % 4 == 2 ? SCOPE_SYS : SCOPE_DEV));
    // a store behind the deferred release opens an entry that only its phase flip closes
    void'(send_store(w, fresh_line()));
    start = u_ref.cycle;
    while (u_ref.rel_done[w] < count_before + 2 && u_ref.cycle - start < 1200) @(posedge clk);
    if (u_ref.rel_done[w] < count_before + 2) begin
      u_ref.fail($sformatf("variant %0d: the second release of wave %0d did not complete", variant,
                           w));
    end
    wait_quiet();
  end
  apb_write(ApbTimeout, ApbTimeoutReset);
endtask

// DR-11: alternating misses and acquires, acquire latency checked on every acquire
task automatic test_dr11_acquire_miss();
  // at 4-bit epochs with many sets the sweeper holds loads for most cycles
  int unsigned steps = (EpochW <= 4 && Sets > 64) ? 400 : 2000;
  u_l2.set_fixed_latency(Large ? 40 : 20);
  for (int unsigned step = 0; step < steps; step++) begin
    while (u_coal.queued() > 4) @(posedge clk);
    void'(send_load(epoch_wave(step), fresh_line()));
    void'(send_acquire(epoch_wave(step + 1), scope_e'(step % 3)));
    if (step % 500 == 250) u_l2.set_random_latency(5, 80);
    if (step % 500 == 0) u_l2.set_fixed_latency(Large ? 40 : 20);
  end
  wait_quiet();
  $display("acquire latency measured on %0d acquires", u_ref.acq_checked);
  figure("dr11_acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// DR-12: every wave stores to one line and releases together, with acquires during the burst of
// release completions
task automatic test_dr12_release_burst();
  for (int unsigned round = 0; round < 4; round++) begin
    line_addr_t shared = fresh_line();
    u_l2.set_fixed_latency(60);
    u_coal.set_backpressure(0, 0, 0, round % 2 != 0 ? 300 : 0);
    for (int unsigned w = 0; w < Waves; w++) void'(send_store(w, shared, lane_bytes(1 << (w % 32))));
    for (int unsigned w = 0; w < Waves; w++) void'(send_release(w));
    for (int unsigned k = 0; k < 160; k++) begin
      if (k % 2 == round % 2 || round >= 2) void'(send_acquire(epoch_wave(k), scope_e'(k % 3)));
      else void'(send_load(epoch_wave(k), shared));
    end
    wait_quiet();
  end
  u_coal.set_backpressure(0, 0, 0, 0);
  $display("acquire latency measured on %0d acquires", u_ref.acq_checked);
  figure("dr12_acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// sweeper share of tag slots with an acquire every 100 cycles under load traffic
task automatic test_sweep_slots();
  int unsigned cycles = 20000;
  line_addr_t warm[$];
  logic [ApbDataW-1:0] sweeps_start;
  logic [ApbDataW-1:0] sweeps_end;
  logic [ApbDataW-1:0] advances_start;
  logic [ApbDataW-1:0] advances_end;
  longint cycle_start;
  real share;
  for (int unsigned set = 0; set < Sets; set++) warm.push_back(line_at(set, 0));
  u_l2.set_random_latency(20, 80);
  foreach (warm[i]) void'(send_load(epoch_wave(i), warm[i]));
  wait_quiet();
  apb_read(ApbCntAdvance, advances_start);
  apb_read(ApbCntSweep, sweeps_start);
  cycle_start = u_ref.cycle;
  for (int unsigned c = 0; c < cycles; c++) begin
    if (c % 100 == 0) void'(send_acquire(epoch_wave(c / 100), scope_e'((c / 100) % 3)));
    if (u_coal.queued() < 4) begin
      if ($urandom_range(9, 0) < 3) void'(send_load(epoch_wave(c), fresh_line()));
      else void'(send_load(epoch_wave(c), warm[$urandom_range(warm.size() - 1, 0)]));
    end
    @(posedge clk);
  end
  apb_read(ApbCntSweep, sweeps_end);
  apb_read(ApbCntAdvance, advances_end);
  share = 100.0 * real'(sweeps_end - sweeps_start) / real'(u_ref.cycle - cycle_start);
  wait_quiet();
  $display("%0d sweeper slots and %0d epoch advances in %0d cycles at %0d-bit epochs",
           sweeps_end - sweeps_start, advances_end - advances_start, u_ref.cycle - cycle_start,
           EpochW);
  if (advances_end - advances_start < cycles / 200) begin
    u_ref.fail("too few epoch advances for the sweeper figure");
  end
  if (EpochW == 12) figure("sweeper_tag_slots_percent", share, 1.0, 1);
  else $display("sweeper tag slots %0.3f%% (the 1%% target applies at 12-bit epochs)", share);
endtask

// random traffic for the parameter sweep: many sets, frequent acquires, remote writes
task automatic test_epoch_random();
  int unsigned requests = 3000;
  line_addr_t pool[$];
  for (int unsigned i = 0; i < 24; i++) pool.push_back(line_at($urandom_range(Sets - 1, 0), i % (Ways + 2)));
  u_l2.set_random_latency(2, 60);
  u_l2.set_credit_delay(0, 3);
  u_l2.set_rsp_gap_rate(100);
  for (int unsigned n = 0; n < requests; n++) begin
    int unsigned w = epoch_wave($urandom());
    int unsigned kind = $urandom_range(99, 0);
    line_addr_t line = pool[$urandom_range(pool.size() - 1, 0)];
    if (n % 750 == 0) u_coal.set_backpressure((n / 750) % 2 != 0 ? 100 : 0, 150, 50, 150);
    while (u_coal.queued() > 4) @(posedge clk);
    if (kind < 35) void'(send_load(w, line, random_mask(), kind < 2 ? SCOPE_SYS : SCOPE_DEV));
    else if (kind < 45) void'(send_load(w, fresh_line()));
    else if (kind < 65) void'(send_store(w, line, random_mask()));
    else if (kind < 80) void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 88) void'(send_release(w, scope_e'($urandom_range(2, 0))));
    else if (kind < 94) remote(line, lane_bytes(lane_mask_t'($urandom())), random_line());
    else wait_cycles($urandom_range(10, 1));
  end
  wait_quiet();
  u_coal.set_backpressure(0, 0, 0, 0);
endtask

// Wraparound under continuous acquires with lines resident in every set. The epoch monitor checks
// every line read at C. Probes look up random sets, so many lines are read again only several
// advances after they were installed. The pipe is left idle between steps first, then kept busy.
task automatic test_epoch_window();
  int unsigned steps = EpochW > 8 ? 200 : 3 << EpochW;
  int unsigned probes = Sets < 16 ? Sets : 16;
  logic [ApbDataW-1:0] advances_start;
  logic [ApbDataW-1:0] advances_end;
  logic [ApbDataW-1:0] sweeps_start;
  logic [ApbDataW-1:0] sweeps_end;
  longint unsigned checked_start;

  // a line in every way of every set
  u_l2.set_fixed_latency(8);
  for (int unsigned tag = 0; tag < Ways; tag++) begin
    for (int unsigned set = 0; set < Sets; set++) begin
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_load(epoch_wave(set), line_at(set, tag)));
    end
  end
  wait_quiet();
  apb_read(ApbCntAdvance, advances_start);
  apb_read(ApbCntSweep, sweeps_start);
  checked_start = u_epoch_monitor.lines_checked;

  for (int unsigned busy = 0; busy < 2; busy++) begin
    if (busy != 0) u_l2.set_random_latency(5, 60);
    for (int unsigned step = 0; step < steps; step++) begin
      int unsigned w = epoch_wave(step);
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_load(w, fresh_line()));
      void'(send_acquire(epoch_wave(step + 1), scope_e'(step % 3)));
      for (int unsigned k = 0; k < probes; k++) begin
        int unsigned set = $urandom_range(Sets - 1, 0);
        int unsigned tag = $urandom_range(Ways, 0);
        if (busy != 0) while (u_coal.queued() > 6) @(posedge clk);
        if (busy != 0 && k % 4 == 1) begin
          void'(send_store(epoch_wave(w + k), line_at(set, tag), random_mask()));
        end else begin
          void'(send_load(epoch_wave(w + k), line_at(set, tag)));
        end
        if (busy != 0 && k % 4 == 3) void'(send_acquire(epoch_wave(w + k + 1)));
      end
      if (busy == 0) wait_quiet();
    end
    wait_quiet();
  end

  apb_read(ApbCntAdvance, advances_end);
  apb_read(ApbCntSweep, sweeps_end);
  $display("%0d epoch advances, %0d sweeper slots and %0d valid ways checked at C at %0d-bit epochs",
           advances_end - advances_start, sweeps_end - sweeps_start,
           u_epoch_monitor.lines_checked - checked_start, EpochW);
  if (EpochW <= 8 && advances_end - advances_start < (4 << EpochW)) begin
    u_ref.fail("the epoch counter did not wrap four times");
  end
  if (sweeps_end == sweeps_start) u_ref.fail("the sweeper took no slot");
  if (u_epoch_monitor.lines_checked == checked_start) u_ref.fail("no valid way was read at C");
  figure("epoch_window_acquire_latency_max_cycles", real'(u_ref.acq_max_latency), 4.0, 1);
endtask

// Lines wait in sets that nothing else touches while the epoch counter wraps several times, and
// each is then loaded once at a chosen age: at and past the retire threshold, at half the counter
// range, and whole wraps past an age below the threshold, where a wrapped age reads as young. A
// few are loaded again by wave 0 just below the threshold, where they may still hit. Every step
// is a miss in an odd set and an acquire, so it advances the epoch once. The miss is a load of a
// line that its wave loaded before its last acquire. Wave 0 never acquires, so only the age limit
// keeps its loads off the old lines.
typedef struct {
  line_addr_t  line;
  int unsigned wave;
} epoch_probe_t;

typedef epoch_probe_t epoch_probe_q_t[$];

task automatic test_epoch_age();
  int unsigned range = 1 << EpochW;
  int unsigned retire = 1 << (EpochW - 2);
  int unsigned wraps = EpochW > 8 ? 3 : 6;
  int unsigned ages[$];
  line_addr_t traffic[$];
  epoch_probe_q_t by_age[int unsigned];
  int unsigned probes = 0;
  int unsigned wrapped = 0;
  int unsigned steps = 0;
  int unsigned turned_down = 0;
  int unsigned young = 0;
  int unsigned young_hits = 0;
  logic [ApbDataW-1:0] advances_start;
  logic [ApbDataW-1:0] advances_end;

  // ages, whole wraps first
  for (int unsigned k = 1; k <= wraps; k++) begin
    ages.push_back(k * range);
    ages.push_back(k * range + 1);
    ages.push_back(k * range + retire / 2);
    ages.push_back(k * range + retire - 1);
  end
  ages.push_back(retire);
  ages.push_back(retire + 1);
  ages.push_back(range / 2);
  ages.push_back(range - 1);
  ages.push_back(retire / 2);
  ages.push_back(retire - 1);

  // every way of the even sets, loaded by wave 0
  u_l2.set_fixed_latency(8);
  for (int unsigned set = 0; set < Sets; set += 2) begin
    for (int unsigned tag = 0; tag < Ways; tag++) begin
      int unsigned age = ages[probes % ages.size()];
      int unsigned wave = (age < retire || probes % 2 == 0) ? 0 : 1 + (probes / 2) % (Waves - 1);
      by_age[age].push_back('{line: line_at(set, tag), wave: wave});
      if (age > steps) steps = age;
      probes++;
      while (u_coal.queued() > 4) @(posedge clk);
      void'(send_load(0, line_at(set, tag)));
    end
  end
  wait_quiet();
  apb_read(ApbCntAdvance, advances_start);

  // a line comes back to the same wave, which has acquired since it loaded the line
  for (int unsigned i = 0; i < (Waves - 1) * (Waves > 16 ? 1 : 32 / (Waves - 1)); i++) begin
    traffic.push_back(fresh_in_set(2 * (i % (Sets / 2)) + 1));
  end

  u_l2.set_random_latency(2, 40);
  for (int unsigned step = 1; step <= steps; step++) begin
    int unsigned w = 1 + step % (Waves - 1);
    while (u_coal.queued() > 4) @(posedge clk);
    void'(send_load(w, traffic[step % traffic.size()]));
    void'(send_acquire(w, scope_e'($urandom_range(2, 0))));
    if (by_age.exists(step)) begin
      foreach (by_age[step][i]) void'(send_load(by_age[step][i].wave, by_age[step][i].line));
      if (step >= range && step % range < retire) wrapped += by_age[step].size();
    end
  end
  wait_quiet();

  apb_read(ApbCntAdvance, advances_end);
  foreach (by_age[age]) begin
    foreach (by_age[age][i]) begin
      line_addr_t line = by_age[age][i].line;
      if (age < retire) begin
        young++;
        if (u_ref.age_line_reads[line].size() == 1) young_hits++;
      end else if (u_ref.age_refused_on.exists(line)) begin
        turned_down++;
      end
    end
  end
  $display("%0d old lines loaded over %0d epoch advances at %0d-bit epochs, %0d of them at a wrapped age below %0d; the line age check turned down the old copy of %0d",
           probes - young, advances_end - advances_start, EpochW, wrapped, retire, turned_down);
  $display("%0d lines younger than %0d loaded again by wave 0, %0d of them hit", young, retire,
           young_hits);
  if (advances_end - advances_start != steps) begin
    u_ref.fail($sformatf("%0d epoch advances for %0d acquires that each follow a miss",
                         advances_end - advances_start, steps));
  end
  if (wrapped == 0) u_ref.fail("no old line was loaded at a wrapped age");
  if (turned_down != probes - young) begin
    u_ref.fail($sformatf("the line age check turned down the old copy of %0d of %0d old lines",
                         turned_down, probes - young));
  end
endtask

`TB_TEST("remote_flag", test_remote_flag())
`TB_TEST("fill_before_acquire", epoch_fill_race(1))
`TB_TEST("secondary_newer", epoch_fill_race(0))
`TB_TEST("epoch_wrap", test_epoch_wrap())
`TB_TEST("epoch_wrap_full", test_epoch_wrap(1'b1))
`TB_TEST("dr5_sys_release", test_dr5_sys_release())
`TB_TEST("dr7_release_pair", test_dr7_release_pair())
`TB_TEST("dr11_acquire_miss", test_dr11_acquire_miss())
`TB_TEST("dr12_release_burst", test_dr12_release_burst())
`TB_TEST("sweep_slots", test_sweep_slots())
`TB_TEST("epoch_random", test_epoch_random())
`TB_TEST("epoch_window", test_epoch_window())
`TB_TEST("epoch_age", test_epoch_age())
