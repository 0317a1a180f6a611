module tb_l2_model
  import al1_pkg::*;
#(
    parameter  int unsigned LinkBytes  = 64,
    parameter  int unsigned ReqCredits = 8,
    parameter  int unsigned WdCredits  = 8,
    parameter  int unsigned RspCredits = 12,
    localparam int unsigned LinkBits   = LinkBytes * 8,
    localparam int unsigned LinkBeats  = LineBytes / LinkBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      link_req_valid_i,
    input  link_req_t link_req_i,
    output logic      link_req_credit_o,

    input  logic                 link_wd_valid_i,
    input  logic [ LinkBits-1:0] link_wd_data_i,
    input  logic [LinkBytes-1:0] link_wd_mask_i,
    input  logic                 link_wd_last_i,
    output logic                 link_wd_credit_o,

    output logic                     link_rsp_valid_o,
    output link_rsp_t                link_rsp_o,
    output logic      [LinkBits-1:0] link_rsp_data_o,
    input  logic                     link_rsp_credit_i,

    output logic       wr_valid_o,
    output line_addr_t wr_line_o,
    output byte_mask_t wr_mask_o,
    output line_data_t wr_data_o,
    output logic       wr_remote_o,
    output logic       wr_failed_o,

    output logic       rd_valid_o,
    output line_addr_t rd_line_o,
    output line_data_t rd_data_o,

    output int unsigned errors_o
);

  typedef logic [63:0] cycle_t;

  // one request taken from the link and not yet performed
  typedef struct packed {
    logic [2:0]  kind;
    link_tag_t   tag;
    line_addr_t  line;
    logic [3:0]  amo;
    logic        amo_wide;
    cycle_t      arrival;
    cycle_t      perform_at;
    cycle_t      min_rsp_at;
    logic [31:0] seq;
    logic [31:0] beats;
    logic        data_done;
    line_data_t  data;
    byte_mask_t  mask;
    logic        answered;
    logic        acked_error;
    logic        forced_error;
  } pending_t;

  // one response waiting for the response channel
  typedef struct packed {
    link_tag_t              tag;
    logic                   is_data;
    logic                   error;
    logic [LinkBeats-1:0]   error_beats;
    line_data_t             data;
    cycle_t                 send_at;
  } response_t;

  // work posted by the remote compute unit tasks
  typedef struct packed {
    logic       reduce;
    line_addr_t line;
    byte_mask_t mask;
    line_data_t data;
    logic [3:0] amo;
    logic       amo_wide;
  } remote_op_t;

  // knobs
  int unsigned                latency_lo = 4;
  int unsigned                latency_hi = 40;
  bit                         in_order_rsp = 1'b0;
  int unsigned                credit_delay_lo = 0;
  int unsigned                credit_delay_hi = 0;
  bit                         wd_delay_own = 1'b0;
  int unsigned                wd_delay_lo = 0;
  int unsigned                wd_delay_hi = 0;
  int unsigned                rsp_gap_permille = 0;
  int unsigned                read_error_permille = 0;
  int unsigned                ack_error_permille = 0;
  int unsigned                unknown_tag_permille = 0;
  bit                         unknown_tag_lowest = 1'b0;
  logic        [         7:0] error_kinds = '1;
  int unsigned                read_tags = 1 << LinkIdxW;
  int unsigned                write_tags = 1 << LinkIdxW;
  int unsigned                phantom_credits = 0;
  int                         atomic_error_beat = -1;
  int unsigned                atomic_cut_permille = 0;
  bit                         beyond_armed = 1'b0;
  cycle_t                     beyond_from;
  int                         lone_beyond_form = -1;
  bit                         pause_after_error = 1'b0;
  bit                         errors_first = 1'b0;
  bit                         upsets_first = 1'b0;
  bit                         hold_partner = 1'b0;
  bit                         partner_next = 1'b0;
  int unsigned                beyond_after = 0;
  logic        [         7:0] answer_kinds = '0;
  int unsigned                answer_permille = 0;
  logic        [         7:0] refuse_kinds = '0;
  int unsigned                refuse_permille = 0;
  bit                         fault_armed = 1'b0;
  logic        [         7:0] sys_error_kinds = '0;
  int unsigned                sys_error_permille = 0;
  line_addr_t                 fault_line;
  int unsigned                fault_latency;

  // statistics, readable by the testbench
  int unsigned                reads_performed = 0;
  int unsigned                writes_performed = 0;
  int unsigned                remote_writes_performed = 0;
  int unsigned                requests_taken = 0;
  int unsigned                beats_sent = 0;
  int unsigned                read_errors_injected = 0;
  int unsigned                ack_errors_injected = 0;
  int unsigned                refusals_injected = 0;
  int unsigned                sys_acq_errors_injected = 0;
  int unsigned                sys_rel_errors_injected = 0;
  int unsigned                unknown_tags_injected = 0;
  int unsigned                unknown_tags_early = 0;
  cycle_t                     unknown_sent_at             [link_tag_t];
  int unsigned                overcredits_injected = 0;
  int unsigned                atomic_errors_injected = 0;
  int unsigned                atomic_cuts_injected = 0;
  link_tag_t                  last_beyond_tag;
  logic                       beyond_driven = 1'b0;
  logic                       unknown_driven = 1'b0;
  int unsigned                strays_sent = 0;
  int unsigned                strays_missed = 0;

  // golden memory and link state
  line_data_t                 memory                      [line_addr_t];
  pending_t                   pending                     [int unsigned];
  int unsigned                arrival_order               [          $];
  int unsigned                awaiting_data               [          $];
  int unsigned                next_id;
  int unsigned                line_next_seq               [line_addr_t];
  int unsigned                line_done_seq               [line_addr_t];
  int unsigned                tag_busy                    [ link_tag_t];
  response_t                  responses                   [          $];
  response_t                  current;
  bit                         current_active;
  int unsigned                current_beat;
  bit                         current_hold;
  bit                         answered_valid;
  bit                         answered_error;
  link_tag_t                  answered_tag;
  bit                         stray_armed;
  cycle_t                     stray_at;
  link_tag_t                  stray_tag;
  int unsigned                stray_index;
  cycle_t                     req_credit_due              [          $];
  cycle_t                     wd_credit_due               [          $];
  int unsigned                l1_req_credits;
  int unsigned                l1_wd_credits;
  int unsigned                rsp_credits;
  cycle_t                     cycle;
  int unsigned                error_count = 0;
  bit                         was_in_reset;

  remote_op_t                 remote_queue                [          $];
  int unsigned                remote_posted = 0;
  int unsigned                remote_applied = 0;

  // response beat staged at the clock edge and driven at the falling edge
  logic                       stage_valid;
  link_rsp_t                  stage_rsp;
  logic        [LinkBits-1:0] stage_data;
  logic                       stage_beyond;
  logic                       stage_unknown;
  link_tag_t                  stage_alt_tag;

  assign errors_o = error_count;

  // knob tasks
  task automatic set_fixed_latency(int cycles);
    latency_lo   = (cycles < 1) ? 1 : cycles;
    latency_hi   = latency_lo;
    in_order_rsp = 1'b1;
  endtask

  task automatic set_random_latency(int lo, int hi);
    latency_lo   = (lo < 1) ? 1 : lo;
    latency_hi   = (hi < int'(latency_lo)) ? latency_lo : hi;
    in_order_rsp = 1'b0;
  endtask

  task automatic set_credit_delay(int lo, int hi);
    credit_delay_lo = (lo < 0) ? 0 : lo;
    credit_delay_hi = (hi < int'(credit_delay_lo)) ? credit_delay_lo : hi;
  endtask

  // write-data credits on a delay of their own; a negative lo follows the request channel again
  task automatic set_wd_credit_delay(int lo, int hi);
    wd_delay_own = lo >= 0;
    wd_delay_lo  = (lo < 0) ? 0 : lo;
    wd_delay_hi  = (hi < int'(wd_delay_lo)) ? wd_delay_lo : hi;
  endtask

  task automatic set_rsp_gap_rate(int permille);
    rsp_gap_permille = permille;
  endtask

  task automatic set_read_error_rate(int permille);
    read_error_permille = permille;
  endtask

  task automatic set_ack_error_rate(int permille);
    ack_error_permille = permille;
  endtask

  // data and acknowledgement errors go only to the request kinds whose bit is set
  task automatic set_error_kinds(logic [7:0] kinds);
    error_kinds = kinds;
  endtask

  // Beats of a failed atomic's response that carry the error flag: -1 every beat, -2 one beat
  // drawn per response, otherwise that beat alone. The beats without the flag carry random data.
  task automatic set_atomic_error_beat(int beat);
    atomic_error_beat = (beat >= int'(LinkBeats)) ? int'(LinkBeats) - 1 : beat;
  endtask

  // Each atomic data response is cut off with this chance, by any of the cut modes, after the
  // L2 has performed the atomic.
  task automatic set_atomic_cut_rate(int permille);
    atomic_cut_permille = permille;
  endtask

  task automatic set_unknown_tag_rate(int permille);
    unknown_tag_permille = permille;
  endtask

  // Unknown-tag beats take the lowest write tag the model holds free, which is usually the tag
  // of the L1's next write-pool request, and are acknowledgements or data beats 0 at random.
  task automatic set_unknown_tag_lowest(bit lowest);
    unknown_tag_lowest = lowest;
  endtask

  // Requests of the kinds whose bit is set are answered, with this chance, in the cycle in which
  // they are on the request channel: a system message by its acknowledgement, a read or a
  // returning atomic by beat 0 of its data response. The model answers only a request that it can
  // perform at once, and only while the response channel has nothing else to send. The later beats
  // of a returning atomic wait until its operands have arrived and it has been performed.
  task automatic set_answer_on_request(logic [7:0] kinds, int permille);
    answer_kinds    = kinds;
    answer_permille = permille;
  endtask

  // Writes and reductions of the kinds whose bit is set are acknowledged with the error flag,
  // with this chance, in the cycle in which they are on the request channel, while the response
  // channel has nothing else to send. Such a write is never performed. It is reported failed with
  // its data once that has arrived, in its line's order, and gets no other response.
  task automatic set_refuse_on_request(logic [7:0] kinds, int permille);
    refuse_kinds    = kinds;
    refuse_permille = permille;
  endtask

  // The next LINK_WRITE of this line is performed latency cycles after its request and
  // acknowledged with the error flag, whatever the error rates. The L1 sees the acknowledgement
  // latency edges after the edge at which the request was on the channel, unless another
  // response holds the channel then.
  task automatic fail_next_write(line_addr_t line, int unsigned latency);
    fault_armed   = 1'b1;
    fault_line    = line;
    fault_latency = (latency < 1) ? 1 : latency;
  endtask

  task automatic clear_write_fault();
    fault_armed = 1'b0;
  endtask

  // System acquires and releases of the kinds whose bit is set are acknowledged with the error
  // flag, with this chance, at their usual latency. A message answered in its request cycle is
  // never failed.
  task automatic set_sys_ack_error(logic [7:0] kinds, int permille);
    sys_error_kinds    = kinds;
    sys_error_permille = permille;
  endtask

  // One data beat with this tag and beat index, driven at the falling edge delay edges from now.
  // It is not sent, and counts as missed, when the response channel is busy then or the request
  // on the request channel holds the tag.
  task automatic send_stray_at(int unsigned delay, link_tag_t tag, int unsigned beat);
    stray_armed = 1'b1;
    stray_at    = cycle + cycle_t'(delay);
    stray_tag   = tag;
    stray_index = beat;
  endtask

  function automatic bit stray_pending();
    return stray_armed;
  endfunction

  task automatic set_tag_limits(int reads, int writes);
    read_tags  = reads;
    write_tags = writes;
  endtask

  // The model believes it holds this many more response credits than the L1 granted. It spends
  // them on data beats only, because an acknowledgement beyond the credits counts as a failed
  // write at the L1 while the model has performed it.
  task automatic inject_overcredit(int unsigned extra = 1);
    phantom_credits += extra;
  endtask

  function automatic bit overcredit_pending();
    return phantom_credits != 0 || beyond_armed;
  endfunction

  // While the model is starved of credits: error responses go ahead of the others, and no
  // response is started while an unknown tag or a lone beat waits for a credit.
  task automatic set_starved_order(bit on);
    errors_first = on;
    upsets_first = on;
    hold_partner = 1'b0;
    partner_next = 1'b0;
    beyond_after = 0;
  endtask

  // The beat beyond the credits and an error or upset beat placed one after the other. Held,
  // the error response or upset waits until the beat beyond the credits has gone, which is then
  // a lone data beat of a tag nobody holds, sent between responses, and no other response starts
  // until the held one has followed. With a gap, the beat beyond the credits is armed that many
  // cycles after the first beat of the error response or the upset.
  task automatic set_partner_order(bit hold, int unsigned gap);
    hold_partner = hold;
    beyond_after = gap;
  endtask

  function automatic bit partner_held();
    return hold_partner && beyond_armed;
  endfunction

  // One beat beyond the credits with a tag that nobody holds, sent in the next cycle in which the
  // model holds no credit, also inside a response: data beat 0 (form 0), data beat 0 with the
  // error flag (1), an acknowledgement (2), an acknowledgement with the error flag (3) or data
  // beat 1 with the error flag (4). A negative form disarms it.
  task automatic send_lone_beyond(int form);
    lone_beyond_form = form;
  endtask

  function automatic bit lone_beyond_pending();
    return lone_beyond_form >= 0;
  endfunction

  // One data beat beyond the credits, sent in the first cycle from delay cycles on in which the
  // model holds no credit and has a beat of a data response without error to send. The L1 sees
  // it one cycle later, with beyond_driven set.
  task automatic send_beyond_at(int unsigned delay);
    beyond_armed = 1'b1;
    beyond_from  = cycle + cycle_t'(delay);
  endtask

  // every request answered, every beat credit back, no remote work left
  function automatic bit idle();
    return pending.num() == 0 && responses.size() == 0 && !current_active &&
        rsp_credits == RspCredits && remote_queue.size() == 0;
  endfunction

  function automatic int unsigned rsp_credits_held();
    return rsp_credits;
  endfunction

  // untouched lines read as a hash of the word address
  function automatic logic [31:0] initial_word(line_addr_t line, int unsigned word);
    /* verilator no_inline_task */
    logic [63:0] x;
    x = 64'({line, 5'(word)});
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x[31:0];
  endfunction

  function automatic line_data_t initial_line(line_addr_t line);
    /* verilator no_inline_task */
    line_data_t data;
    for (int unsigned k = 0; k < LineWords; k++) begin
      data[32*k+:32] = initial_word(line, k);
    end
    return data;
  endfunction

  function automatic line_data_t peek(line_addr_t line);
    if (memory.exists(line)) return memory[line];
    return initial_line(line);
  endfunction

  // Remote compute unit. Each task returns at the falling edge after its write was applied, so
  // that a caller driving signals at once does not race the rising edge.
  task automatic remote_write(line_addr_t line, byte_mask_t mask, line_data_t data);
    remote_op_t  op;
    int unsigned ticket;
    op = '{reduce: 1'b0, line: line, mask: mask, data: data, amo: '0, amo_wide: 1'b0};
    ticket = remote_posted;
    remote_posted++;
    remote_queue.push_back(op);
    while (remote_applied <= ticket) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  task automatic remote_reduce(line_addr_t line, byte_mask_t mask, amo_e amo, logic wide,
                               line_data_t operands);
    remote_op_t  op;
    int unsigned ticket;
    op = '{reduce: 1'b1, line: line, mask: mask, data: operands, amo: amo, amo_wide: wide};
    ticket = remote_posted;
    remote_posted++;
    remote_queue.push_back(op);
    while (remote_applied <= ticket) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  // random helpers
  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned permille);
    if (permille == 0) return 1'b0;
    return ($urandom % 1000) < permille;
  endfunction

  function automatic void violation(string what);
    error_count++;
    $error("tb_l2_model: %s (cycle %0d)", what, cycle);
  endfunction

  function automatic bit is_write_kind(logic [2:0] kind);
    return kind == LINK_WRITE || kind == LINK_REDUCE || kind == LINK_ATOMIC;
  endfunction

  function automatic bit is_line_kind(logic [2:0] kind);
    return kind == LINK_READ || is_write_kind(kind);
  endfunction

  // integer operations of reductions and atomics
  function automatic logic [63:0] amo_op(logic [3:0] amo, logic wide, logic [63:0] a,
                                         logic [63:0] b);
    /* verilator no_inline_task */
    logic [63:0] r;
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    if (!wide) begin
      a  = {32'b0, a[31:0]};
      b  = {32'b0, b[31:0]};
      sa = {{32{a[31]}}, a[31:0]};
      sb = {{32{b[31]}}, b[31:0]};
    end else begin
      sa = a;
      sb = b;
    end
    case (amo)
      AMO_ADD:  r = a + b;
      AMO_SMIN: r = (sa < sb) ? a : b;
      AMO_SMAX: r = (sa > sb) ? a : b;
      AMO_UMIN: r = (a < b) ? a : b;
      AMO_UMAX: r = (a > b) ? a : b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_XOR:  r = a ^ b;
      default:  r = a;
    endcase
    return r;
  endfunction

  // applies an operation to every whole enabled word (or word pair); partial ones are counted
  function automatic line_data_t amo_line(line_data_t old, byte_mask_t mask, line_data_t operands,
                                          logic [3:0] amo, logic wide, output byte_mask_t done,
                                          output int unsigned partial);
    /* verilator no_inline_task */
    line_data_t result;
    logic [63:0] r;
    result  = old;
    done    = '0;
    partial = 0;
    if (wide) begin
      for (int unsigned e = 0; e < LineBytes / 8; e++) begin
        if (mask[8*e+:8] == 8'h00) continue;
        if (mask[8*e+:8] != 8'hff) begin
          partial++;
          continue;
        end
        result[64*e+:64] = amo_op(amo, 1'b1, old[64*e+:64], operands[64*e+:64]);
        done[8*e+:8] = 8'hff;
      end
    end else begin
      for (int unsigned e = 0; e < LineWords; e++) begin
        if (mask[4*e+:4] == 4'h0) continue;
        if (mask[4*e+:4] != 4'hf) begin
          partial++;
          continue;
        end
        r = amo_op(amo, 1'b0, {32'b0, old[32*e+:32]}, {32'b0, operands[32*e+:32]});
        result[32*e+:32] = r[31:0];
        done[4*e+:4] = 4'hf;
      end
    end
    return result;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, byte_mask_t mask, line_data_t data);
    /* verilator no_inline_task */
    line_data_t result;
    result = old;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (mask[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  // reset of the link side; golden memory and remote work survive
  function automatic void reset_link();
    pending.delete();
    arrival_order.delete();
    awaiting_data.delete();
    line_next_seq.delete();
    line_done_seq.delete();
    tag_busy.delete();
    responses.delete();
    req_credit_due.delete();
    wd_credit_due.delete();
    current_active = 1'b0;
    current_beat   = 0;
    current_hold   = 1'b0;
    answered_valid = 1'b0;
    answered_error = 1'b0;
    stray_armed    = 1'b0;
    l1_req_credits = ReqCredits;
    l1_wd_credits  = WdCredits;
    rsp_credits    = RspCredits;
    stage_valid    = 1'b0;
    stage_unknown  = 1'b0;
    stage_beyond   = 1'b0;
    beyond_armed   = 1'b0;
    hold_partner   = 1'b0;
    partner_next   = 1'b0;
    beyond_after   = 0;
    lone_beyond_form = -1;
    fault_armed    = 1'b0;
  endfunction

  // request channel
  function automatic void take_request();
    pending_t    entry;
    logic [2:0]  kind;
    link_tag_t   tag;
    int unsigned latency;

    if (l1_req_credits == 0) violation("request sent without a request credit");
    else l1_req_credits--;
    req_credit_due.push_back(cycle + cycle_t'(pick(credit_delay_lo, credit_delay_hi)));
    requests_taken++;

    kind = link_req_i.kind;
    tag  = link_req_i.tag;
    if (kind > LINK_SYS_REL) begin
      violation($sformatf("unknown request kind %0d", kind));
      return;
    end
    if (kind == LINK_READ) begin
      if (tag[LinkTagW-1] || 32'(tag[LinkIdxW-1:0]) >= read_tags) begin
        violation($sformatf("READ tag 0x%0h out of range", tag));
      end
    end else if (!tag[LinkTagW-1] || 32'(tag[LinkIdxW-1:0]) >= write_tags) begin
      violation($sformatf("write-pool tag 0x%0h out of range for kind %0d", tag, kind));
    end
    if ((kind == LINK_REDUCE || kind == LINK_ATOMIC) && link_req_i.amo > AMO_XOR) begin
      violation($sformatf("unknown atomic opcode %0d", link_req_i.amo));
    end
    if (unknown_sent_at.exists(tag) && unknown_sent_at[tag] + 2 == cycle) unknown_tags_early++;
    if (tag_busy.exists(tag)) begin
      violation($sformatf("tag 0x%0h reused while outstanding", tag));
      tag_busy[tag]++;
    end else begin
      tag_busy[tag] = 1;
    end

    // A read answered in its request cycle was performed then, and a system message was also
    // acknowledged. Such a read does not show on rd_valid_o.
    latency = pick(latency_lo, latency_hi);
    entry = '0;
    if (answered_valid) begin
      answered_valid = 1'b0;
      if (tag != answered_tag) begin
        violation($sformatf("request with tag 0x%0h taken instead of the answered 0x%0h", tag,
                            answered_tag));
      end else if (kind == LINK_READ) begin
        reads_performed++;
        return;
      end else if (kind == LINK_SYS_ACQ || kind == LINK_SYS_REL) begin
        tag_busy.delete(tag);
        return;
      end else if (answered_error) begin
        tag_busy.delete(tag);
        entry.acked_error = 1'b1;
      end
      entry.answered = 1'b1;
      latency = 1;
    end
    if ((kind == LINK_SYS_ACQ || kind == LINK_SYS_REL) && sys_error_kinds[kind] &&
        chance(sys_error_permille)) begin
      entry.forced_error = 1'b1;
      if (kind == LINK_SYS_ACQ) sys_acq_errors_injected++;
      else sys_rel_errors_injected++;
    end
    if (fault_armed && kind == LINK_WRITE && link_req_i.line == fault_line && !entry.answered) begin
      fault_armed = 1'b0;
      entry.forced_error = 1'b1;
      latency = fault_latency;
    end
    entry.kind = kind;
    entry.tag = tag;
    entry.line = link_req_i.line;
    entry.amo = link_req_i.amo;
    entry.amo_wide = link_req_i.amo_wide;
    entry.arrival = cycle;
    entry.data_done = !is_write_kind(kind);
    if (is_line_kind(kind)) begin
      entry.perform_at = cycle + cycle_t'(latency) - 1;
      entry.min_rsp_at = entry.perform_at;
      if (!line_next_seq.exists(entry.line)) begin
        line_next_seq[entry.line] = 0;
        line_done_seq[entry.line] = 0;
      end
      entry.seq = line_next_seq[entry.line];
      line_next_seq[entry.line]++;
    end else begin
      // system messages are performed on arrival, so they precede every later request
      entry.perform_at = cycle;
      entry.min_rsp_at = cycle + cycle_t'(latency) - 1;
    end

    pending[next_id] = entry;
    arrival_order.push_back(next_id);
    if (is_write_kind(kind)) awaiting_data.push_back(next_id);
    next_id++;
  endfunction

  // write-data channel
  function automatic void take_beat();
    int unsigned id;
    pending_t    entry;
    int unsigned beat;

    if (l1_wd_credits == 0) violation("write-data beat sent without a credit");
    else l1_wd_credits--;
    wd_credit_due.push_back(cycle + cycle_t'(wd_delay_own ? pick(wd_delay_lo, wd_delay_hi) : pick(
                            credit_delay_lo, credit_delay_hi)));

    if (awaiting_data.size() == 0) begin
      violation("write data without a matching request");
      return;
    end
    id    = awaiting_data[0];
    entry = pending[id];
    beat  = entry.beats;
    entry.data[beat*LinkBits+:LinkBits] = link_wd_data_i;
    entry.mask[beat*LinkBytes+:LinkBytes] = link_wd_mask_i;
    entry.beats++;
    if (link_wd_last_i && beat != LinkBeats - 1) begin
      violation($sformatf("last flag on beat %0d of %0d (tag 0x%0h)", beat, LinkBeats, entry.tag));
      entry.data_done = 1'b1;
    end else if (!link_wd_last_i && beat == LinkBeats - 1) begin
      violation($sformatf(
                "beat %0d of %0d without the last flag (tag 0x%0h)", beat, LinkBeats, entry.tag));
      entry.data_done = 1'b1;
    end else if (beat == LinkBeats - 1) begin
      entry.data_done = 1'b1;
    end
    if (entry.data_done) void'(awaiting_data.pop_front());
    pending[id] = entry;
  endfunction

  function automatic void queue_response(link_tag_t tag, bit is_data, bit error, line_data_t data,
                                         cycle_t send_at, logic [LinkBeats-1:0] error_beats = '1);
    response_t response;
    response.tag         = tag;
    response.is_data     = is_data;
    response.error       = error;
    response.error_beats = error ? error_beats : '0;
    response.data        = data;
    response.send_at     = send_at;
    responses.push_back(response);
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int unsigned k = 0; k < LineWords; k++) data[32*k+:32] = $urandom();
    return data;
  endfunction

  // performs one request; returns the ports it used
  task automatic perform(pending_t entry, output bit used_read, output bit used_write);
    line_data_t  old;
    line_data_t  result;
    byte_mask_t  done;
    int unsigned partial;
    bit          error;
    cycle_t      send_at;

    used_read  = 1'b0;
    used_write = 1'b0;
    send_at    = (entry.min_rsp_at > cycle) ? entry.min_rsp_at : cycle;
    case (entry.kind)
      LINK_READ: begin
        error = error_kinds[entry.kind] && chance(read_error_permille);
        if (error) begin
          read_errors_injected++;
          queue_response(entry.tag, 1'b1, 1'b1, '0, send_at);
        end else begin
          old = peek(entry.line);
          rd_valid_o <= 1'b1;
          rd_line_o  <= entry.line;
          rd_data_o  <= old;
          used_read = 1'b1;
          reads_performed++;
          queue_response(entry.tag, 1'b1, 1'b0, old, send_at);
        end
      end
      LINK_WRITE, LINK_REDUCE: begin
        error = entry.acked_error || entry.forced_error ||
            (error_kinds[entry.kind] && chance(ack_error_permille));
        if (error) begin
          // the failed write is reported with its data so the checker can drop it
          if (!entry.acked_error) ack_errors_injected++;
          wr_valid_o  <= 1'b1;
          wr_line_o   <= entry.line;
          wr_mask_o   <= entry.mask;
          wr_data_o   <= entry.data;
          wr_remote_o <= 1'b0;
          wr_failed_o <= 1'b1;
          used_write = 1'b1;
        end else begin
          old = peek(entry.line);
          if (entry.kind == LINK_WRITE) begin
            result = merge_bytes(old, entry.mask, entry.data);
            done   = entry.mask;
          end else begin
            result =
                amo_line(old, entry.mask, entry.data, entry.amo, entry.amo_wide, done, partial);
            if (partial != 0) begin
              violation($sformatf(
                        "REDUCE tag 0x%0h with %0d partly enabled elements", entry.tag, partial));
            end
          end
          memory[entry.line] = result;
          wr_valid_o  <= 1'b1;
          wr_line_o   <= entry.line;
          wr_mask_o   <= done;
          wr_data_o   <= result;
          wr_remote_o <= 1'b0;
          used_write = 1'b1;
          writes_performed++;
        end
        if (!entry.acked_error) queue_response(entry.tag, 1'b0, error, '0, send_at);
      end
      LINK_ATOMIC: begin
        error = !entry.answered && error_kinds[entry.kind] && chance(read_error_permille);
        if (error) begin
          // not performed: reported with its operands, like a failed write
          read_errors_injected++;
          atomic_errors_injected++;
          wr_valid_o  <= 1'b1;
          wr_line_o   <= entry.line;
          wr_mask_o   <= entry.mask;
          wr_data_o   <= entry.data;
          wr_remote_o <= 1'b0;
          wr_failed_o <= 1'b1;
          used_write = 1'b1;
          if (atomic_error_beat == -1) begin
            queue_response(entry.tag, 1'b1, 1'b1, '0, send_at);
          end else begin
            int unsigned beat;
            beat = (atomic_error_beat == -2) ? pick(0, LinkBeats - 1) : atomic_error_beat;
            queue_response(entry.tag, 1'b1, 1'b1, random_data(), send_at,
                           LinkBeats'(1) << beat);
          end
        end else begin
          old    = peek(entry.line);
          result = amo_line(old, entry.mask, entry.data, entry.amo, entry.amo_wide, done, partial);
          if (partial != 0) begin
            violation($sformatf(
                      "ATOMIC tag 0x%0h with %0d partly enabled elements", entry.tag, partial));
          end
          memory[entry.line] = result;
          rd_valid_o  <= 1'b1;
          rd_line_o   <= entry.line;
          rd_data_o   <= old;
          wr_valid_o  <= 1'b1;
          wr_line_o   <= entry.line;
          wr_mask_o   <= done;
          wr_data_o   <= result;
          wr_remote_o <= 1'b0;
          used_read  = 1'b1;
          used_write = 1'b1;
          reads_performed++;
          writes_performed++;
          if (!entry.answered) begin
            queue_response(entry.tag, 1'b1, 1'b0, old, send_at);
          end else if (!current_active || !current_hold || current.tag != entry.tag) begin
            violation($sformatf("answered atomic tag 0x%0h lost its response", entry.tag));
          end else begin
            if (old != current.data) begin
              violation($sformatf("line %h changed between beat 0 and its atomic", entry.line));
            end
            current_hold = 1'b0;
          end
        end
      end
      default: begin
        queue_response(entry.tag, 1'b0, entry.forced_error, '0, send_at);
      end
    endcase
  endtask

  // performs in arrival order whatever is due, one read and one write port per cycle
  task automatic perform_due();
    bit          read_busy;
    bit          write_busy;
    bit          older_write;
    bit          used_read;
    bit          used_write;
    int unsigned keep        [$];
    int unsigned id;
    pending_t    entry;

    read_busy   = 1'b0;
    write_busy  = 1'b0;
    older_write = 1'b0;
    foreach (arrival_order[i]) begin
      bit blocked;
      id      = arrival_order[i];
      entry   = pending[id];
      blocked = cycle < entry.perform_at || !entry.data_done;
      if (is_line_kind(entry.kind) && line_done_seq[entry.line] != entry.seq) blocked = 1'b1;
      if (entry.kind == LINK_SYS_REL && older_write) blocked = 1'b1;
      if ((entry.kind == LINK_READ || entry.kind == LINK_ATOMIC) && read_busy) blocked = 1'b1;
      if (is_write_kind(entry.kind) && write_busy) blocked = 1'b1;
      if (blocked) begin
        if (is_write_kind(entry.kind)) older_write = 1'b1;
        keep.push_back(id);
        continue;
      end
      perform(entry, used_read, used_write);
      read_busy  = read_busy | used_read;
      write_busy = write_busy | used_write;
      if (is_write_kind(entry.kind)) write_busy = 1'b1;
      if (is_line_kind(entry.kind)) line_done_seq[entry.line]++;
      pending.delete(id);
    end
    arrival_order = keep;

    // remote work takes a cycle without a write of this L1
    if (!write_busy && remote_queue.size() != 0) begin
      remote_op_t  op;
      line_data_t  result;
      byte_mask_t  done;
      int unsigned partial;
      op = remote_queue.pop_front();
      if (op.reduce) begin
        result = amo_line(peek(op.line), op.mask, op.data, op.amo, op.amo_wide, done, partial);
        if (partial != 0) $error("tb_l2_model: remote_reduce with partly enabled elements");
      end else begin
        result = merge_bytes(peek(op.line), op.mask, op.data);
        done   = op.mask;
      end
      memory[op.line] = result;
      wr_valid_o  <= 1'b1;
      wr_line_o   <= op.line;
      wr_mask_o   <= done;
      wr_data_o   <= result;
      wr_remote_o <= 1'b1;
      remote_applied++;
      remote_writes_performed++;
    end
  endtask

  // two write-pool tags that neither side holds, the second a spare
  function automatic bit free_write_tags(output link_tag_t first, output link_tag_t second);
    link_tag_t   candidates[$];
    int unsigned k;
    for (int unsigned index = 0; index < write_tags; index++) begin
      link_tag_t tag;
      tag = write_tag(LinkIdxW'(index));
      if (!tag_busy.exists(tag)) candidates.push_back(tag);
    end
    if (candidates.size() < 2) return 1'b0;
    k     = unknown_tag_lowest ? 0 : $urandom % candidates.size();
    first = candidates[k];
    candidates.delete(k);
    second = candidates[$urandom%candidates.size()];
    return 1'b1;
  endfunction

  // Response beat upsets. A data response for a chosen line is cut after some of its beats by a
  // beat that does not continue it, or a lone data beat with a nonzero index is sent between
  // responses. The model then forgets the cut response, as the L1 has completed it.
  typedef enum int unsigned {
    CUT_OTHER_DATA,
    CUT_OTHER_ACK,
    CUT_UNKNOWN_TAG,
    CUT_SAME_TAG
  } cut_e;

  localparam int unsigned CutWaitLimit = 400;

  bit                         cut_armed = 1'b0;
  line_addr_t                 cut_line;
  cut_e                       cut_mode;
  int unsigned                cut_after;
  int unsigned                cut_waited;
  int unsigned                cuts_injected = 0;
  link_tag_t                  last_cut_tag;
  line_addr_t                 last_cut_line;
  bit                         rsp_paused = 1'b0;
  int unsigned                chain_left = 0;
  bit                         lone_armed = 1'b0;
  bit                         lone_known;
  line_addr_t                 lone_line;
  int unsigned                lone_beat;
  int unsigned                lone_beats_injected = 0;
  link_tag_t                  last_lone_tag;
  line_addr_t                 read_line_of                [ link_tag_t];
  line_addr_t                 atomic_line_of              [ link_tag_t];
  bit                         cut_atomic = 1'b0;
  int unsigned                cut_wait_limit = CutWaitLimit;

  always @(posedge clk_i) begin
    if (rst_ni && link_req_valid_i && link_req_i.kind == LINK_READ) begin
      read_line_of[link_req_i.tag] = link_req_i.line;
    end
    if (rst_ni && link_req_valid_i && link_req_i.kind == LINK_ATOMIC) begin
      atomic_line_of[link_req_i.tag] = link_req_i.line;
    end
  end

  // line of the read or returning atomic that a data response answers
  function automatic bit data_line(link_tag_t tag, bit atomic, output line_addr_t line);
    line = '0;
    if (tag[LinkTagW-1] != atomic) return 1'b0;
    if (atomic) begin
      if (!atomic_line_of.exists(tag)) return 1'b0;
      line = atomic_line_of[tag];
    end else begin
      if (!read_line_of.exists(tag)) return 1'b0;
      line = read_line_of[tag];
    end
    return 1'b1;
  endfunction

  // atomic selects the response of a returning atomic to the line instead of a read
  function automatic void arm_cut(line_addr_t line, int unsigned mode, int unsigned after_beats,
                                  bit atomic, int unsigned wait_limit);
    cut_armed      = 1'b1;
    cut_line       = line;
    cut_mode       = cut_e'(mode);
    cut_after      = (after_beats < 1) ? 1 : (after_beats > LinkBeats - 1) ? LinkBeats - 1 : after_beats;
    cut_waited     = 0;
    cut_atomic     = atomic;
    cut_wait_limit = wait_limit;
  endfunction

  task automatic cut_response(line_addr_t line, int unsigned mode, int unsigned after_beats,
                              bit atomic = 1'b0);
    arm_cut(line, mode, after_beats, atomic, CutWaitLimit);
  endtask

  // known selects the tag of the outstanding read of line, otherwise a tag nobody holds
  task automatic send_lone_beat(bit known, line_addr_t line, int unsigned beat);
    lone_armed = 1'b1;
    lone_known = known;
    lone_line  = line;
    lone_beat  = (beat < 1) ? 1 : (beat > MaxLinkBeats - 1) ? MaxLinkBeats - 1 : beat;
  endtask

  function automatic bit cut_pending();
    return cut_armed;
  endfunction

  // No beat is sent while paused, so that responses pile up for a chain of cuts.
  task automatic pause_responses(bit pause);
    rsp_paused = pause;
  endtask

  // The channel is paused after beat 0 of the next data response with the error flag, until
  // pause_responses(0).
  task automatic pause_after_error_beat();
    pause_after_error = 1'b1;
  endtask

  function automatic bit responses_paused();
    return rsp_paused;
  endfunction

  // Each of the next count read responses is cut after its first beat by beat 0 of another
  // ready read response, so the cuts follow each other in consecutive cycles.
  task automatic cut_chain(int unsigned count);
    chain_left = count;
  endtask

  function automatic bit chain_pending();
    return chain_left != 0;
  endfunction

  function automatic int unsigned ready_read_responses();
    int unsigned count = 0;
    foreach (responses[i]) begin
      if (responses[i].send_at <= cycle && !responses[i].tag[LinkTagW-1] && !responses[i].error)
        count++;
    end
    return count;
  endfunction

  function automatic bit lone_pending();
    return lone_armed;
  endfunction

  // a read of line that the model has taken and not fully answered
  function automatic bit outstanding_read(line_addr_t line, output link_tag_t tag);
    foreach (tag_busy[t]) begin
      if (t[LinkTagW-1] || !read_line_of.exists(t) || read_line_of[t] != line) continue;
      if (current_active && current.tag == t) continue;
      tag = t;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void stage_fault_beat(link_tag_t tag, int unsigned beat, bit unknown,
                                           link_tag_t alt_tag);
    stage_valid   = 1'b1;
    stage_unknown = unknown;
    stage_alt_tag = alt_tag;
    stage_rsp     = '{tag: tag, kind: LINK_RSP_DATA, error: 1'b0, beat: LinkBeatW'(beat)};
    for (int unsigned k = 0; k < LinkBits / 32; k++) stage_data[32*k+:32] = $urandom();
    rsp_credits--;
    beats_sent++;
  endfunction

  function automatic void forget_current(line_addr_t line);
    if (current.tag[LinkTagW-1] && !current.error) atomic_cuts_injected++;
    current_active = 1'b0;
    if (tag_busy.exists(current.tag)) begin
      if (tag_busy[current.tag] > 1) tag_busy[current.tag]--;
      else tag_busy.delete(current.tag);
    end
    cut_armed     = 1'b0;
    last_cut_tag  = current.tag;
    last_cut_line = line;
    cuts_injected++;
  endfunction

  // switches from the current response to a ready one, whose beat 0 then cuts it off
  function automatic void switch_to(int pick, line_addr_t line);
    forget_current(line);
    current = responses[pick];
    responses.delete(pick);
    current_active = 1'b1;
    current_beat   = 0;
  endfunction

  // Returns 1 when it has used this cycle of the response channel. A switch to another ready
  // response returns 0, so that the normal path sends that response's first beat.
  function automatic bit beat_fault_step();
    link_tag_t   tag;
    link_tag_t   spare;
    int          pick;
    int unsigned wrong;
    line_addr_t  line;

    if (lone_armed && !current_active && rsp_credits > 0 && !partner_held()) begin
      if (lone_known) begin
        if (!outstanding_read(lone_line, tag)) return 1'b0;
        stage_fault_beat(tag, lone_beat, 1'b0, tag);
      end else begin
        if (!free_write_tags(tag, spare)) return 1'b0;
        stage_fault_beat(tag, lone_beat, 1'b1, spare);
      end
      lone_armed    = 1'b0;
      last_lone_tag = tag;
      lone_beats_injected++;
      return 1'b1;
    end

    if (chain_left != 0 && current_active && current.is_data && current_beat == 1 &&
        !current.tag[LinkTagW-1] && read_line_of.exists(current.tag) && rsp_credits > 0) begin
      pick = -1;
      foreach (responses[i]) begin
        if (responses[i].send_at <= cycle && !responses[i].tag[LinkTagW-1] &&
            !responses[i].error) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0) begin
        chain_left--;
        switch_to(pick, read_line_of[current.tag]);
        return 1'b0;
      end
    end

    if (!cut_armed || !current_active || !current.is_data || current_beat != cut_after) return 1'b0;
    if (!data_line(current.tag, cut_atomic, line) || line != cut_line) return 1'b0;
    if (rsp_credits == 0) return 1'b1;

    case (cut_mode)
      CUT_OTHER_DATA, CUT_OTHER_ACK: begin
        pick = -1;
        foreach (responses[i]) begin
          if (responses[i].send_at <= cycle && !responses[i].error &&
              responses[i].is_data == (cut_mode == CUT_OTHER_DATA)) begin
            pick = i;
            break;
          end
        end
        if (pick < 0 && cut_waited < cut_wait_limit) begin
          cut_waited++;
          return 1'b1;
        end
        if (pick >= 0) begin
          switch_to(pick, cut_line);
          return 1'b0;
        end
        // nothing to switch to in time: cut with an unknown tag instead
        if (!free_write_tags(tag, spare)) return 1'b1;
        stage_fault_beat(tag, 0, 1'b1, spare);
      end
      CUT_UNKNOWN_TAG: begin
        if (!free_write_tags(tag, spare)) return 1'b1;
        stage_fault_beat(tag, 0, 1'b1, spare);
      end
      default: begin
        do wrong = 1 + $urandom % (MaxLinkBeats - 1); while (wrong == current_beat);
        stage_fault_beat(current.tag, wrong, 1'b0, current.tag);
      end
    endcase
    forget_current(cut_line);
    return 1'b1;
  endfunction

  // response channel, one beat per cycle
  function automatic void send_beat();
    int unsigned ready  [$];
    link_tag_t   first;
    link_tag_t   second;
    int unsigned choice;
    bit          beyond;
    bit          timed;

    stage_valid   = 1'b0;
    stage_unknown = 1'b0;
    stage_beyond  = 1'b0;
    if (rsp_paused) return;
    if (current_active && current_hold) return;
    if (lone_beyond_form >= 0 && rsp_credits == 0 && free_write_tags(first, second)) begin
      stage_valid   = 1'b1;
      stage_unknown = 1'b1;
      stage_beyond  = 1'b1;
      stage_rsp     = '{
          tag: first,
          kind: lone_beyond_form inside {2, 3} ? LINK_RSP_ACK : LINK_RSP_DATA,
          error: lone_beyond_form != 0 && lone_beyond_form != 2,
          beat: LinkBeatW'(lone_beyond_form == 4)
      };
      stage_data    = '0;
      stage_alt_tag = second;
      lone_beyond_form = -1;
      last_beyond_tag = first;
      overcredits_injected++;
      beats_sent++;
      return;
    end
    if (beat_fault_step()) return;

    if (!current_active) begin
      if (partner_held() && cycle >= beyond_from && rsp_credits == 0 &&
          free_write_tags(first, second)) begin
        stage_valid     = 1'b1;
        stage_unknown   = 1'b1;
        stage_beyond    = 1'b1;
        stage_rsp       = '{tag: first, kind: LINK_RSP_DATA, error: 1'b0, beat: LinkBeatW'(1)};
        stage_data      = '0;
        stage_alt_tag   = second;
        beyond_armed    = 1'b0;
        partner_next    = 1'b1;
        last_beyond_tag = first;
        overcredits_injected++;
        beats_sent++;
        return;
      end
      if (rsp_credits > 0 && !partner_held() && chance(unknown_tag_permille) &&
          free_write_tags(first, second)) begin
        stage_valid   = 1'b1;
        stage_unknown = 1'b1;
        stage_rsp     = '{tag: first, kind: LINK_RSP_ACK, error: 1'b0, beat: '0};
        stage_data    = '0;
        stage_alt_tag = second;
        if (unknown_tag_lowest && $urandom % 2 == 0) stage_rsp.kind = LINK_RSP_DATA;
        rsp_credits--;
        unknown_tags_injected++;
        beats_sent++;
        return;
      end
      foreach (responses[i]) begin
        if (responses[i].send_at <= cycle) ready.push_back(i);
      end
      if (ready.size() == 0) return;
      if (upsets_first && !partner_held() && (lone_armed || unknown_tag_permille != 0)) return;
      choice = in_order_rsp ? ready[0] : ready[$urandom%ready.size()];
      if (errors_first) begin
        int preferred = -1;
        foreach (ready[i]) begin
          if (responses[ready[i]].error != partner_held()) begin
            preferred = ready[i];
            break;
          end
        end
        if (preferred >= 0) choice = preferred;
        else if (partner_held() || partner_next) return;
      end
      current = responses[choice];
      responses.delete(choice);
      current_active = 1'b1;
      current_beat   = 0;
      if (!cut_armed && current.is_data && current.tag[LinkTagW-1] &&
          atomic_line_of.exists(current.tag) && chance(atomic_cut_permille)) begin
        arm_cut(atomic_line_of[current.tag], pick(CUT_OTHER_DATA, CUT_SAME_TAG),
                pick(1, LinkBeats - 1), 1'b1, 16);
      end
    end

    if (chance(rsp_gap_permille)) return;
    beyond = rsp_credits == 0;
    timed  = beyond_armed && !hold_partner && cycle >= beyond_from && !current.error;
    if (beyond && !((phantom_credits != 0 || timed) && current.is_data)) return;

    stage_valid = 1'b1;
    stage_rsp = '{
        tag: current.tag,
        kind: current.is_data ? LINK_RSP_DATA : LINK_RSP_ACK,
        error: current.error && current.error_beats[current_beat],
        beat: LinkBeatW'(current_beat)
    };
    stage_data = current.is_data ? current.data[current_beat*LinkBits+:LinkBits] : '0;
    beats_sent++;
    if (beyond) begin
      if (timed) beyond_armed = 1'b0;
      else phantom_credits--;
      overcredits_injected++;
      last_beyond_tag = current.tag;
      stage_beyond    = 1'b1;
    end else begin
      rsp_credits--;
    end

    current_beat++;
    if (pause_after_error && current.is_data && current.error && current_beat == 1) begin
      pause_after_error = 1'b0;
      rsp_paused = 1'b1;
    end
    if (!current.is_data || current_beat == LinkBeats) begin
      current_active = 1'b0;
      if (tag_busy.exists(current.tag)) begin
        if (tag_busy[current.tag] > 1) tag_busy[current.tag]--;
        else tag_busy.delete(current.tag);
      end
    end
  endfunction

  // credit returns, one per channel per cycle
  task automatic return_credits();
    link_req_credit_o <= 1'b0;
    link_wd_credit_o  <= 1'b0;
    if (req_credit_due.size() != 0 && req_credit_due[0] <= cycle) begin
      void'(req_credit_due.pop_front());
      link_req_credit_o <= 1'b1;
      l1_req_credits++;
    end
    if (wd_credit_due.size() != 0 && wd_credit_due[0] <= cycle) begin
      void'(wd_credit_due.pop_front());
      link_wd_credit_o <= 1'b1;
      l1_wd_credits++;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_link();
      link_req_credit_o <= 1'b0;
      link_wd_credit_o  <= 1'b0;
      wr_valid_o        <= 1'b0;
      wr_remote_o       <= 1'b0;
      wr_failed_o       <= 1'b0;
      rd_valid_o        <= 1'b0;
    end else begin
      cycle++;
      wr_valid_o  <= 1'b0;
      wr_remote_o <= 1'b0;
      wr_failed_o <= 1'b0;
      rd_valid_o  <= 1'b0;

      if (link_rsp_credit_i) begin
        if (rsp_credits >= RspCredits) violation("response credit returned beyond the beats sent");
        else rsp_credits++;
      end
      if (link_req_valid_i) take_request();
      if (link_wd_valid_i) take_beat();
      perform_due();
      send_beat();
      if (stage_valid && !stage_beyond && (stage_unknown || stage_rsp.error)) begin
        partner_next = 1'b0;
        if (beyond_after != 0) begin
          beyond_armed = 1'b1;
          beyond_from  = cycle + cycle_t'(beyond_after);
          beyond_after = 0;
        end
      end
      return_credits();
    end
  end

  // No transfer may be offered during reset. The first edge of a reset is skipped because the
  // design's own reset is applied at that same edge.
  always @(posedge clk_i) begin
    if (!rst_ni && was_in_reset && (link_req_valid_i || link_wd_valid_i)) begin
      violation("link transfer offered during reset");
    end
    was_in_reset <= !rst_ni;
  end

  function automatic bit channel_free();
    return !stage_valid && !current_active && !rsp_paused && rsp_credits > 0;
  endfunction

  function automatic bit line_idle(line_addr_t line);
    return !line_next_seq.exists(line) || line_next_seq[line] == line_done_seq[line];
  endfunction

  function automatic bit writes_idle();
    foreach (pending[id]) begin
      if (is_write_kind(pending[id].kind)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // stray beats and answers in the request cycle, staged at the falling edge
  function automatic void stage_at_fall();
    logic [2:0] kind;
    line_data_t data;

    if (stray_armed && cycle >= stray_at) begin
      stray_armed = 1'b0;
      if (cycle != stray_at || !channel_free() ||
          (link_req_valid_i && link_req_i.tag == stray_tag)) begin
        strays_missed++;
        return;
      end
      stage_valid  = 1'b1;
      stage_beyond = 1'b0;
      stage_rsp    = '{
          tag: stray_tag,
          kind: LINK_RSP_DATA,
          error: 1'b0,
          beat: LinkBeatW'(stray_index)
      };
      for (int unsigned k = 0; k < LinkBits / 32; k++) stage_data[32*k+:32] = $urandom();
      rsp_credits--;
      beats_sent++;
      strays_sent++;
      return;
    end

    if (link_req_valid_i && refuse_kinds[link_req_i.kind] && channel_free() &&
        (link_req_i.kind == LINK_WRITE || link_req_i.kind == LINK_REDUCE) &&
        !tag_busy.exists(link_req_i.tag) && chance(refuse_permille)) begin
      answered_valid = 1'b1;
      answered_error = 1'b1;
      answered_tag   = link_req_i.tag;
      stage_valid    = 1'b1;
      stage_beyond   = 1'b0;
      stage_rsp      = '{tag: link_req_i.tag, kind: LINK_RSP_ACK, error: 1'b1, beat: '0};
      stage_data     = '0;
      rsp_credits--;
      beats_sent++;
      refusals_injected++;
      return;
    end

    if (!link_req_valid_i || !answer_kinds[link_req_i.kind] || !channel_free()) return;
    if (tag_busy.exists(link_req_i.tag)) return;
    kind = link_req_i.kind;
    case (kind)
      LINK_READ, LINK_ATOMIC: if (!line_idle(link_req_i.line)) return;
      LINK_SYS_REL: if (!writes_idle()) return;
      LINK_SYS_ACQ: ;
      default: return;
    endcase
    if (!chance(answer_permille)) return;

    answered_valid = 1'b1;
    answered_error = 1'b0;
    answered_tag   = link_req_i.tag;
    stage_valid    = 1'b1;
    stage_beyond   = 1'b0;
    rsp_credits--;
    beats_sent++;
    if (kind == LINK_SYS_ACQ || kind == LINK_SYS_REL) begin
      stage_rsp  = '{tag: link_req_i.tag, kind: LINK_RSP_ACK, error: 1'b0, beat: '0};
      stage_data = '0;
      return;
    end
    data            = peek(link_req_i.line);
    stage_rsp       = '{tag: link_req_i.tag, kind: LINK_RSP_DATA, error: 1'b0, beat: '0};
    stage_data      = data[LinkBits-1:0];
    current         = '0;
    current.tag     = link_req_i.tag;
    current.is_data = 1'b1;
    current.data    = data;
    current_active  = 1'b1;
    current_beat    = 1;
    current_hold    = kind == LINK_ATOMIC;
  endfunction

  // The beat is driven at the falling edge so that a request the L1 put on the link at this
  // rising edge is visible: an injected unknown tag must not match the tag that request holds.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rsp_valid_o <= 1'b0;
      link_rsp_o       <= '0;
      link_rsp_data_o  <= '0;
      beyond_driven    <= 1'b0;
      unknown_driven   <= 1'b0;
    end else begin
      stage_at_fall();
      beyond_driven    <= stage_valid && stage_beyond;
      unknown_driven   <= stage_valid && stage_unknown;
      link_rsp_valid_o <= stage_valid;
      link_rsp_o       <= stage_rsp;
      link_rsp_data_o  <= stage_data;
      if (stage_valid && stage_unknown && link_req_valid_i && link_req_i.tag == stage_rsp.tag) begin
        link_rsp_o.tag <= stage_alt_tag;
        unknown_sent_at[stage_alt_tag] = cycle;
      end else if (stage_valid && stage_unknown) begin
        unknown_sent_at[stage_rsp.tag] = cycle;
      end
    end
  end

  initial begin
    cycle   = 0;
    next_id = 0;
    reset_link();
  end

endmodule
