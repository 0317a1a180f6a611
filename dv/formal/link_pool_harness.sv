module link_pool_harness
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs = 4,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned RspLines = 2,
    parameter int unsigned WriteTags = 2,
    parameter int unsigned OutqDepth = 2,
    parameter int unsigned ReqCredits = 2,
    parameter int unsigned WdCredits = 2,
    parameter int unsigned WdQueueDepth = 2,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,

    input logic        a_outq_take_i,
    input logic        c_outq_done_i,
    input logic        c_push_flush_valid_i,
    input outq_entry_t c_push_flush_i,
    input logic        c_push_read_valid_i,
    input outq_entry_t c_push_read_i,

    input logic [ LinkBits-1:0] wd_cmb_data_i,
    input logic [ LinkBits-1:0] wd_wc_data_i,
    input logic [LinkBytes-1:0] wd_mask_i,
    input logic                 wd_pending_i,

    input logic                tag_free_i,
    input logic [LinkIdxW-1:0] tag_free_index_i,
    input logic                inval_free_i,
    input logic [LinkIdxW-1:0] inval_free_index_i,

    input logic     fill_ready_i,
    input rsp_idx_t d_rsp_line_i,
    input logic     d_rsp_free_i,

    input logic                link_req_credit_i,
    input logic                link_wd_credit_i,
    input logic                link_rsp_valid_i,
    input link_rsp_t           link_rsp_i,
    input logic [LinkBits-1:0] link_rsp_data_i
);

  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned RspCredits = RspLines * LinkBeats;
  localparam int unsigned CountW = 8;

  typedef enum logic [1:0] {
    TAG_FREE      = 2'd0,
    TAG_SENT      = 2'd1,
    TAG_RESPONDED = 2'd2,
    TAG_ACKED     = 2'd3
  } tag_state_e;

  typedef logic signed [CountW-1:0] count_t;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // unit
  logic                      outq_avail;
  logic        [ LinkIdxW-1:0] wd_index;
  data_src_e                 wd_src;
  logic        [LinkBeatW-1:0] wd_beat;
  logic                      wd_take;
  logic                      wd_done;
  logic        [ LinkIdxW-1:0] wd_done_index;
  logic                      sent_valid;
  link_tag_t                 sent_tag;
  outq_entry_t               sent_entry;
  logic                      ack_valid;
  link_tag_t                 ack_tag;
  logic                      ack_error;
  logic                      fill_valid;
  fill_t                     fill;
  line_data_t                d_rsp_data;
  logic                      link_req_valid;
  link_req_t                 link_req;
  logic                      link_wd_valid;
  logic        [ LinkBits-1:0] link_wd_data;
  logic        [LinkBytes-1:0] link_wd_mask;
  logic                      link_wd_last;
  logic                      link_rsp_credit;
  link_err_t                 abort_err;
  link_err_t                 beat_err;

  al1_link #(
      .Mshrs(Mshrs),
      .LinkBytes(LinkBytes),
      .RspLines(RspLines),
      .WriteTags(WriteTags),
      .OutqDepth(OutqDepth),
      .ReqCredits(ReqCredits),
      .WdCredits(WdCredits),
      .WdQueueDepth(WdQueueDepth)
  ) u_link (
      .clk_i,
      .rst_ni(rst_n),
      .outq_avail_o(outq_avail),
      .a_outq_take_i,
      .c_outq_done_i,
      .c_push_flush_valid_i,
      .c_push_flush_i,
      .c_push_read_valid_i,
      .c_push_read_i,
      .wd_index_o(wd_index),
      .wd_src_o(wd_src),
      .wd_beat_o(wd_beat),
      .wd_cmb_data_i,
      .wd_wc_data_i,
      .wd_mask_i,
      .wd_pending_i,
      .wd_take_o(wd_take),
      .wd_done_o(wd_done),
      .wd_done_index_o(wd_done_index),
      .sent_valid_o(sent_valid),
      .sent_tag_o(sent_tag),
      .sent_entry_o(sent_entry),
      .ack_valid_o(ack_valid),
      .ack_tag_o(ack_tag),
      .ack_error_o(ack_error),
      .tag_free_i,
      .tag_free_index_i,
      .inval_free_i,
      .inval_free_index_i,
      .fill_valid_o(fill_valid),
      .fill_ready_i,
      .fill_o(fill),
      .d_rsp_line_i,
      .d_rsp_data_o(d_rsp_data),
      .d_rsp_free_i,
      .link_req_valid_o(link_req_valid),
      .link_req_o(link_req),
      .link_req_credit_i,
      .link_wd_valid_o(link_wd_valid),
      .link_wd_data_o(link_wd_data),
      .link_wd_mask_o(link_wd_mask),
      .link_wd_last_o(link_wd_last),
      .link_wd_credit_i,
      .link_rsp_valid_i,
      .link_rsp_i,
      .link_rsp_data_i,
      .link_rsp_credit_o(link_rsp_credit),
      .abort_err_o(abort_err),
      .beat_err_o(beat_err)
  );

  function automatic logic needs_tag(link_kind_e kind);
    return kind != LINK_READ;
  endfunction

  function automatic logic has_data(link_kind_e kind);
    return kind inside {LINK_WRITE, LINK_REDUCE, LINK_ATOMIC};
  endfunction

  function automatic logic data_response(link_kind_e kind);
    return kind inside {LINK_READ, LINK_ATOMIC};
  endfunction

  // shadow outbound queue, in push order
  outq_entry_t                  queue_q       [OutqDepth];
  logic        [           3:0] queue_count_q;
  logic        [           1:0] reserved_q;
  outq_entry_t                  head;
  logic        [           3:0] head_count;
  logic                         req_now;

  // shadow tag state
  tag_state_e                   write_state_q [WriteTags];
  logic                         write_atomic_q[WriteTags];
  logic                         write_payload_q[WriteTags];
  logic        [ WriteTags-1:0] write_held_q;
  logic        [     Mshrs-1:0] read_busy_q;
  logic        [     Mshrs-1:0] read_sent_q;
  logic        [     Mshrs-1:0] read_filled_q;
  logic        [ WriteTags-1:0] atomic_filled_q;

  // shadow credits
  count_t                       req_credits_q;
  count_t                       req_owed_q;
  count_t                       wd_credits_q;
  count_t                       wd_owed_q;
  count_t                       wd_messages_q;
  logic        [LinkBeatW-1:0]  wd_beat_q;
  count_t                       rsp_credits_q;
  count_t                       rsp_returnable_q;
  logic                         ack_beat_q;
  logic        [           7:0] issued_q;

  // response in progress at the L2
  logic                         rsp_active_q;
  link_tag_t                    rsp_tag_q;
  logic        [LinkBeatW-1:0]  rsp_next_q;

  // expected sends, from the state the unit sees this cycle
  logic                         expect_req_q;
  logic                         expect_wd_q;
  outq_entry_t                  expect_head_q;

  logic                         rsp_is_write;
  logic        [  LinkIdxW-1:0] rsp_index;
  logic                         rsp_last;
  logic                         req_is_write;
  logic        [  LinkIdxW-1:0] req_index;
  logic                         any_free_tag;
  count_t                       req_credits_now;
  count_t                       wd_credits_now;
  count_t                       wd_messages_now;
  logic                         fill_take;

  assign rsp_is_write = link_rsp_i.tag[LinkTagW-1];
  assign rsp_index = link_rsp_i.tag[LinkIdxW-1:0];
  assign rsp_last = link_rsp_i.kind == LINK_RSP_ACK || link_rsp_i.beat == LinkBeatW'(LinkBeats - 1);
  assign req_is_write = link_req.tag[LinkTagW-1];
  assign req_index = link_req.tag[LinkIdxW-1:0];
  assign req_now = link_req_valid;
  assign fill_take = fill_valid && fill_ready_i;

  // the request register holds the message sent last cycle, so the unit's head is one further on
  assign head = req_now ? queue_q[1] : queue_q[0];
  assign head_count = queue_count_q - 4'(req_now);
  assign req_credits_now = req_credits_q - count_t'(req_now);
  assign wd_credits_now = wd_credits_q - count_t'(link_wd_valid);
  assign wd_messages_now = wd_messages_q + count_t'(req_now && has_data(link_req.kind))
      - count_t'(link_wd_valid && link_wd_last);

  always_comb begin
    any_free_tag = 1'b0;
    for (int unsigned t = 0; t < WriteTags; t++) begin
      if (write_state_q[t] == TAG_FREE && !write_held_q[t]
          && !(req_now && req_is_write && req_index == LinkIdxW'(t))) begin
        any_free_tag = 1'b1;
      end
    end
  end

  // legal stage C and L2
  always_comb begin
    if (rst_n) begin
      // reservations at A, returned at C with at most two pushes
      assume (!a_outq_take_i || outq_avail);
      assume (!c_outq_done_i || reserved_q != '0);
      assume (!(c_push_flush_valid_i || c_push_read_valid_i) || c_outq_done_i);

      // the store path pushes writes and system releases, the MSHRs reads and system acquires
      assume (!c_push_flush_valid_i || c_push_flush_i.kind inside {LINK_WRITE, LINK_REDUCE,
                                                                   LINK_ATOMIC, LINK_SYS_REL});
      assume (!c_push_flush_valid_i || !has_data(c_push_flush_i.kind)
              || c_push_flush_i.data_src != DATA_NONE);
      assume (!c_push_read_valid_i || c_push_read_i.kind inside {LINK_READ, LINK_SYS_ACQ});

      // an MSHR index is read again only after its fill was taken
      assume (!c_push_read_valid_i || c_push_read_i.kind != LINK_READ
              || (32'(c_push_read_i.index) < Mshrs && !read_busy_q[c_push_read_i.index]));

      // the atomic unit frees the tag of a returning atomic once its fill has been taken
      assume (!tag_free_i || (32'(tag_free_index_i) < WriteTags
              && write_state_q[tag_free_index_i] == TAG_ACKED
              && !atomic_filled_q[tag_free_index_i]));

      // the store path admits an invalidate only for a tag held after an error acknowledgement
      assume (!inval_free_i || (32'(inval_free_index_i) < WriteTags
              && write_held_q[inval_free_index_i]));

      // fills are taken when offered, and the data banks free only issued lines
      assume (!fill_ready_i || fill_valid);
      assume (!d_rsp_free_i || (32'(d_rsp_line_i) <= RspLines && issued_q[d_rsp_line_i]));

      // the L2 returns only credits it owes
      assume (!link_req_credit_i || req_owed_q > 0);
      assume (!link_wd_credit_i || wd_owed_q > 0);

      // the L2 sends with a credit, one response at a time, each outstanding request answered once
      if (link_rsp_valid_i) begin
        assume (rsp_credits_q > 0);
        if (rsp_active_q) begin
          assume (link_rsp_i.tag == rsp_tag_q && link_rsp_i.kind == LINK_RSP_DATA
                  && link_rsp_i.beat == rsp_next_q);
        end else begin
          assume (link_rsp_i.beat == '0);
          if (rsp_is_write) begin
            assume (32'(rsp_index) < WriteTags && write_state_q[rsp_index] == TAG_SENT);
            assume ((link_rsp_i.kind == LINK_RSP_DATA) == write_atomic_q[rsp_index]);
          end else begin
            assume (32'(rsp_index) < Mshrs && read_sent_q[rsp_index]);
            assume (link_rsp_i.kind == LINK_RSP_DATA);
          end
        end
      end
    end
  end

  // shadow state
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < OutqDepth; e++) queue_q[e] <= '0;
      queue_count_q <= '0;
      reserved_q <= '0;
      for (int unsigned t = 0; t < WriteTags; t++) begin
        write_state_q[t]   <= TAG_FREE;
        write_atomic_q[t]  <= 1'b0;
        write_payload_q[t] <= 1'b0;
      end
      write_held_q <= '0;
      read_busy_q <= '0;
      read_sent_q <= '0;
      read_filled_q <= '0;
      atomic_filled_q <= '0;
      req_credits_q <= count_t'(ReqCredits);
      req_owed_q <= '0;
      wd_credits_q <= count_t'(WdCredits);
      wd_owed_q <= '0;
      wd_messages_q <= '0;
      wd_beat_q <= '0;
      rsp_credits_q <= count_t'(RspCredits);
      rsp_returnable_q <= '0;
      ack_beat_q <= 1'b0;
      issued_q <= '0;
      rsp_active_q <= 1'b0;
      rsp_tag_q <= '0;
      rsp_next_q <= '0;
      expect_req_q <= 1'b0;
      expect_wd_q <= 1'b0;
      expect_head_q <= '0;
    end else begin
      outq_entry_t queue[OutqDepth];
      logic [3:0] count;

      // queue: the sent message leaves, then up to two pushes in order
      for (int unsigned e = 0; e < OutqDepth; e++) queue[e] = queue_q[e];
      count = queue_count_q;
      if (req_now) begin
        for (int unsigned e = 0; e + 1 < OutqDepth; e++) queue[e] = queue[e+1];
        count = count - 1'b1;
      end
      if (c_push_flush_valid_i) begin
        queue[int'(count)] = c_push_flush_i;
        count = count + 1'b1;
      end
      if (c_push_read_valid_i) begin
        queue[int'(count)] = c_push_read_i;
        count = count + 1'b1;
      end
      for (int unsigned e = 0; e < OutqDepth; e++) queue_q[e] <= queue[e];
      queue_count_q <= count;
      reserved_q <= reserved_q + 2'(a_outq_take_i) - 2'(c_outq_done_i);

      // read tags
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (c_push_read_valid_i && c_push_read_i.kind == LINK_READ
            && c_push_read_i.index == LinkIdxW'(m)) begin
          read_busy_q[m] <= 1'b1;
        end
        if (req_now && !req_is_write && req_index == LinkIdxW'(m)) read_sent_q[m] <= 1'b1;
        if (link_rsp_valid_i && !rsp_is_write && rsp_index == LinkIdxW'(m) && rsp_last) begin
          read_sent_q[m]   <= 1'b0;
          read_filled_q[m] <= 1'b1;
        end
        if (fill_take && fill.tag == read_tag(LinkIdxW'(m))) begin
          read_busy_q[m]   <= 1'b0;
          read_filled_q[m] <= 1'b0;
        end
      end

      // write tags
      for (int unsigned t = 0; t < WriteTags; t++) begin
        if (req_now && req_is_write && req_index == LinkIdxW'(t)) begin
          write_state_q[t]   <= TAG_SENT;
          write_atomic_q[t]  <= link_req.kind == LINK_ATOMIC;
          write_payload_q[t] <= has_data(link_req.kind);
        end
        if (link_rsp_valid_i && rsp_is_write && rsp_index == LinkIdxW'(t) && rsp_last) begin
          write_state_q[t] <= TAG_RESPONDED;
          if (write_atomic_q[t]) atomic_filled_q[t] <= 1'b1;
        end
        if (ack_valid && ack_tag == write_tag(LinkIdxW'(t))) begin
          write_state_q[t] <= write_atomic_q[t] ? TAG_ACKED : TAG_FREE;
          if (ack_error && write_payload_q[t]) write_held_q[t] <= 1'b1;
        end
        if (inval_free_i && inval_free_index_i == LinkIdxW'(t)) write_held_q[t] <= 1'b0;
        if (tag_free_i && tag_free_index_i == LinkIdxW'(t)) write_state_q[t] <= TAG_FREE;
        if (fill_take && fill.tag == write_tag(LinkIdxW'(t))) atomic_filled_q[t] <= 1'b0;
      end

      // request and write-data credits
      req_credits_q <= req_credits_q - count_t'(req_now) + count_t'(link_req_credit_i);
      req_owed_q <= req_owed_q + count_t'(req_now) - count_t'(link_req_credit_i);
      wd_credits_q <= wd_credits_now + count_t'(link_wd_credit_i);
      wd_owed_q <= wd_owed_q + count_t'(link_wd_valid) - count_t'(link_wd_credit_i);
      wd_messages_q <= wd_messages_now;
      if (link_wd_valid) wd_beat_q <= link_wd_last ? '0 : wd_beat_q + 1'b1;

      // response credits: acknowledgements give theirs back at once, lines when they are freed
      rsp_credits_q <= rsp_credits_q - count_t'(link_rsp_valid_i) + count_t'(link_rsp_credit);
      rsp_returnable_q <= rsp_returnable_q - count_t'(link_rsp_credit)
          + count_t'(link_rsp_valid_i && link_rsp_i.kind == LINK_RSP_ACK)
          + (d_rsp_free_i ? count_t'(LinkBeats) : '0);
      ack_beat_q <= link_rsp_valid_i && link_rsp_i.kind == LINK_RSP_ACK;
      for (int unsigned l = 0; l < 8; l++) begin
        if (fill_take && fill.line == rsp_idx_t'(l)) issued_q[l] <= 1'b1;
        if (d_rsp_free_i && d_rsp_line_i == rsp_idx_t'(l)) issued_q[l] <= 1'b0;
      end

      if (link_rsp_valid_i) begin
        rsp_active_q <= !rsp_last;
        rsp_tag_q <= link_rsp_i.tag;
        rsp_next_q <= link_rsp_i.beat + 1'b1;
      end

      // what the unit must send next cycle
      expect_req_q <= head_count != '0 && req_credits_now > 0
          && (!needs_tag(head.kind) || any_free_tag)
          && (!has_data(head.kind) || wd_messages_now < count_t'(WdQueueDepth));
      expect_head_q <= head;
      expect_wd_q <= wd_messages_now > 0 && wd_credits_now > 0 && !wd_pending_i;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // the outbound queue sends exactly when it may, in push order
      assert (queue_count_q <= 4'(OutqDepth));
      assert (link_req_valid == expect_req_q);
      assert (!link_req_valid || link_req.kind == expect_head_q.kind);
      assert (!link_req_valid || needs_tag(link_req.kind) == req_is_write);
      assert (!link_req_valid || req_is_write || req_index == expect_head_q.index);

      // a write tag is handed out only while free
      assert (!(link_req_valid && req_is_write) || (32'(req_index) < WriteTags
              && write_state_q[req_index] == TAG_FREE && !write_held_q[req_index]));

      // each write tag is acknowledged once, after its response
      assert (!ack_valid || (ack_tag[LinkTagW-1] && 32'(ack_tag[LinkIdxW-1:0]) < WriteTags
              && write_state_q[ack_tag[LinkIdxW-1:0]] == TAG_RESPONDED));

      // each data response is offered once as a fill
      assert (!fill_valid || (fill.tag[LinkTagW-1] ? 32'(fill.tag[LinkIdxW-1:0]) < WriteTags
              && atomic_filled_q[fill.tag[LinkIdxW-1:0]] : 32'(fill.tag[LinkIdxW-1:0]) < Mshrs
              && read_filled_q[fill.tag[LinkIdxW-1:0]]));

      // request credits: never below zero, never above the grant, conserved
      assert (req_credits_q >= 0 && req_credits_q <= count_t'(ReqCredits));
      assert (!link_req_valid || req_credits_q > 0);

      // write-data credits and beats
      assert (wd_credits_q >= 0 && wd_credits_q <= count_t'(WdCredits));
      assert (!link_wd_valid || wd_credits_q > 0);
      assert (link_wd_valid == expect_wd_q);
      assert (!link_wd_valid || link_wd_last == (wd_beat_q == LinkBeatW'(LinkBeats - 1)));
      assert (wd_messages_q >= 0 && wd_messages_q <= count_t'(WdQueueDepth));

      // response credits: the L1 returns exactly what it owes, one per cycle
      assert (rsp_credits_q >= 0 && rsp_credits_q <= count_t'(RspCredits));
      assert (rsp_returnable_q >= count_t'(ack_beat_q));
      assert (link_rsp_credit == (rsp_returnable_q > count_t'(ack_beat_q)));

      // a legal L2 causes no tag or credit error
      assert (!beat_err.valid || !(beat_err.cause inside {ERR_LINK_TAG, ERR_LINK_CREDIT,
                                                         ERR_LINK_BEAT}));
      assert (!abort_err.valid);
    end
  end

  logic unused;
  assign unused = ^{wd_index, wd_src, wd_beat, wd_take, wd_done, wd_done_index, sent_valid,
                    sent_tag, sent_entry, ack_error, d_rsp_data, link_wd_data, link_wd_mask,
                    link_req.line, link_req.amo, link_req.amo_wide, wd_cmb_data_i, wd_wc_data_i,
                    wd_mask_i, link_rsp_data_i, read_busy_q};

endmodule
