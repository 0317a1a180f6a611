module tb_al1_rsp_buf_case
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs      = 64,
    parameter int unsigned WriteTags  = 64,
    parameter int unsigned LinkBytes  = 64,
    parameter int unsigned RspLines   = 6,
    parameter int unsigned Cycles     = 20000,
    parameter int unsigned SeedOffset = 0
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned LinkBits = LinkBytes * 8;
  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned Credits = RspLines * LinkBeats;
  localparam int unsigned Tags = 2 ** LinkTagW;
  localparam int unsigned WriteBase = 2 ** LinkIdxW;
  localparam int unsigned Causes = 1 << $bits(err_cause_e);
  localparam int unsigned PhaseCycles = 500;
  localparam rsp_idx_t NoLine = rsp_idx_t'(RspLines);

  // limits in cycles
  localparam longint AckLimit = 8;
  localparam longint ReleaseLimit = 16;
  localparam longint OfferLimit = 16;
  localparam int unsigned LostIdleLimit = 5;
  localparam int unsigned CreditLimit = 8;
  localparam longint ReuseGap = 4;
  localparam longint WatchdogLimit = 2000;
  localparam int unsigned WaitLimit = 5000;

  typedef enum int unsigned {
    TAG_FREE,
    TAG_OUT,
    TAG_UNKNOWN
  } tag_state_e;

  // cut: beats sent before the L2 abandons the response (0 sends all of them)
  // first: beat index the response starts at
  // replay: a second response for a tag whose first one was cut off
  typedef struct {
    link_tag_t   tag;
    bit          ack;
    bit          atomic;
    bit          error;
    bit          known;
    bit          replay;
    int unsigned cut;
    int unsigned first;
    line_data_t  data;
    longint      ready;
  } response_t;

  // a line in the buffer as the model sees it
  typedef struct {
    link_tag_t   tag;
    bit          error;
    bit          data_error;
    bit          space;
    int unsigned held;
    line_data_t  data;
    rsp_idx_t    index;
    longint      done;
    bit          cut;
  } line_t;

  typedef struct {
    link_tag_t tag;
    bit        error;
    longint    at;
  } ack_t;

  // dut ports
  logic                       rst_n;
  logic       [    Mshrs-1:0] read_out;
  logic       [WriteTags-1:0] write_wait;
  logic       [WriteTags-1:0] write_data;
  logic                       req_valid;
  link_tag_t                  req_tag;
  logic                       rsp_done;
  link_tag_t                  rsp_done_tag;
  logic                       rsp_abort;
  link_tag_t                  rsp_abort_tag;
  logic                       ack_valid;
  link_tag_t                  ack_tag;
  logic                       ack_error;
  logic                       fill_valid;
  logic                       fill_ready;
  fill_t                      fill;
  rsp_idx_t                   d_rsp_line;
  line_data_t                 d_rsp_data;
  logic                       d_rsp_free;
  logic                       rsp_valid;
  link_rsp_t                  rsp;
  logic       [ LinkBits-1:0] rsp_data;
  logic                       rsp_credit;
  link_err_t                  abort_err;
  link_err_t                  beat_err;

  al1_rsp_buf #(
      .Mshrs    (Mshrs),
      .WriteTags(WriteTags),
      .LinkBytes(LinkBytes),
      .RspLines (RspLines)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .read_out_i       (read_out),
      .write_wait_i     (write_wait),
      .write_data_i     (write_data),
      .req_valid_i      (req_valid),
      .req_tag_i        (req_tag),
      .rsp_done_o       (rsp_done),
      .rsp_done_tag_o   (rsp_done_tag),
      .rsp_abort_o      (rsp_abort),
      .rsp_abort_tag_o  (rsp_abort_tag),
      .ack_valid_o      (ack_valid),
      .ack_tag_o        (ack_tag),
      .ack_error_o      (ack_error),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill),
      .d_rsp_line_i     (d_rsp_line),
      .d_rsp_data_o     (d_rsp_data),
      .d_rsp_free_i     (d_rsp_free),
      .link_rsp_valid_i (rsp_valid),
      .link_rsp_i       (rsp),
      .link_rsp_data_i  (rsp_data),
      .link_rsp_credit_o(rsp_credit),
      .abort_err_o      (abort_err),
      .beat_err_o       (beat_err)
  );

  longint      now;
  bit          failed;
  bit          in_reset;
  longint      last_progress;

  // L2 side
  int unsigned l2_credits;
  response_t   pending           [        $];
  bit          sending;
  response_t   current;
  int unsigned next_beat;
  int unsigned force_over;
  bit          over_inside_only;
  bit          l2_in_order;
  bit          l2_pause;
  int unsigned gap_permille;
  bit          beat_sent;
  bit          beat_over;

  // request side
  tag_state_e  tag_state         [     Tags];
  bit          tag_complete      [     Tags];
  bit          tag_released      [     Tags];
  bit          tag_filled        [     Tags];
  bit          tag_acked         [     Tags];
  longint      tag_done_at       [     Tags];
  longint      tag_filled_at     [     Tags];
  longint      tag_acked_at      [     Tags];
  longint      tag_free_at       [     Tags];
  bit          tag_atomic        [     Tags];
  bit          read_out_q        [    Mshrs];
  bit          write_busy_q      [WriteTags];
  bit          write_data_q      [WriteTags];

  // buffer model
  line_t       assembling;
  bit          asm_active;
  int unsigned asm_next;
  link_tag_t   cut_tags          [        $];
  link_tag_t   abort_tags        [        $];
  bit          stray_located     [        $];
  int unsigned lines_in_use;
  line_t       completed         [        $];
  line_t       lost              [        $];
  line_t       accepted          [        $];
  ack_t        acks              [        $];
  bit          offer_pending;
  int unsigned lost_idle;
  fill_t       offer_last;

  // stage A and data banks
  bit          hold_fills;
  int          fill_budget;
  bit          hold_banks;
  int unsigned fill_permille;
  int unsigned bank_delay_max;
  bit          bank_active;
  int unsigned bank_wait;
  bit          bank_preread;
  bit          bank_read;
  bit          bank_free;

  // credits owed by the buffer
  int unsigned credits_due;
  int unsigned credit_idle;

  int unsigned err_min           [   Causes];
  int unsigned err_max           [   Causes];
  int unsigned err_seen          [   Causes];

  // random traffic
  bit          issuing;
  int unsigned read_permille;
  int unsigned write_permille;
  int unsigned unknown_permille;
  int unsigned error_permille;
  int unsigned atomic_permille;
  int unsigned cut_permille;
  int unsigned latency_max;

  // coverage counters
  int unsigned count_beats;
  int unsigned count_fills;
  int unsigned count_acks;
  int unsigned count_unknown;
  int unsigned count_error_lines;
  int unsigned count_blocked;
  int unsigned count_cuts;
  int unsigned count_no_line;
  int unsigned count_shed;
  int unsigned count_double_cuts;
  int unsigned count_strays;
  int unsigned count_deferred;

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int unsigned w = 0; w < LineWords; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function automatic void fail(string what);
    errors_o++;
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED");
    end
    $error("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: %s", LinkBytes, now, what);
  endfunction

  function automatic bit is_write(int unsigned tag);
    return tag >= WriteBase;
  endfunction

  function automatic void expect_error(err_cause_e cause, int unsigned least, int unsigned most);
    err_min[cause] += least;
    err_max[cause] += most;
  endfunction

  // tag pools
  function automatic int find_free(bit write);
    int unsigned count;
    int unsigned base;
    int unsigned start;
    count = write ? WriteTags : Mshrs;
    base  = write ? WriteBase : 0;
    start = $urandom_range(count - 1);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned tag;
      tag = base + (start + k) % count;
      if (tag_state[tag] == TAG_FREE && tag_free_at[tag] <= now) return int'(tag);
    end
    return -1;
  endfunction

  function automatic void free_tag(int unsigned tag);
    tag_state[tag]    = TAG_FREE;
    tag_complete[tag] = 1'b0;
    tag_released[tag] = 1'b0;
    tag_filled[tag]   = 1'b0;
    tag_acked[tag]    = 1'b0;
    tag_free_at[tag]  = now + ReuseGap;
  endfunction

  function automatic response_t issue_response(bit write, bit atomic, int unsigned latency,
                                               output bit found_one);
    int        found;
    response_t response;
    response = '{default: 0};
    found_one = 1'b0;
    found = find_free(write);
    if (found < 0) return response;
    found_one = 1'b1;
    tag_state[found] = TAG_OUT;
    tag_atomic[found] = write && atomic;
    if (write) begin
      write_busy_q[found-WriteBase] = 1'b1;
      write_data_q[found-WriteBase] = atomic;
    end else begin
      read_out_q[found] = 1'b1;
    end
    response.tag    = link_tag_t'(found);
    response.ack    = write && !atomic;
    response.atomic = write && atomic;
    response.error  = chance(error_permille);
    response.known  = 1'b1;
    response.data   = random_line();
    response.ready  = now + 2 + longint'(latency);
    return response;
  endfunction

  function automatic bit issue(bit write, int unsigned latency);
    response_t response;
    bit        found;
    response = issue_response(write, write && chance(atomic_permille), latency, found);
    if (!found) return 1'b0;
    if (!response.ack && chance(cut_permille)) response.cut = $urandom_range(LinkBeats - 1, 1);
    pending.push_back(response);
    return 1'b1;
  endfunction

  function automatic bit inject_unknown(bit write, int unsigned latency);
    int        found;
    response_t response;
    found = find_free(write);
    if (found < 0) return 1'b0;
    tag_state[found] = TAG_UNKNOWN;
    response         = '{default: 0};
    response.tag     = link_tag_t'(found);
    response.ack     = write;
    response.error   = 1'b0;
    response.known   = 1'b0;
    response.data    = random_line();
    response.ready   = now + 1 + longint'(latency);
    pending.push_back(response);
    return 1'b1;
  endfunction

  function automatic void pick_response();
    int chosen;
    int ready  [$];
    chosen = -1;
    if (l2_in_order) begin
      if (pending.size() != 0 && pending[0].ready <= now) chosen = 0;
    end else begin
      foreach (pending[i]) if (pending[i].ready <= now) ready.push_back(i);
      if (ready.size() != 0) chosen = ready[$urandom_range(ready.size()-1)];
    end
    if (chosen >= 0) begin
      current = pending[chosen];
      pending.delete(chosen);
      sending   = 1'b1;
      next_beat = current.first;
    end
  endfunction

  // A beat beyond the credits is sent only where the buffer takes it into a response or as an
  // acknowledgement, never as an unknown, stray or cutting beat. The random traffic sends it only
  // inside a response, because it reaches the starts far more often.
  function automatic bit over_allowed();
    if (!current.known || current.cut != 0 || current.replay || current.first != 0) return 1'b0;
    if (over_inside_only && (current.ack || next_beat == 0)) return 1'b0;
    if (current.ack || next_beat == 0) return !asm_active;
    return asm_active && assembling.tag == current.tag && next_beat == asm_next;
  endfunction

  // inputs for one cycle, driven after the falling edge
  function automatic void drive();
    // a newly issued tag has its request on the request channel in its first cycle
    req_valid = 1'b0;
    req_tag   = link_tag_t'($urandom());
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (!req_valid && read_out_q[i] && !read_out[i]) begin
        req_valid = 1'b1;
        req_tag   = read_tag(LinkIdxW'(i));
      end
    end
    for (int unsigned i = 0; i < WriteTags; i++) begin
      if (!req_valid && write_busy_q[i] && !write_wait[i]) begin
        req_valid = 1'b1;
        req_tag   = write_tag(LinkIdxW'(i));
      end
    end

    for (int unsigned i = 0; i < Mshrs; i++) read_out[i] = read_out_q[i];
    for (int unsigned i = 0; i < WriteTags; i++) begin
      write_wait[i] = write_busy_q[i];
      write_data[i] = write_data_q[i];
    end
    rst_n = !in_reset;

    // response channel, with noise while idle
    beat_sent = 1'b0;
    beat_over = 1'b0;
    rsp_valid = 1'b0;
    rsp = link_rsp_t'($urandom());
    for (int unsigned w = 0; w < LinkBits / 32; w++) rsp_data[32*w+:32] = $urandom();
    if (!in_reset) begin
      if (!sending && !l2_pause) pick_response();
      if (sending && !chance(
              gap_permille
          ) && (l2_credits > 0 || (force_over > 0 && over_allowed()))) begin
        beat_over = l2_credits == 0;
        if (beat_over) force_over--;
        else l2_credits--;
        beat_sent = 1'b1;
        rsp_valid = 1'b1;
        rsp.tag   = current.tag;
        rsp.kind  = current.ack ? LINK_RSP_ACK : LINK_RSP_DATA;
        rsp.error = current.error;
        rsp.beat  = LinkBeatW'(next_beat);
        rsp_data  = current.data[next_beat*LinkBits+:LinkBits];
      end
      if (sending && l2_credits == 0 && force_over == 0) count_blocked++;
    end

    // stage A
    fill_ready = !in_reset && !hold_fills && fill_budget != 0 && chance(fill_permille);

    // data banks: an optional read cycle, then the read that frees the line
    bank_read  = 1'b0;
    bank_free  = 1'b0;
    d_rsp_free = 1'b0;
    d_rsp_line = rsp_idx_t'($urandom_range(RspLines - 1));
    if (!in_reset && !hold_banks) begin
      if (!bank_active && accepted.size() != 0) begin
        bank_active  = 1'b1;
        bank_wait    = $urandom_range(bank_delay_max);
        bank_preread = chance(300);
      end
      if (bank_active) begin
        if (bank_wait > 0) begin
          bank_wait--;
        end else begin
          d_rsp_line = accepted[0].index;
          bank_read  = 1'b1;
          if (bank_preread) begin
            bank_preread = 1'b0;
          end else begin
            d_rsp_free = 1'b1;
            bank_free  = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void complete_tag(int unsigned tag);
    tag_complete[tag] = 1'b1;
    tag_done_at[tag]  = now;
  endfunction

  // A response that holds no line completes with the error flag and may be offered out of order.
  function automatic void lose(line_t line);
    line.error = 1'b1;
    line.done  = now;
    lost.push_back(line);
  endfunction

  // The line being assembled is cut off by a beat within the credits that does not continue it.
  // Its line is freed and its credits are owed at once.
  function automatic void cut_off();
    if (assembling.space) begin
      assembling.space = 1'b0;
      lines_in_use--;
      credits_due += assembling.held;
      assembling.held = 0;
    end
    assembling.cut = 1'b1;
    if (lost.size() != 0) count_double_cuts++;
    lose(assembling);
    complete_tag(int'(assembling.tag));
    if (tag_atomic[assembling.tag]) acks.push_back('{tag: assembling.tag, error: 1'b1, at: now});
    cut_tags.push_back(assembling.tag);
    abort_tags.push_back(assembling.tag);
    expect_error(ERR_LINK_BEAT, 1, 1);
    asm_active = 1'b0;
    count_cuts++;
    count_error_lines++;
  endfunction

  function automatic void accept_beat();
    int unsigned tag;
    bit          continues;
    bit          last;
    tag = int'(current.tag);
    count_beats++;
    if (!current.known && beat_over) fail("testbench sent an unknown tag beyond the credits");

    continues = asm_active && !current.ack && current.tag == assembling.tag && next_beat == asm_next;
    if (asm_active && !continues) begin
      if (beat_over) fail("testbench sent a beat beyond the credits into another response");
      cut_off();
    end

    if (current.ack) begin
      sending = 1'b0;
      if (!current.known) begin
        credits_due++;
        expect_error(ERR_LINK_TAG, 1, 1);
        count_unknown++;
        free_tag(tag);
      end else if (beat_over) begin
        // taken as an acknowledgement with the error flag, and no credit
        acks.push_back('{tag: current.tag, error: 1'b1, at: now});
        expect_error(ERR_LINK_CREDIT, 1, 1);
        expect_error(ERR_LINK_ACK, 0, 1);
        complete_tag(tag);
      end else begin
        credits_due++;
        acks.push_back('{tag: current.tag, error: current.error, at: now});
        if (current.error) expect_error(ERR_LINK_ACK, 1, 1);
        complete_tag(tag);
      end
      return;
    end

    if (!continues && next_beat != 0) begin
      // a beat that starts nothing while nothing is assembled
      if (beat_over) fail("testbench sent a stray beat beyond the credits");
      credits_due++;
      expect_error(ERR_LINK_BEAT, 1, 1);
      stray_located.push_back(
          !tag_complete[tag] && (is_write(tag
          ) ? write_busy_q[tag-WriteBase] && write_data_q[tag-WriteBase] : read_out_q[tag]));
      count_strays++;
    end else if (!continues && !current.known) begin
      credits_due++;
      expect_error(ERR_LINK_TAG, 1, 1);
    end else begin
      if (!continues) begin
        assembling = '{
            tag: current.tag,
            error: 1'b0,
            data_error: 1'b0,
            space: 1'b0,
            held: 0,
            data: '0,
            index: '0,
            done: 0,
            cut: current.cut != 0
        };
        // a start within the credits always finds a free line
        assembling.space = !beat_over;
        if (assembling.space && lines_in_use == RspLines)
          fail("credited start with every line taken");
        if (assembling.space) lines_in_use++;
        else count_no_line++;
        asm_active = 1'b1;
      end
      assembling.data[next_beat*LinkBits+:LinkBits] = current.data[next_beat*LinkBits+:LinkBits];
      asm_next = next_beat + 1;
      if (beat_over) begin
        // the response gives up its line, and the credits of its earlier beats are owed at once
        if (assembling.space) count_shed++;
        if (assembling.space) begin
          assembling.space = 1'b0;
          lines_in_use--;
          credits_due += assembling.held;
          assembling.held = 0;
        end
        assembling.error = 1'b1;
        expect_error(ERR_LINK_CREDIT, 1, 1);
      end else begin
        // a beat without a line of its own is not stored, so its credit is owed at once
        if (assembling.space) assembling.held++;
        else credits_due++;
        if (current.error) begin
          assembling.error = 1'b1;
          expect_error(ERR_LINK_DATA, int'(!assembling.data_error), 1);
          assembling.data_error = 1'b1;
        end
      end
    end

    next_beat++;
    last = next_beat == LinkBeats;
    if (last || (current.cut != 0 && next_beat == current.cut)) sending = 1'b0;
    if (last && asm_active) begin
      asm_active = 1'b0;
      assembling.done = now;
      if (assembling.space) completed.push_back(assembling);
      else lose(assembling);
      complete_tag(tag);
      if (tag_atomic[tag]) begin
        acks.push_back('{tag: current.tag, error: assembling.error || !assembling.space, at: now
                       });
      end
      if (assembling.error || !assembling.space) count_error_lines++;
    end else if (last && !current.known && !current.replay) begin
      count_unknown++;
      free_tag(tag);
    end
  endfunction

  function automatic void accept_fill();
    line_t head;
    int    found;
    if (fill.line == NoLine) begin
      found = -1;
      foreach (lost[i]) if (lost[i].tag == fill.tag) found = i;
      if (found < 0 || !fill.error) begin
        fail($sformatf(
             "fill of tag %h without a line, error %0b, not expected", fill.tag, fill.error));
        return;
      end
      head = lost[found];
      lost.delete(found);
    end else begin
      if (completed.size() == 0) begin
        fail($sformatf("fill of tag %h on line %0d with no complete line", fill.tag, fill.line));
        return;
      end
      head = completed.pop_front();
      if (fill.tag != head.tag || fill.error != head.error) begin
        fail($sformatf(
             "fill tag %h error %0b, expected tag %h error %0b",
             fill.tag,
             fill.error,
             head.tag,
             head.error
             ));
      end
      foreach (accepted[i]) begin
        if (accepted[i].index == fill.line) begin
          fail($sformatf("fill names line %0d, which is not freed yet", fill.line));
        end
      end
    end
    head.index = fill.line;
    accepted.push_back(head);
    if (fill_budget > 0) fill_budget--;
    tag_filled[head.tag] = 1'b1;
    tag_filled_at[head.tag] = now;
    count_fills++;
  endfunction

  function automatic void free_line();
    line_t line;
    line = accepted.pop_front();
    if (line.space) lines_in_use--;
    credits_due += line.held;
    bank_active = 1'b0;
  endfunction

  function automatic void check_idle_in_reset();
    if (rsp_credit || fill_valid || ack_valid || rsp_done || rsp_abort || abort_err.valid ||
        beat_err.valid) begin
      fail("output asserted during reset");
    end
  endfunction

  // outputs seen just before the rising edge
  function automatic void observe();
    bit progress;
    progress = 1'b0;
    if (in_reset) begin
      check_idle_in_reset();
      return;
    end

    if (beat_sent) begin
      accept_beat();
      progress = 1'b1;
    end

    // fills
    if (offer_pending && !(fill_valid && fill == offer_last)) begin
      fail("fill offer withdrawn or changed before it was accepted");
    end
    if (fill_valid) begin
      if (completed.size() == 0 && lost.size() == 0) fail("fill offered with no complete line");
      else if (fill_ready) begin
        accept_fill();
        progress = 1'b1;
      end
    end
    offer_pending = fill_valid && !fill_ready;
    offer_last = fill;
    if (!fill_valid && completed.size() != 0 && now - completed[0].done > OfferLimit) begin
      fail($sformatf("complete line of tag %h not offered", completed[0].tag));
    end
    // a response without a line may wait behind another one, but never with nothing offered
    if (!fill_valid && lost.size() != 0) lost_idle++;
    else lost_idle = 0;
    if (lost_idle > LostIdleLimit) begin
      fail($sformatf("response of tag %h without a line not offered", lost[0].tag));
    end

    // data banks
    if (bank_read && !accepted[0].error && d_rsp_data !== accepted[0].data) begin
      fail($sformatf("line %0d of tag %h read wrong data", accepted[0].index, accepted[0].tag));
    end
    if (bank_free) begin
      free_line();
      progress = 1'b1;
    end

    // credits
    if (rsp_credit) begin
      if (credits_due > 0) credits_due--;
      else fail("credit returned with none owed");
      l2_credits++;
      if (l2_credits > Credits) fail($sformatf("L2 holds %0d credits", l2_credits));
      credit_idle = 0;
      progress = 1'b1;
    end else if (credits_due > 0) begin
      credit_idle++;
      if (credit_idle > CreditLimit) begin
        fail($sformatf("%0d credits owed and none returned for %0d cycles", credits_due, credit_idle
             ));
      end
    end else begin
      credit_idle = 0;
    end

    // acknowledgements
    if (ack_valid) begin
      if (acks.size() == 0) begin
        fail($sformatf("acknowledgement of tag %h with none expected", ack_tag));
      end else begin
        ack_t head;
        head = acks.pop_front();
        if (ack_tag != head.tag || ack_error != head.error) begin
          fail($sformatf(
               "acknowledgement tag %h error %0b, expected tag %h error %0b",
               ack_tag,
               ack_error,
               head.tag,
               head.error
               ));
        end
        tag_acked[head.tag] = 1'b1;
        tag_acked_at[head.tag] = now;
        count_acks++;
        if (now - head.at > 2) count_deferred++;
        progress = 1'b1;
      end
    end
    if (acks.size() != 0 && now - acks[0].at > AckLimit) begin
      fail($sformatf("acknowledgement of tag %h not reported", acks[0].tag));
    end

    // responses seen whole or cut off
    if (rsp_abort) begin
      // cut-offs in consecutive cycles report the tag at once and the error a cycle later
      if (abort_tags.size() == 0 || rsp_abort_tag != abort_tags.pop_front()) begin
        fail($sformatf("cut-off of tag %h, which was not cut off", rsp_abort_tag));
      end
      release_tag(rsp_abort_tag);
    end
    if (rsp_done) release_tag(rsp_done_tag);
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (tag_state[tag] != TAG_OUT || !tag_complete[tag]) continue;
      if (!tag_released[tag] && now - tag_done_at[tag] > ReleaseLimit) begin
        fail($sformatf("tag %h not released after its last beat", tag));
      end
      if (!is_write(tag)) begin
        // the MSHR is freed two cycles after its fill enters stage A
        if (tag_released[tag] && tag_filled[tag] && now >= tag_filled_at[tag] + 2) free_tag(tag);
      end else if (tag_atomic[tag]) begin
        // an atomic tag is freed once its old line has passed C
        if (tag_acked[tag] && tag_released[tag] && tag_filled[tag] &&
            now >= tag_filled_at[tag] + 2) begin
          free_tag(tag);
        end
      end else if (tag_acked[tag] && (tag_released[tag] || now >= tag_acked_at[tag] + 4)) begin
        free_tag(tag);
      end
    end

    // error events
    if (abort_err.valid) begin
      if (abort_err.cause != ERR_LINK_BEAT || !abort_err.located || cut_tags.size() == 0 ||
          abort_err.tag != cut_tags[0]) begin
        fail($sformatf(
             "cut-off reported as %s located %0b tag %h",
             abort_err.cause.name(),
             abort_err.located,
             abort_err.tag
             ));
      end
      if (cut_tags.size() != 0) void'(cut_tags.pop_front());
      count_error(abort_err.cause);
    end
    if (beat_err.valid) begin
      if (beat_err.cause == ERR_LINK_BEAT) begin
        if (stray_located.size() == 0) begin
          fail("stray beat reported with none sent");
        end else if (beat_err.located != stray_located.pop_front()) begin
          fail($sformatf("stray beat of tag %h located %0b", beat_err.tag, beat_err.located));
        end
      end
      count_error(beat_err.cause);
    end

    if (progress) last_progress = now;
    if (now - last_progress > WatchdogLimit && busy()) begin
      fail($sformatf(
           "watchdog: no progress for %0d cycles, %0d pending, sending %0b beat %0d, L2 credits %0d, %0d complete, %0d in the banks, %0d credits owed",
           WatchdogLimit,
           pending.size(),
           sending,
           next_beat,
           l2_credits,
           completed.size(),
           accepted.size(),
           credits_due
           ));
    end

    if (issuing) begin
      if (chance(read_permille)) void'(issue(1'b0, $urandom_range(latency_max)));
      if (chance(write_permille)) void'(issue(1'b1, $urandom_range(latency_max)));
      if (chance(unknown_permille)) void'(inject_unknown(chance(500), $urandom_range(8)));
    end
  endfunction

  function automatic void count_error(err_cause_e cause);
    if (cause == ERR_NONE || err_seen[cause] >= err_max[cause]) begin
      fail($sformatf("unexpected error event %s", cause.name()));
    end
    err_seen[cause]++;
  endfunction

  function automatic void release_tag(link_tag_t released);
    int unsigned tag;
    tag = int'(released);
    if (tag_state[tag] != TAG_OUT || !tag_complete[tag] || tag_released[tag]) begin
      fail($sformatf("release of tag %h, which has no complete response", released));
    end else begin
      tag_released[tag] = 1'b1;
      if (is_write(tag)) write_busy_q[tag-WriteBase] = 1'b0;
      else read_out_q[tag] = 1'b0;
    end
  endfunction

  function automatic bit busy();
    return pending.size() != 0 || sending || completed.size() != 0 || lost.size() != 0 ||
        accepted.size() != 0 || acks.size() != 0 || credits_due != 0;
  endfunction

  task automatic step();
    @(negedge clk_i);
    drive();
    // stage A raises its ready only for an offered fill
    #1;
    fill_ready = fill_ready && fill_valid;
    #1;
    observe();
    now++;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  function automatic void model_reset();
    pending.delete();
    completed.delete();
    lost.delete();
    accepted.delete();
    acks.delete();
    sending = 1'b0;
    asm_active = 1'b0;
    cut_tags.delete();
    abort_tags.delete();
    stray_located.delete();
    force_over = 0;
    l2_credits = Credits;
    lines_in_use = 0;
    offer_pending = 1'b0;
    lost_idle = 0;
    bank_active = 1'b0;
    credits_due = 0;
    credit_idle = 0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      free_tag(tag);
      tag_free_at[tag] = now;
    end
    for (int unsigned i = 0; i < Mshrs; i++) read_out_q[i] = 1'b0;
    for (int unsigned i = 0; i < WriteTags; i++) begin
      write_busy_q[i] = 1'b0;
      write_data_q[i] = 1'b0;
    end
    last_progress = now;
  endfunction

  function automatic void check_errors(string where);
    for (int unsigned c = 0; c < Causes; c++) begin
      if (err_seen[c] < err_min[c]) begin
        fail($sformatf(
             "%s: %0d %s events, expected at least %0d",
             where,
             err_seen[c],
             err_cause_e'(c),
             err_min[c]
             ));
      end
    end
  endfunction

  task automatic do_reset();
    in_reset = 1'b1;
    run(3);
    in_reset = 1'b0;
    model_reset();
    // events lost to the reset are not owed any more
    for (int unsigned c = 0; c < Causes; c++) begin
      err_min[c] = err_seen[c];
      err_max[c] = err_seen[c];
    end
  endtask

  task automatic wait_until_blocked(string where, bit last_started);
    int unsigned waited;
    waited = 0;
    while (!(sending && l2_credits == 0 && (!last_started || pending.size() == 0))) begin
      step();
      if (++waited > WaitLimit) fail($sformatf("%s: L2 never ran out of credits", where));
    end
  endtask

  task automatic wait_until_sent(string where);
    int unsigned waited;
    waited = 0;
    while (pending.size() != 0 || sending) begin
      step();
      if (++waited > WaitLimit) fail($sformatf("%s: responses not sent", where));
    end
  endtask

  // let everything finish, then the L2 must hold exactly its initial credits
  task automatic drain(string where);
    int unsigned waited;
    bit          tags_busy;
    issuing = 1'b0;
    hold_fills = 1'b0;
    hold_banks = 1'b0;
    fill_budget = -1;
    force_over = 0;
    waited = 0;
    do begin
      // an abandoned response is cut off only by a later beat
      if (asm_active && assembling.cut && !sending && pending.size() == 0) begin
        void'(inject_unknown(1'b1, 0));
      end
      step();
      tags_busy = 1'b0;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (tag_state[tag] != TAG_FREE) tags_busy = 1'b1;
      end
      if (++waited > WaitLimit) fail($sformatf("%s: traffic did not drain", where));
    end while (busy() || tags_busy);
    run(20);
    if (l2_credits != Credits) begin
      fail($sformatf(
           "%s: L2 holds %0d credits after drain, expected %0d", where, l2_credits, Credits));
    end
    check_errors(where);
  endtask

  task automatic issue_reads(int unsigned count, string where);
    for (int unsigned i = 0; i < count; i++) begin
      if (!issue(1'b0, 0)) fail($sformatf("%s: no free read tag", where));
    end
  endtask

  task automatic directed_defaults();
    l2_in_order = 1'b1;
    l2_pause = 1'b0;
    gap_permille = 0;
    fill_permille = 1000;
    bank_delay_max = 2;
    error_permille = 0;
    atomic_permille = 0;
    cut_permille = 0;
    issuing = 1'b0;
    over_inside_only = 1'b0;
  endtask

  task automatic test_basic();
    directed_defaults();
    issue_reads(2, "basic");
    void'(issue(1'b1, 0));
    drain("basic");
  endtask

  // unknown tags return their credit while every fill is held back
  task automatic test_unknown();
    int unsigned seen_before;
    directed_defaults();
    hold_fills = 1'b1;
    issue_reads(RspLines - 1, "unknown");
    wait_until_sent("unknown");
    seen_before = err_seen[ERR_LINK_TAG];
    void'(inject_unknown(1'b1, 0));
    void'(inject_unknown(1'b0, 0));
    wait_until_sent("unknown");
    run(20);
    if (err_seen[ERR_LINK_TAG] == seen_before) fail("unknown tags not reported");
    if (l2_credits != LinkBeats) begin
      fail($sformatf(
           "unknown: L2 holds %0d credits with fills held, expected %0d", l2_credits, LinkBeats));
    end
    drain("unknown");
  endtask

  // one beat beyond the credits while every line is taken
  task automatic test_over_boundary();
    int unsigned seen_before;
    directed_defaults();
    hold_fills = 1'b1;
    issue_reads(RspLines + 1, "over-credit at a line start");
    wait_until_blocked("over-credit at a line start", 1'b1);
    seen_before = err_seen[ERR_LINK_CREDIT];
    force_over  = 1;
    run(30);
    if (err_seen[ERR_LINK_CREDIT] == seen_before) fail("over-credit beat not reported");
    drain("over-credit at a line start");

    // a full burst afterwards must fit the credits exactly
    hold_fills = 1'b1;
    issue_reads(RspLines, "burst after over-credit");
    wait_until_sent("burst after over-credit");
    if (l2_credits != 0) fail($sformatf("burst left %0d credits", l2_credits));
    run(30);
    drain("burst after over-credit");
  endtask

  // One beat beyond the credits starts a response without a line while the next waits. One fill
  // then frees a line, and the rest of the first response and the whole second one follow within
  // the credits. A beat beyond the credits inside a line needs the L2 to run dry in the middle of
  // a response, which the random traffic creates and counts.
  task automatic test_over_inside();
    directed_defaults();
    hold_fills = 1'b1;
    issue_reads(RspLines + 2, "over-credit inside a line");
    wait_until_blocked("over-credit inside a line", 1'b0);
    force_over = 1;
    run(10);
    hold_fills  = 1'b0;
    fill_budget = 1;
    run(40);
    drain("over-credit inside a line");
  endtask

  // an acknowledgement beyond the credits counts as one with the error flag
  task automatic test_over_ack();
    int unsigned seen_before;
    directed_defaults();
    hold_fills = 1'b1;
    issue_reads(RspLines, "over-credit ack");
    void'(issue(1'b1, 0));
    wait_until_blocked("over-credit ack", 1'b1);
    seen_before = count_acks;
    force_over  = 1;
    run(20);
    if (count_acks == seen_before) fail("over-credit acknowledgement not reported");
    drain("over-credit ack");
  endtask

  // reset with every line taken, then a full burst
  task automatic test_reset();
    directed_defaults();
    hold_fills = 1'b1;
    issue_reads(RspLines, "reset");
    wait_until_sent("reset");
    run(5);
    check_errors("before reset");
    do_reset();
    hold_fills = 1'b1;
    issue_reads(RspLines, "burst after reset");
    wait_until_sent("burst after reset");
    run(20);
    drain("burst after reset");
  endtask

  // A response is cut off by a beat that does not continue it. The cut-off line completes with the
  // error flag, and the beat is then taken as if nothing were assembled. In variant 10 two
  // responses are cut off in a row while every other line waits for stage A, and the whole
  // response that cuts off the second must still get a line.
  task automatic test_cut(int unsigned variant);
    response_t first;
    response_t second;
    bit        found;
    string     where;
    where = $sformatf("cut-off %0d", variant);
    directed_defaults();
    if (variant inside {9, 10}) begin
      hold_fills = 1'b1;
      issue_reads(RspLines - 1, where);
    end
    if (variant != 8) begin
      first = issue_response(variant inside {6, 7}, 1'b1, 0, found);
      if (!found) fail($sformatf("%s: no free tag", where));
      first.cut = variant % 2 == 0 ? 1 : LinkBeats - 1;
      pending.push_back(first);
    end
    case (variant)
      0, 7, 9: void'(issue(1'b0, 0));
      1, 6: void'(issue(1'b1, 0));
      2: void'(inject_unknown(1'b0, 0));
      3: void'(inject_unknown(1'b1, 0));
      4: begin
        // the L2 starts the same response again
        second = first;
        second.known = 1'b0;
        second.replay = 1'b1;
        second.cut = 0;
        pending.push_back(second);
      end
      5: begin
        // beat 1 of another outstanding read, then that read whole
        second = issue_response(1'b0, 1'b0, 0, found);
        second.first = 1;
        second.cut = 2;
        pending.push_back(second);
        second.first = 0;
        second.cut   = 0;
        pending.push_back(second);
      end
      8: begin
        // no cut-off: later beats of an unknown tag while nothing is assembled
        void'(inject_unknown(1'b0, 0));
        pending[$].first = 1;
      end
      10: begin
        second = issue_response(1'b0, 1'b0, 0, found);
        second.cut = 1;
        pending.push_back(second);
        issue_reads(2, where);
      end
      default: ;
    endcase
    if (variant inside {9, 10}) begin
      wait_until_blocked(where, 1'b1);
      run(20);
    end
    drain(where);
  endtask

  task automatic test_random();
    directed_defaults();
    l2_in_order = 1'b0;
    issuing = 1'b1;
    unknown_permille = 8;
    error_permille = 30;
    atomic_permille = 300;
    cut_permille = 20;
    over_inside_only = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        fill_permille = 50 + 950 * $urandom_range(3) / 3;
        bank_delay_max = chance(300) ? 12 : $urandom_range(3);
        gap_permille = 100 * $urandom_range(4);
        read_permille = 50 + 50 * $urandom_range(5);
        write_permille = 50 * $urandom_range(6);
        latency_max = chance(500) ? 8 : 120;
        hold_fills = chance(250);
        force_over = chance(500) ? $urandom_range(2, 1) : 0;
      end
      // a held phase lets the buffer run full, then releases it
      if (cycle % PhaseCycles == PhaseCycles / 4) hold_fills = 1'b0;
      step();
    end
    drain("random traffic");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 2 + SeedOffset));

    // hold reset from time zero, before the first edge
    rst_n = 1'b0;
    rsp_valid = 1'b0;
    fill_ready = 1'b0;
    d_rsp_free = 1'b0;
    done_o = 1'b0;
    errors_o = 0;
    failed = 1'b0;
    now = 0;
    for (int unsigned c = 0; c < Causes; c++) begin
      err_min[c]  = 0;
      err_max[c]  = 0;
      err_seen[c] = 0;
    end
    count_beats = 0;
    count_fills = 0;
    count_acks = 0;
    count_unknown = 0;
    count_error_lines = 0;
    count_blocked = 0;
    count_cuts = 0;
    count_no_line = 0;
    count_shed = 0;
    count_double_cuts = 0;
    count_strays = 0;
    count_deferred = 0;
    hold_fills = 1'b0;
    hold_banks = 1'b0;
    fill_budget = -1;
    read_permille = 0;
    write_permille = 0;
    unknown_permille = 0;
    latency_max = 0;
    directed_defaults();
    model_reset();
    do_reset();

    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: basic", LinkBytes, now);
    test_basic();
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: unknown", LinkBytes, now);
    test_unknown();
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: over boundary", LinkBytes, now);
    test_over_boundary();
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: over inside", LinkBytes, now);
    test_over_inside();
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: over ack", LinkBytes, now);
    test_over_ack();
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: reset", LinkBytes, now);
    test_reset();
    for (int unsigned variant = 0; variant < 11; variant++) begin
      $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: cut-off %0d", LinkBytes, now, variant);
      test_cut(variant);
    end
    $display("tb_al1_rsp_buf LinkBytes=%0d cycle %0d: random", LinkBytes, now);
    test_random();

    $display(
        "tb_al1_rsp_buf LinkBytes=%0d: %0d beats, %0d fills, %0d acks, %0d unknown, %0d error lines, %0d cycles out of credits, %0d cut-offs, %0d of them behind another, %0d starts without a line, %0d lines given up, %0d stray beats, %0d deferred acks",
        LinkBytes, count_beats, count_fills, count_acks, count_unknown, count_error_lines,
        count_blocked, count_cuts, count_double_cuts, count_no_line, count_shed, count_strays,
        count_deferred);
    for (int unsigned c = 0; c < Causes; c++) begin
      if (err_seen[c] != 0) begin
        $display("tb_al1_rsp_buf LinkBytes=%0d: %0d %s events", LinkBytes, err_seen[c],
                 err_cause_e'(c));
      end
    end
    if (count_fills < Cycles / 20 || count_acks < Cycles / 50 || count_unknown == 0 ||
        count_error_lines == 0 || count_blocked == 0 || count_cuts < 20 || count_double_cuts == 0 || count_no_line == 0 || count_shed == 0 || count_strays == 0 ||
        count_deferred == 0) begin
      fail("random traffic too thin to test the buffer");
    end
    done_o = 1'b1;
  end

  // beats beyond the credits cannot come from a legal L2, so they are covered here only
  cov_sr5_overcredit :
  cover property (@(posedge clk_i) disable iff (!rst_n) u_dut.over_credit);
  cov_err_link_credit :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      u_dut.beat_err_o.valid && u_dut.beat_err_o.cause == ERR_LINK_CREDIT);

endmodule
