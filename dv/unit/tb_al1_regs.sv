module tb_al1_regs;

  import al1_pkg::*;

  localparam int unsigned Counters = 9;
  localparam int unsigned CountW = 32;
  localparam longint unsigned CountRange = 64'd1 << CountW;
  localparam logic [ApbAddrW-1:0] CounterBase = 12'h040;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned CycleLimit = 20000;

  // counts below the wrap at each preset
  localparam longint unsigned Offsets[3] = '{1, 3, 17};
  localparam longint unsigned LanesOffsets[3] = '{1, 63, 1000};

  // counter order in the register map
  localparam int unsigned CntHit = 0;
  localparam int unsigned CntMiss = 1;
  localparam int unsigned CntMerge = 2;
  localparam int unsigned CntAdvance = 3;
  localparam int unsigned CntSweep = 4;
  localparam int unsigned CntAcquire = 5;
  localparam int unsigned CntRelease = 6;
  localparam int unsigned CntLanes = 7;
  localparam int unsigned CntReduce = 8;

  logic                       clk;
  logic                       rst_n;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [ApbAddrW-1:0] paddr;
  logic        [ApbDataW-1:0] pwdata;
  logic        [ApbDataW-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  err_event_t                 no_error;
  perf_event_t                perf;
  perf_event_t                reported;  // events of the previous cycle, added at this edge
  ctrl_t                      ctrl;
  logic                       irq;

  // lane operations the port can carry in one cycle
  localparam int unsigned LanesMax = 2 ** $bits(perf.lanes_combined) - 1;

  longint unsigned expected        [Counters];
  longint unsigned added           [Counters];
  int unsigned     reads           [Counters];
  int unsigned     increment_reads [Counters];
  int unsigned     wrap_reads      [Counters];
  int unsigned     reads_after_wrap[Counters];
  int unsigned     wraps           [Counters];
  int unsigned     ignored_writes  [Counters];
  int unsigned     access_counter;
  int unsigned     cycles;
  int unsigned     errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign no_error = '0;

  al1_regs u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_prdata_o     (prdata),
      .apb_pready_o     (pready),
      .apb_pslverr_o    (pslverr),
      .pipe_err_i       (no_error),
      .link_err_i       (no_error),
      .link_second_err_i(no_error),
      .perf_i           (perf),
      .ctrl_o           (ctrl),
      .irq_o            (irq)
  );

  function automatic string counter_name(int unsigned c);
    case (c)
      CntHit: return "CNT_HIT";
      CntMiss: return "CNT_MISS";
      CntMerge: return "CNT_MERGE";
      CntAdvance: return "CNT_ADVANCE";
      CntSweep: return "CNT_SWEEP";
      CntAcquire: return "CNT_ACQUIRE";
      CntRelease: return "CNT_RELEASE";
      CntLanes: return "CNT_LANES";
      default: return "CNT_REDUCE";
    endcase
  endfunction

  function automatic longint unsigned step_of(perf_event_t events, int unsigned c);
    case (c)
      CntHit: return longint'(events.hit);
      CntMiss: return longint'(events.miss);
      CntMerge: return longint'(events.merge);
      CntAdvance: return longint'(events.advance);
      CntSweep: return longint'(events.sweep);
      CntAcquire: return longint'(events.acquire_done);
      CntRelease: return longint'(events.release_done);
      CntLanes: return longint'(events.lanes_combined);
      default: return longint'(events.reduce_sent);
    endcase
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // a rate of 1000 reports every event and the widest lane count in every cycle
  function automatic perf_event_t random_events(int unsigned rate);
    perf_event_t events;
    events.hit = chance(rate);
    events.miss = chance(rate);
    events.merge = chance(rate);
    events.advance = chance(rate);
    events.sweep = chance(rate);
    events.acquire_done = chance(rate);
    events.release_done = chance(rate);
    events.reduce_sent = chance(rate);
    if (rate >= 1000) begin
      events.lanes_combined = 6'(LanesMax);
    end else begin
      case ($urandom_range(
          5
      ))
        0: events.lanes_combined = '0;
        1: events.lanes_combined = 6'd1;
        2: events.lanes_combined = 6'd32;
        3, 4: events.lanes_combined = 6'(LanesMax);
        default: events.lanes_combined = 6'($urandom_range(LanesMax));
      endcase
    end
    return events;
  endfunction

  task automatic report(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR %m at %0t: %s", $time, what);
  endtask

  // one clock cycle, entered and left at the falling edge
  task automatic run_cycle(perf_event_t events);
    longint unsigned next;
    string           name;
    perf = events;
    name = counter_name(access_counter);
    #1;

    // access phase checks
    if (!rst_n) begin
      if (pready !== 1'b0) report("pready high in reset");
    end else if (psel && penable) begin
      if (pready !== 1'b1) report("pready low in the access phase");
      if (pslverr !== 1'b0) report($sformatf("pslverr on %s", name));
      if (!pwrite) begin
        if (prdata !== CountW'(expected[access_counter])) begin
          report($sformatf(
                 "%s read %h, expected %h", name, prdata, CountW'(expected[access_counter])));
        end
        reads[access_counter]++;
        if (step_of(reported, access_counter) != 0) increment_reads[access_counter]++;
        if (expected[access_counter] + step_of(reported, access_counter) >= CountRange) begin
          wrap_reads[access_counter]++;
        end
        if (wraps[access_counter] != 0) reads_after_wrap[access_counter]++;
      end
    end

    // counts after the rising edge: a counter adds the events reported one cycle earlier
    @(posedge clk);
    cycles++;
    if (rst_n) begin
      for (int unsigned c = 0; c < Counters; c++) begin
        next = expected[c] + step_of(reported, c);
        added[c] += step_of(reported, c);
        if (next >= CountRange) wraps[c]++;
        expected[c] = next % CountRange;
      end
      reported = perf;
    end else begin
      reported = '0;
    end
    @(negedge clk);
  endtask

  task automatic idle(int unsigned rate);
    psel = 1'b0;
    penable = 1'b0;
    run_cycle(random_events(rate));
  endtask

  task automatic apb_access(int unsigned c, bit write, logic [ApbDataW-1:0] data,
                            int unsigned rate);
    access_counter = c;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = CounterBase + ApbAddrW'(4 * c);
    pwdata = data;
    run_cycle(random_events(rate));
    penable = 1'b1;
    run_cycle(random_events(rate));
    if (write) ignored_writes[c]++;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = $urandom();
  endtask

  task automatic apb_read(int unsigned c, int unsigned rate);
    apb_access(c, 1'b0, '0, rate);
  endtask

  // The counters cannot be written through APB, so each preset is deposited into the unit.
  task automatic preset(int unsigned c, longint unsigned value);
    u_dut.count_q[c] = CountW'(value);
    expected[c] = value;
  endtask

  // reset asserted at a falling edge, with events still reported
  task automatic apply_reset(int unsigned length);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b0;
    for (int unsigned c = 0; c < Counters; c++) expected[c] = 0;
    repeat (length) run_cycle(random_events(500));
    rst_n = 1'b1;
  endtask

  // counter c from value up by at least distance counts, read mostly at itself
  task automatic run_across(int unsigned c, longint unsigned value, longint unsigned distance);
    longint unsigned start;
    int unsigned     first_cycle;
    int unsigned     tail;
    int unsigned     pick;
    preset(c, value);
    start = added[c];
    first_cycle = cycles;
    tail = 4;
    while (tail != 0) begin
      if (added[c] - start >= distance) tail--;
      if (cycles - first_cycle > CycleLimit) begin
        report($sformatf("%s moved only %0d counts", counter_name(c), added[c] - start));
        break;
      end
      pick = $urandom_range(9);
      case (pick)
        0: apb_read($urandom_range(Counters - 1), 500);
        1: apb_access(c, 1'b1, $urandom_range(1) != 0 ? '1 : ApbDataW'($urandom()), 500);
        2: idle(500);
        default: apb_read(c, 500);
      endcase
    end
  endtask

  initial begin
    int unsigned     seed;
    longint unsigned distance;
    longint unsigned offset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_al1_regs seed %0d", seed);

    errors = 0;
    cycles = 0;
    access_counter = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    perf = '0;
    for (int unsigned c = 0; c < Counters; c++) begin
      added[c] = 0;
      reads[c] = 0;
      increment_reads[c] = 0;
      wrap_reads[c] = 0;
      reads_after_wrap[c] = 0;
      wraps[c] = 0;
      ignored_writes[c] = 0;
    end
    rst_n = 1'b0;
    @(negedge clk);

    // count from zero after reset
    apply_reset(4);
    for (int unsigned c = 0; c < Counters; c++) apb_read(c, 500);

    // each counter across its wrap, and across bit 31
    for (int unsigned c = 0; c < Counters; c++) begin
      distance = c == CntLanes ? 4 * LanesMax : 16;
      foreach (Offsets[i]) begin
        offset = c == CntLanes ? LanesOffsets[i] : Offsets[i];
        run_across(c, CountRange - offset, offset + distance);
      end
      run_across(c, CountRange / 2 - 3, 3 + distance);
    end

    // Every counter counts in every cycle. Each preset puts the wrap of a counter in the access
    // phase of its first read, which must still return the count before the wrap. The idle cycle
    // reports every event, so the counters step from the first edge after the presets.
    idle(1000);
    for (int unsigned c = 0; c < Counters; c++) begin
      offset = c == CntLanes ? longint'(LanesMax) * (2 * c + 2) - 5 : 2 * c + 2;
      preset(c, CountRange - offset);
    end
    repeat (4) begin
      for (int unsigned c = 0; c < Counters; c++) apb_read(c, 1000);
    end

    // reset clears counters close to their wrap
    for (int unsigned c = 0; c < Counters; c++) preset(c, CountRange - 2);
    idle(1000);
    apply_reset(2);
    for (int unsigned c = 0; c < Counters; c++) apb_read(c, 500);

    // every counter must have been read across a wrap
    for (int unsigned c = 0; c < Counters; c++) begin
      $display("%s: %0d reads, %0d with an increment, %0d in a wrap, %0d wraps, %0d writes",
               counter_name(c), reads[c], increment_reads[c], wrap_reads[c], wraps[c],
               ignored_writes[c]);
      if (wraps[c] < 4) report($sformatf("%s wrapped %0d times", counter_name(c), wraps[c]));
      if (wrap_reads[c] == 0 || reads_after_wrap[c] == 0 || increment_reads[c] == 0) begin
        report($sformatf("%s never read in or after a wrap", counter_name(c)));
      end
      if (ignored_writes[c] == 0) report($sformatf("%s never written", counter_name(c)));
    end

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
