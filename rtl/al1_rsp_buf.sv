`include "al1_assert.svh"

module al1_rsp_buf
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs = 64,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned RspLines = 6,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // tags whose response is still expected
    input logic [    Mshrs-1:0] read_out_i,
    input logic [WriteTags-1:0] write_wait_i,
    input logic [WriteTags-1:0] write_data_i,

    // request on the request channel in this cycle
    input logic      req_valid_i,
    input link_tag_t req_tag_i,

    // responses ended by a beat, and partial responses cut off
    output logic      rsp_done_o,
    output link_tag_t rsp_done_tag_o,
    output logic      rsp_abort_o,
    output link_tag_t rsp_abort_tag_o,

    // write acknowledgements
    output logic      ack_valid_o,
    output link_tag_t ack_tag_o,
    output logic      ack_error_o,

    // whole lines offered to stage A
    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o,

    // line read by the data banks
    input  rsp_idx_t   d_rsp_line_i,
    output line_data_t d_rsp_data_o,
    input  logic       d_rsp_free_i,

    // response channel
    input  logic                     link_rsp_valid_i,
    input  link_rsp_t                link_rsp_i,
    input  logic      [LinkBits-1:0] link_rsp_data_i,
    output logic                     link_rsp_credit_o,

    output link_err_t abort_err_o,
    output link_err_t beat_err_o
);

  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned Credits = RspLines * LinkBeats;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned TagSpace = 1 << LinkIdxW;
  localparam int unsigned ReadyDepth = RspLines + 1;
  localparam int unsigned ReadyCountW = $clog2(ReadyDepth);
  localparam int unsigned StateSpace = 1 << RspIdxW;
  localparam int unsigned CountW = $clog2(MaxLinkBeats + 1);

  // A response that holds no line, because it was cut off or took a beat beyond the credits, is
  // kept as one bit per tag and offered as an error fill on this index, which has no data. One
  // bit per tag is enough because a tag is not reused before its fill has passed C.
  localparam rsp_idx_t NoLine = rsp_idx_t'(RspLines);

  typedef enum logic [1:0] {
    LINE_FREE    = 2'd0,
    LINE_FILLING = 2'd1,
    LINE_READY   = 2'd2,
    LINE_ISSUED  = 2'd3
  } line_state_e;

  // credits held by the L2
  logic        [    CreditW-1:0]                              l2_credits_q;
  logic        [    CreditW-1:0]                              l2_credits_d;
  logic                                                       over_credit;

  // registered beat
  logic                                                       in_valid_q;
  logic                                                       in_over_q;
  link_rsp_t                                                  in_q;
  logic        [   LinkBits-1:0]                              in_data_q;

  // line state
  line_state_e                                                state_q            [StateSpace];
  logic        [     CountW-1:0]                              credited_q         [StateSpace];
  logic        [   RspLines-1:0][LinkBeats-1:0][LinkBits-1:0] data_q;

  // responses completed without a line
  logic        [      Mshrs-1:0]                              lost_read_q;
  logic        [  WriteTags-1:0]                              lost_write_q;
  logic                                                       lost_queued_q;
  logic                                                       lost_set;
  link_tag_t                                                  lost_set_tag;
  logic                                                       lost_any;
  link_tag_t                                                  lost_pick;
  logic                                                       lost_push;

  // assembly of the response in progress
  logic                                                       assembly_active_q;
  link_tag_t                                                  assembly_tag_q;
  rsp_idx_t                                                   assembly_line_q;
  logic        [  LinkBeatW-1:0]                              assembly_next_q;
  logic                                                       assembly_error_q;
  logic                                                       assembly_write;

  // acknowledgement held back one cycle behind the acknowledgement of a cut-off atomic
  logic                                                       defer_valid_q;
  link_tag_t                                                  defer_tag_q;
  logic                                                       defer_error_q;

  // credit return
  logic        [    CreditW-1:0]                              pending_q;
  logic        [    CreditW-1:0]                              pending_d;

  // beat decode
  logic                                                       tag_write;
  logic        [   LinkIdxW-1:0]                              tag_index;
  logic        [   TagSpace-1:0]                              read_known_all;
  logic        [  WriteTags-1:0]                              write_ack_tags;
  logic        [  WriteTags-1:0]                              write_data_tags;
  logic        [   TagSpace-1:0]                              ack_known_all;
  logic        [   TagSpace-1:0]                              data_known_all;
  logic                                                       is_data;
  logic                                                       is_last;
  logic                                                       credited;
  logic                                                       tag_known;
  logic                                                       tag_fresh;
  logic                                                       same_tag;
  logic                                                       abort;
  logic                                                       abort_real;
  logic                                                       shed;
  logic                                                       idle;
  logic                                                       known;
  logic                                                       start;
  logic                                                       continues;
  logic                                                       stray_beat;
  logic                                                       ack_ok;
  logic                                                       accept;
  logic                                                       complete;
  logic                                                       complete_real;
  logic                                                       complete_error;
  logic                                                       drop;
  logic                                                       real_free;
  rsp_idx_t                                                   real_free_line;
  rsp_idx_t                                                   beat_line;
  logic                                                       beat_error;
  logic                                                       write_beat;
  logic        [     CountW-1:0]                              free_credits;
  logic        [     CountW-1:0]                              cut_credits;
  link_err_t                                                  abort_err_d;
  link_err_t                                                  beat_err_d;

  // acknowledgements towards the write tracking
  logic                                                       beat_ack;
  logic                                                       beat_ack_error;
  logic                                                       abort_ack;
  logic                                                       emit_valid;
  link_tag_t                                                  emit_tag;
  logic                                                       emit_error;

  // ready lines
  logic                                                       ready_push;
  fill_t                                                      ready_entry;
  logic                                                       ready_full;
  logic                                                       fill_take;
  logic                                                       head_valid_q;
  fill_t                                                      head_q;
  logic                                                       head_load;
  logic                                                       queue_push;
  logic                                                       queue_pop;
  logic                                                       queue_full;
  logic                                                       queue_empty;
  fill_t                                                      queue_head;
  logic        [ReadyCountW-1:0]                              queue_count_unused;

  // over-credit check at the port
  assign over_credit = link_rsp_valid_i && l2_credits_q == '0;

  always_comb begin
    l2_credits_d = l2_credits_q + CreditW'(link_rsp_credit_o);
    if (link_rsp_valid_i && !over_credit) l2_credits_d = l2_credits_d - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_credits_q <= CreditW'(Credits);
      in_valid_q   <= 1'b0;
    end else begin
      l2_credits_q <= l2_credits_d;
      in_valid_q   <= link_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_rsp_valid_i) begin
      in_q      <= link_rsp_i;
      in_data_q <= link_rsp_data_i;
      in_over_q <= over_credit;
    end
  end

  // tag lookup
  assign tag_write = in_q.tag[LinkTagW-1];
  assign tag_index = in_q.tag[LinkIdxW-1:0];
  assign read_known_all = TagSpace'(read_out_i);
  assign ack_known_all = TagSpace'(write_ack_tags);
  assign data_known_all = TagSpace'(write_data_tags);
  assign write_ack_tags = write_wait_i & ~write_data_i;
  assign write_data_tags = write_wait_i & write_data_i;

  // The tag state already counts the request that is on the request channel now, but the beat
  // was registered a cycle earlier, before the L2 could have seen that request. Its tag is taken
  // as not outstanding, so a stray beat is never matched to a request sent after it.
  assign tag_fresh = req_valid_i && req_tag_i == in_q.tag;

  always_comb begin
    is_data  = in_q.kind == LINK_RSP_DATA;
    is_last  = in_q.beat == LinkBeatW'(LinkBeats - 1);
    credited = !in_over_q;
    if (tag_write) begin
      tag_known = is_data ? data_known_all[tag_index] : ack_known_all[tag_index];
    end else begin
      tag_known = is_data && read_known_all[tag_index];
    end
    if (tag_fresh) tag_known = 1'b0;
  end

  // free line for a new response
  always_comb begin
    real_free = 1'b0;
    real_free_line = '0;
    for (int unsigned l = 0; l < RspLines; l++) begin
      if (!real_free && state_q[l] == LINE_FREE) begin
        real_free = 1'b1;
        real_free_line = rsp_idx_t'(l);
      end
    end
  end

  // beat classification
  //
  // A beat within the credits that does not continue the response being assembled cuts that
  // response off, and is then classified as if nothing were being assembled. The cut-off tag no
  // longer counts as outstanding, although its wait bit clears only in the next cycle.
  //
  // A response that takes a beat beyond the credits gives up its line and goes on without data.
  // Every line that completes then holds the credits of all its beats, so a beat 0 within the
  // credits always finds a free line.
  always_comb begin
    same_tag = in_q.tag == assembly_tag_q;
    continues = in_valid_q && is_data && assembly_active_q && same_tag
        && in_q.beat == assembly_next_q;
    abort = in_valid_q && assembly_active_q && credited && !continues;
    abort_real = abort && assembly_line_q != NoLine;
    shed = continues && !credited && assembly_line_q != NoLine;
    idle = !assembly_active_q || abort;
    known = tag_known && !(abort && same_tag);
    assembly_write = assembly_tag_q[LinkTagW-1];

    start = 1'b0;
    stray_beat = 1'b0;
    ack_ok = 1'b0;
    beat_line = assembly_line_q;
    if (in_valid_q) begin
      if (!is_data) begin
        ack_ok = known;
      end else if (idle && in_q.beat != '0) begin
        stray_beat = credited;
      end else if (idle && known) begin
        start = 1'b1;
        if (credited && real_free) begin
          beat_line = real_free_line;
        end else if (credited && abort_real) begin
          beat_line = assembly_line_q;
        end else begin
          beat_line = NoLine;
        end
      end else if (shed) begin
        beat_line = NoLine;
      end
    end
    accept = start || continues;
    complete = accept && is_last;
    complete_real = complete && beat_line != NoLine;
    drop = in_valid_q && !accept && !ack_ok;
    beat_error = in_q.error || in_over_q || beat_line == NoLine;
    complete_error = (continues && assembly_error_q) || beat_error;
    write_beat = accept && credited && beat_line != NoLine;
  end

  // assembly state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_active_q <= 1'b0;
      assembly_tag_q    <= '0;
      assembly_line_q   <= '0;
      assembly_next_q   <= '0;
      assembly_error_q  <= 1'b0;
    end else if (accept) begin
      assembly_active_q <= !complete;
      assembly_tag_q    <= in_q.tag;
      assembly_line_q   <= beat_line;
      assembly_next_q   <= in_q.beat + 1'b1;
      assembly_error_q  <= (continues && assembly_error_q) || beat_error;
    end else if (abort) begin
      assembly_active_q <= 1'b0;
    end
  end

  // line data
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < RspLines; l++) begin
      for (int unsigned b = 0; b < LinkBeats; b++) begin
        if (write_beat && beat_line == rsp_idx_t'(l) && in_q.beat == LinkBeatW'(b)) begin
          data_q[l][b] <= in_data_q;
        end
      end
    end
  end

  always_comb begin
    d_rsp_data_o = '0;
    for (int unsigned l = 0; l < RspLines; l++) begin
      if (d_rsp_line_i == rsp_idx_t'(l)) begin
        for (int unsigned b = 0; b < LinkBeats; b++) begin
          d_rsp_data_o[b*LinkBits+:LinkBits] = data_q[l][b];
        end
      end
    end
  end

  // line states and credited beats, freed at once for a response that will fail
  assign fill_take = fill_valid_o && fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < StateSpace; l++) begin
        state_q[l]    <= LINE_FREE;
        credited_q[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < RspLines; l++) begin
        if (d_rsp_free_i && d_rsp_line_i == rsp_idx_t'(l)) begin
          state_q[l] <= LINE_FREE;
          credited_q[l] <= '0;
        end
        if (fill_take && fill_o.line == rsp_idx_t'(l)) state_q[l] <= LINE_ISSUED;
        if ((abort_real || shed) && assembly_line_q == rsp_idx_t'(l)) begin
          state_q[l] <= LINE_FREE;
          credited_q[l] <= '0;
        end
        if (accept && beat_line == rsp_idx_t'(l)) begin
          state_q[l] <= complete ? LINE_READY : LINE_FILLING;
          credited_q[l] <= (start ? '0 : credited_q[l]) + CountW'(credited);
        end
      end
    end
  end

  // responses without a line
  assign lost_set = abort || (complete && !complete_real);
  assign lost_set_tag = abort ? assembly_tag_q : in_q.tag;

  always_comb begin
    lost_any  = 1'b0;
    lost_pick = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (!lost_any && lost_read_q[m]) begin
        lost_any  = 1'b1;
        lost_pick = read_tag(LinkIdxW'(m));
      end
    end
    for (int unsigned t = 0; t < WriteTags; t++) begin
      if (!lost_any && lost_write_q[t]) begin
        lost_any  = 1'b1;
        lost_pick = write_tag(LinkIdxW'(t));
      end
    end
  end

  // The ready queue has one entry beyond the lines, so it takes one lost response at a time, in
  // a cycle in which no line completes.
  assign lost_push = lost_any && !lost_queued_q && !complete_real;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_read_q   <= '0;
      lost_write_q  <= '0;
      lost_queued_q <= 1'b0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (lost_push && lost_pick == read_tag(LinkIdxW'(m))) lost_read_q[m] <= 1'b0;
        if (lost_set && lost_set_tag == read_tag(LinkIdxW'(m))) lost_read_q[m] <= 1'b1;
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        if (lost_push && lost_pick == write_tag(LinkIdxW'(t))) lost_write_q[t] <= 1'b0;
        if (lost_set && lost_set_tag == write_tag(LinkIdxW'(t))) lost_write_q[t] <= 1'b1;
      end
      if (lost_push) lost_queued_q <= 1'b1;
      else if (fill_take && fill_o.line == NoLine) lost_queued_q <= 1'b0;
    end
  end

  // lines offered in completion order
  assign ready_push = complete_real || lost_push;

  always_comb begin
    if (complete_real) begin
      ready_entry = '{tag: in_q.tag, line: beat_line, error: complete_error};
    end else begin
      ready_entry = '{tag: lost_pick, line: NoLine, error: 1'b1};
    end
  end

  // The head line is offered from flops, because its tag selects an MSHR line that stage A
  // compares and arbitrates on in the same cycle. The queue behind it keeps the order.
  assign head_load  = !head_valid_q || fill_take;
  assign queue_pop  = head_load && !queue_empty;
  assign queue_push = ready_push && !(head_load && queue_empty);
  assign ready_full = head_valid_q && queue_full;

  al1_fifo #(
      .Depth(ReadyDepth - 1),
      .Width($bits(fill_t))
  ) u_ready (
      .clk_i,
      .rst_ni,
      .push_i (queue_push),
      .data_i (ready_entry),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o(queue_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= queue_pop || ready_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) head_q <= queue_head;
    else if (head_load && ready_push) head_q <= ready_entry;
  end

  assign fill_valid_o = head_valid_q;
  assign fill_o = head_q;

  // responses seen whole or cut off
  assign rsp_done_o = complete || ack_ok;
  assign rsp_done_tag_o = in_q.tag;
  assign rsp_abort_o = abort;
  assign rsp_abort_tag_o = assembly_tag_q;

  // credit return, one per cycle
  always_comb begin
    free_credits = '0;
    cut_credits  = '0;
    for (int unsigned l = 0; l < RspLines; l++) begin
      if (d_rsp_free_i && d_rsp_line_i == rsp_idx_t'(l)) free_credits = credited_q[l];
      if ((abort_real || shed) && assembly_line_q == rsp_idx_t'(l)) cut_credits = credited_q[l];
    end
  end

  assign link_rsp_credit_o = pending_q != '0;

  always_comb begin
    pending_d = pending_q + CreditW'(free_credits) + CreditW'(cut_credits)
              - CreditW'(link_rsp_credit_o);
    if (in_valid_q && credited && !write_beat) pending_d = pending_d + 1'b1;
  end

  // The last data beat of a returning atomic is also its acknowledgement for the write tracking,
  // and so is a cut-off atomic response. The cut-off one goes first, because its write tag is
  // freed once its old line has passed C. An acknowledgement beat in that cycle waits in the
  // deferred register, which is empty again by the next data beat.
  assign beat_ack = ack_ok || (complete && tag_write);
  assign beat_ack_error = ack_ok ? in_q.error || in_over_q : complete_error;
  assign abort_ack = abort && assembly_write;

  always_comb begin
    emit_valid = defer_valid_q || abort_ack || beat_ack;
    if (defer_valid_q) begin
      emit_tag   = defer_tag_q;
      emit_error = defer_error_q;
    end else if (abort_ack) begin
      emit_tag   = assembly_tag_q;
      emit_error = 1'b1;
    end else begin
      emit_tag   = in_q.tag;
      emit_error = beat_ack_error;
    end
  end

  // error events
  always_comb begin
    abort_err_d = '{valid: abort, cause: ERR_LINK_BEAT, located: 1'b1, tag: assembly_tag_q};
    beat_err_d  = '{valid: 1'b0, cause: ERR_NONE, located: 1'b0, tag: '0};
    if (in_valid_q) begin
      beat_err_d.tag = in_q.tag;
      if (in_over_q) begin
        beat_err_d.valid = 1'b1;
        beat_err_d.cause = ERR_LINK_CREDIT;
      end else if (stray_beat) begin
        beat_err_d.valid   = 1'b1;
        beat_err_d.cause   = ERR_LINK_BEAT;
        beat_err_d.located = known;
      end else if (drop) begin
        beat_err_d.valid = 1'b1;
        beat_err_d.cause = ERR_LINK_TAG;
      end else if (in_q.error) begin
        beat_err_d.valid = 1'b1;
        beat_err_d.cause = is_data ? ERR_LINK_DATA : ERR_LINK_ACK;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      defer_valid_q <= 1'b0;
      defer_tag_q   <= '0;
      defer_error_q <= 1'b0;
      ack_valid_o   <= 1'b0;
      ack_tag_o     <= '0;
      ack_error_o   <= 1'b0;
      abort_err_o   <= '0;
      beat_err_o    <= '0;
    end else begin
      pending_q     <= pending_d;
      defer_valid_q <= beat_ack && (defer_valid_q || abort_ack);
      if (beat_ack) begin
        defer_tag_q   <= in_q.tag;
        defer_error_q <= beat_ack_error;
      end
      ack_valid_o <= emit_valid;
      if (emit_valid) begin
        ack_tag_o   <= emit_tag;
        ack_error_o <= emit_error;
      end
      abort_err_o <= abort_err_d;
      beat_err_o  <= beat_err_d;
    end
  end

  `AL1_ASSERT_INIT(LinesFitIndex, RspLines < (1 << RspIdxW))
  // a start beat never completes a line, so a cut-off and a completion never meet in one cycle
  `AL1_ASSERT_INIT(BeatsFitField, LinkBeats >= 2 && LinkBeats <= MaxLinkBeats)
  `AL1_ASSERT_INIT(TagsFitIndex, Mshrs <= TagSpace && WriteTags <= TagSpace)

  // handshakes
  `AL1_ASSERT_KNOWN(RspValidKnown, link_rsp_valid_i)
  `AL1_ASSERT(RspBeatKnown, link_rsp_valid_i |-> !$isunknown(link_rsp_i))
  `AL1_ASSERT_KNOWN(FillReadyKnown, fill_ready_i)
  `AL1_ASSERT(FillReadyWithValid, fill_ready_i |-> fill_valid_o)
  `AL1_ASSERT(FillStable, fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o))
  `AL1_ASSERT_KNOWN(FreeKnown, d_rsp_free_i)
  `AL1_ASSERT(
      FreeIssuedLine,
      d_rsp_free_i && d_rsp_line_i != NoLine |-> 32'(d_rsp_line_i) < RspLines && state_q[d_rsp_line_i] == LINE_ISSUED)
  `AL1_ASSERT_NEVER(ReadyOverflow, ready_push && ready_full)
  `AL1_ASSERT(OfferedLineReady,
              fill_valid_o && fill_o.line != NoLine |-> state_q[fill_o.line] == LINE_READY)
  `AL1_ASSERT(NoLineFillFails, fill_valid_o && fill_o.line == NoLine |-> fill_o.error)

  // credit accounting
  `AL1_ASSERT(L2CreditsBounded, l2_credits_q <= CreditW'(Credits))
  `AL1_ASSERT(PendingBounded, pending_q <= CreditW'(Credits))
  `AL1_ASSERT(NoPendingUnderflow, !(link_rsp_credit_o && pending_q == '0))

`ifndef SYNTHESIS
  logic [TagSpace-1:0] lost_read_all;
  logic [TagSpace-1:0] lost_write_all;
  logic [ CreditW+2:0] held_sum;

  assign lost_read_all  = TagSpace'(lost_read_q);
  assign lost_write_all = TagSpace'(lost_write_q);

  always_comb begin
    held_sum = (CreditW + 3)'(l2_credits_q) + (CreditW + 3)'(pending_q)
             + (CreditW + 3)'(in_valid_q && !in_over_q);
    for (int unsigned l = 0; l < RspLines; l++) begin
      held_sum = held_sum + (CreditW + 3)'(credited_q[l]);
    end
  end
  `AL1_ASSERT(CreditsConserved, held_sum == (CreditW + 3)'(Credits))

  // A beat is taken only for a tag that was outstanding in the cycle the beat was on the link.
  logic [TagSpace-1:0] read_out_past_q;
  logic [TagSpace-1:0] write_wait_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_past_q   <= '0;
      write_wait_past_q <= '0;
    end else begin
      read_out_past_q   <= read_known_all;
      write_wait_past_q <= TagSpace'(write_wait_i);
    end
  end

  `AL1_ASSERT(
      TakenTagSentBefore,
      start || ack_ok |-> (tag_write ? write_wait_past_q[tag_index] : read_out_past_q[tag_index]))

  // responses without a line
  `AL1_ASSERT(
      LostTagInRange,
      lost_set |-> 32'(lost_set_tag[LinkIdxW-1:0]) < (lost_set_tag[LinkTagW-1] ? WriteTags : Mshrs))
  `AL1_ASSERT_NEVER(
      LostTagTwice,
      lost_set && (lost_set_tag[LinkTagW-1] ? lost_write_all[lost_set_tag[LinkIdxW-1:0]] : lost_read_all[lost_set_tag[LinkIdxW-1:0]]))
`endif

  // assembly
  `AL1_ASSERT(
      AssemblyLineFilling,
      assembly_active_q && assembly_line_q != NoLine |-> state_q[assembly_line_q] == LINE_FILLING)
  `AL1_ASSERT(DoneTagKnown, rsp_done_o |-> !$isunknown(rsp_done_tag_o))
  `AL1_ASSERT_NEVER(DoneWithAbortTag,
                    rsp_done_o && rsp_abort_o && rsp_done_tag_o == rsp_abort_tag_o)
  `AL1_ASSERT_NEVER(AbortWithCompletion, abort && complete)
  `AL1_ASSERT_NEVER(DeferredWithAbortAck, defer_valid_q && abort_ack)
  `AL1_ASSERT(DeferredOnlyWhenIdle, defer_valid_q |-> !assembly_active_q)
  `AL1_ASSERT(AbortLineFilling, abort_real || shed |-> state_q[assembly_line_q] == LINE_FILLING)
  `AL1_ASSERT(CreditedStartHasLine, start && credited |-> beat_line != NoLine)
  `AL1_ASSERT(LineHoldsEveryCredit,
              complete_real |-> 32'(credited_q[beat_line]) + 1 == LinkBeats && credited)

endmodule
