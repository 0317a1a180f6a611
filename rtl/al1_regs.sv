`include "al1_assert.svh"

module al1_regs
  import al1_pkg::*;
#(
    parameter int unsigned CacheBytes = 65536,
    parameter int unsigned Ways = 8,
    parameter int unsigned Banks = 4,
    parameter int unsigned Mshrs = 64,
    parameter int unsigned Waves = 32,
    parameter int unsigned EpochW = 12,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned WcEntries = 8,
    parameter int unsigned LinkBytes = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // events
    input err_event_t  pipe_err_i,
    input err_event_t  link_err_i,
    input err_event_t  link_second_err_i,
    input perf_event_t perf_i,

    output ctrl_t ctrl_o,
    output logic  irq_o
);

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned Causes = 1 << $bits(err_cause_e);
  localparam int unsigned Counters = 9;

  // block code "AL1" in ASCII, then the release number
  localparam logic [23:0] IdBlock = 24'h414C31;
  localparam logic [3:0] IdMajor = 4'd1;
  localparam logic [3:0] IdMinor = 4'd0;
  localparam logic [ApbDataW-1:0] IdValue = {IdBlock, IdMajor, IdMinor};

  // word offsets
  localparam logic [WordW-1:0] AddrId = WordW'(12'h000 >> 2);
  localparam logic [WordW-1:0] AddrConfig0 = WordW'(12'h004 >> 2);
  localparam logic [WordW-1:0] AddrConfig1 = WordW'(12'h008 >> 2);
  localparam logic [WordW-1:0] AddrCtrl = WordW'(12'h010 >> 2);
  localparam logic [WordW-1:0] AddrTimeout = WordW'(12'h014 >> 2);
  localparam logic [WordW-1:0] AddrErrStatus = WordW'(12'h020 >> 2);
  localparam logic [WordW-1:0] AddrErrInfo = WordW'(12'h024 >> 2);
  localparam logic [WordW-1:0] AddrErrLineLo = WordW'(12'h028 >> 2);
  localparam logic [WordW-1:0] AddrErrLineHi = WordW'(12'h02C >> 2);
  localparam logic [WordW-1:0] AddrCounter = WordW'(12'h040 >> 2);

  // counter order in the map
  typedef enum int unsigned {
    CNT_HIT     = 0,
    CNT_MISS    = 1,
    CNT_MERGE   = 2,
    CNT_ADVANCE = 3,
    CNT_SWEEP   = 4,
    CNT_ACQUIRE = 5,
    CNT_RELEASE = 6,
    CNT_LANES   = 7,
    CNT_REDUCE  = 8
  } counter_e;

  logic        [   WordW-1:0] word;
  logic                       access;
  logic                       write;
  logic                       read;
  logic                       counter_hit;
  logic        [   WordW-1:0] counter_offset;
  logic                       mapped;
  logic        [ApbDataW-1:0] rdata;

  // configuration words
  logic        [ApbDataW-1:0] config0;
  logic        [ApbDataW-1:0] config1;

  // control
  ctrl_t                      ctrl_q;

  // error status
  logic        [  Causes-1:0] status_q;
  logic        [  Causes-1:0] status_d;
  logic        [  Causes-1:0] status_set;
  logic        [  Causes-1:0] status_kept;
  err_cause_e                 info_cause_q;
  line_addr_t                 info_line_q;
  err_cause_e                 first_cause;
  line_addr_t                 first_line;

  // counters
  logic        [ApbDataW-1:0] count_q        [Counters];
  perf_event_t                perf_q;
  logic        [ApbDataW-1:0] count_step     [Counters];

  // access decode
  assign access = apb_psel_i && apb_penable_i;
  assign write = access && apb_pwrite_i;
  assign read = access && !apb_pwrite_i;
  assign word = apb_paddr_i[ApbAddrW-1:2];
  assign counter_offset = word - AddrCounter;
  assign counter_hit = word >= AddrCounter && counter_offset < WordW'(Counters);

  always_comb begin
    mapped = counter_hit;
    case (word)
      AddrId, AddrConfig0, AddrConfig1, AddrCtrl, AddrTimeout: mapped = 1'b1;
      AddrErrStatus, AddrErrInfo, AddrErrLineLo, AddrErrLineHi: mapped = 1'b1;
      default: ;
    endcase
  end

  // build parameters
  always_comb begin
    config0 = '0;
    config0[7:0] = 8'(CacheBytes / 1024);
    config0[12:8] = 5'(Ways);
    config0[15:13] = 3'(Banks);
    config0[22:16] = 7'(Mshrs);
    config0[29:23] = 7'(Waves);
    config1 = '0;
    config1[4:0] = 5'(EpochW);
    config1[12:8] = 5'(CmbEntries);
    config1[20:16] = 5'(WcEntries);
    config1[31:24] = 8'(LinkBytes);
  end

  // read data
  always_comb begin
    rdata = '0;
    case (word)
      AddrId: rdata = IdValue;
      AddrConfig0: rdata = config0;
      AddrConfig1: rdata = config1;
      AddrCtrl: begin
        rdata[0] = ctrl_q.irq_enable;
        rdata[15:8] = ctrl_q.sweep_pace;
      end
      AddrTimeout: begin
        rdata[15:0]  = ctrl_q.wc_timeout;
        rdata[31:16] = ctrl_q.cmb_timeout;
      end
      AddrErrStatus: rdata[Causes-1:0] = status_q;
      AddrErrInfo: rdata[3:0] = info_cause_q;
      AddrErrLineLo: rdata = info_line_q[31:0];
      AddrErrLineHi: rdata[LineAddrW-33:0] = info_line_q[LineAddrW-1:32];
      default: ;
    endcase
    if (counter_hit) begin
      for (int unsigned c = 0; c < Counters; c++) begin
        if (counter_offset == WordW'(c)) rdata = count_q[c];
      end
    end
  end

  assign apb_prdata_o  = read ? rdata : '0;
  // no transfer completes while the block is in reset
  assign apb_pready_o  = rst_ni;
  assign apb_pslverr_o = access && !mapped;

  // control register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.wc_timeout  <= 16'd64;
      ctrl_q.cmb_timeout <= 16'd64;
      ctrl_q.sweep_pace  <= 8'd0;
      ctrl_q.irq_enable  <= 1'b0;
    end else if (write && word == AddrCtrl) begin
      ctrl_q.irq_enable <= apb_pwdata_i[0];
      ctrl_q.sweep_pace <= apb_pwdata_i[15:8];
    end else if (write && word == AddrTimeout) begin
      ctrl_q.wc_timeout  <= apb_pwdata_i[15:0];
      ctrl_q.cmb_timeout <= apb_pwdata_i[31:16];
    end
  end

  assign ctrl_o = ctrl_q;

  // sticky status, write one to clear, where a new event wins over a clear in the same cycle
  always_comb begin
    status_set = '0;
    if (pipe_err_i.valid) status_set[pipe_err_i.cause] = 1'b1;
    if (link_err_i.valid) status_set[link_err_i.cause] = 1'b1;
    if (link_second_err_i.valid) status_set[link_second_err_i.cause] = 1'b1;
    status_set[ERR_NONE] = 1'b0;
    status_kept = status_q;
    if (write && word == AddrErrStatus) status_kept = status_q & ~apb_pwdata_i[Causes-1:0];
    status_d = status_kept | status_set;
    first_cause = pipe_err_i.valid ? pipe_err_i.cause : link_err_i.cause;
    first_line = pipe_err_i.valid ? pipe_err_i.line : link_err_i.line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      info_cause_q <= ERR_NONE;
      info_line_q  <= '0;
    end else begin
      status_q <= status_d;
      if (status_kept == '0 && status_set != '0) begin
        info_cause_q <= first_cause;
        info_line_q  <= first_line;
      end
    end
  end

  assign irq_o = ctrl_q.irq_enable && status_q != '0;

  // Events are counted a cycle late, because they come at the end of long paths through the
  // pipeline arbiters, and the counter's carry chain would follow them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) perf_q <= '0;
    else perf_q <= perf_i;
  end

  always_comb begin
    count_step[CNT_HIT] = ApbDataW'(perf_q.hit);
    count_step[CNT_MISS] = ApbDataW'(perf_q.miss);
    count_step[CNT_MERGE] = ApbDataW'(perf_q.merge);
    count_step[CNT_ADVANCE] = ApbDataW'(perf_q.advance);
    count_step[CNT_SWEEP] = ApbDataW'(perf_q.sweep);
    count_step[CNT_ACQUIRE] = ApbDataW'(perf_q.acquire_done);
    count_step[CNT_RELEASE] = ApbDataW'(perf_q.release_done);
    count_step[CNT_LANES] = ApbDataW'(perf_q.lanes_combined);
    count_step[CNT_REDUCE] = ApbDataW'(perf_q.reduce_sent);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Counters; c++) count_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < Counters; c++) count_q[c] <= count_q[c] + count_step[c];
    end
  end

  // the second link event sets its status bit only
  logic unused_second_line;
  assign unused_second_line = ^link_second_err_i.line;

  `AL1_ASSERT_INIT(LineFitsTwoWords, LineAddrW > 32 && LineAddrW <= 64)
  `AL1_ASSERT_INIT(CausesFitWord, Causes <= ApbDataW)

  `AL1_ASSERT_KNOWN(SelectKnown, apb_psel_i)
  `AL1_ASSERT(AccessKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, apb_paddr_i}))
  `AL1_ASSERT(WriteDataKnown, apb_psel_i && apb_pwrite_i |-> !$isunknown(apb_pwdata_i))
  `AL1_ASSERT(EnableAfterSetup, apb_penable_i |-> apb_psel_i)
  `AL1_ASSERT(PipeErrKnown, !$isunknown(pipe_err_i.valid))
  `AL1_ASSERT(LinkErrKnown, !$isunknown(link_err_i.valid))
  `AL1_ASSERT(SecondErrKnown, !$isunknown(link_second_err_i.valid))
  `AL1_ASSERT(SecondAfterFirst, link_second_err_i.valid |-> link_err_i.valid)
  `AL1_ASSERT(SecondCauseNotNone, link_second_err_i.valid |-> link_second_err_i.cause != ERR_NONE)
  `AL1_ASSERT(PerfKnown, !$isunknown(perf_i))
  `AL1_ASSERT(ErrCauseNotNone, pipe_err_i.valid |-> pipe_err_i.cause != ERR_NONE)
  `AL1_ASSERT(LinkCauseNotNone, link_err_i.valid |-> link_err_i.cause != ERR_NONE)
  `AL1_ASSERT_NEVER(StatusNoneBit, status_q[ERR_NONE])

endmodule
