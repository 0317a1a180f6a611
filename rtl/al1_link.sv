`include "al1_assert.svh"

module al1_link
  import al1_pkg::*;
#(
    parameter int unsigned Mshrs = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned RspLines = 6,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned OutqDepth = 16,
    parameter int unsigned ReqCredits = 8,
    parameter int unsigned WdCredits = 8,
    parameter int unsigned WdQueueDepth = 4,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // outbound queue reservations and pushes
    output logic        outq_avail_o,
    input  logic        a_outq_take_i,
    input  logic        c_outq_done_i,
    input  logic        c_push_flush_valid_i,
    input  outq_entry_t c_push_flush_i,
    input  logic        c_push_read_valid_i,
    input  outq_entry_t c_push_read_i,

    // write data read from its buffer, the store path's data in the cycle after the take
    output logic      [ LinkIdxW-1:0] wd_index_o,
    output data_src_e                 wd_src_o,
    output logic      [LinkBeatW-1:0] wd_beat_o,
    input  logic      [ LinkBits-1:0] wd_cmb_data_i,
    input  logic      [ LinkBits-1:0] wd_wc_data_i,
    input  logic      [LinkBytes-1:0] wd_mask_i,
    input  logic                      wd_pending_i,
    output logic                      wd_take_o,
    output logic                      wd_done_o,
    output logic      [ LinkIdxW-1:0] wd_done_index_o,

    // write tag events
    output logic        sent_valid_o,
    output link_tag_t   sent_tag_o,
    output outq_entry_t sent_entry_o,
    output logic        ack_valid_o,
    output link_tag_t   ack_tag_o,
    output logic        ack_error_o,

    // write tag of a returning atomic whose old line has passed C
    input logic                tag_free_i,
    input logic [LinkIdxW-1:0] tag_free_index_i,

    // write tag of a failed write whose invalidate has been admitted at A
    input logic                inval_free_i,
    input logic [LinkIdxW-1:0] inval_free_index_i,

    // fills
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_t      fill_o,
    input  rsp_idx_t   d_rsp_line_i,
    output line_data_t d_rsp_data_o,
    input  logic       d_rsp_free_i,

    // link request channel
    output logic      link_req_valid_o,
    output link_req_t link_req_o,
    input  logic      link_req_credit_i,

    // link write-data channel
    output logic                 link_wd_valid_o,
    output logic [ LinkBits-1:0] link_wd_data_o,
    output logic [LinkBytes-1:0] link_wd_mask_o,
    output logic                 link_wd_last_o,
    input  logic                 link_wd_credit_i,

    // link response channel
    input  logic                     link_rsp_valid_i,
    input  link_rsp_t                link_rsp_i,
    input  logic      [LinkBits-1:0] link_rsp_data_i,
    output logic                     link_rsp_credit_o,

    output link_err_t abort_err_o,
    output link_err_t beat_err_o
);

  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned ReqCreditW = $clog2(ReqCredits + 1);
  localparam int unsigned WdCreditW = $clog2(WdCredits + 1);
  localparam int unsigned TagSpace = 1 << LinkIdxW;

  // outbound queue head
  logic                                   head_valid;
  outq_entry_t                            head;
  logic                                   head_needs_tag;
  logic                                   head_has_data;
  logic                                   send;

  // request credits
  logic        [          ReqCreditW-1:0] req_credits_q;
  logic        [          ReqCreditW-1:0] req_credits_d;

  // tag state
  logic        [               Mshrs-1:0] read_out_q;
  logic        [           WriteTags-1:0] write_busy_q;
  logic        [           WriteTags-1:0] write_wait_q;
  logic        [           WriteTags-1:0] write_data_q;
  logic        [           WriteTags-1:0] write_payload_q;
  logic        [           WriteTags-1:0] write_hold_q;
  logic                                   write_free;
  logic        [            LinkIdxW-1:0] write_free_index;
  link_tag_t                              send_tag;
  logic                                   rsp_done;
  link_tag_t                              rsp_done_tag;
  logic                                   rsp_abort;
  link_tag_t                              rsp_abort_tag;
  logic        [            TagSpace-1:0] read_out_all;
  logic        [            TagSpace-1:0] write_busy_all;
  logic        [            TagSpace-1:0] write_wait_all;
  logic        [            TagSpace-1:0] write_data_all;
  logic        [            TagSpace-1:0] write_payload_all;
  logic        [            TagSpace-1:0] write_hold_all;

  // write data
  logic        [            LinkIdxW-1:0] wd_head_q;
  data_src_e                              wd_head_src_q;
  logic                                   wd_head_valid_q;
  logic                                   wd_push;
  logic                                   wd_pop;
  logic                                   wd_head_load;
  logic                                   wd_queue_push;
  logic                                   wd_queue_pop;
  logic                                   wd_queue_full;
  logic                                   wd_queue_empty;
  logic        [            LinkIdxW-1:0] wd_queue_head;
  data_src_e                              wd_queue_head_src;
  logic        [$clog2(WdQueueDepth)-1:0] wd_count_unused;
  logic                                   wd_full;
  logic                                   wd_empty;
  logic                                   wd_send;
  logic                                   wd_last;
  logic        [           LinkBeatW-1:0] wd_beat_q;
  logic        [           WdCreditW-1:0] wd_credits_q;
  logic        [           WdCreditW-1:0] wd_credits_d;
  logic                                   wd_from_wc_q;
  logic        [            LinkBits-1:0] wd_cmb_data_q;

  al1_outq #(
      .Depth(OutqDepth)
  ) u_outq (
      .clk_i,
      .rst_ni,
      .avail_o           (outq_avail_o),
      .take_i            (a_outq_take_i),
      .done_i            (c_outq_done_i),
      .push_flush_valid_i(c_push_flush_valid_i),
      .push_flush_i      (c_push_flush_i),
      .push_read_valid_i (c_push_read_valid_i),
      .push_read_i       (c_push_read_i),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .pop_i             (send)
  );

  // lowest free write tag
  always_comb begin
    write_free = 1'b0;
    write_free_index = '0;
    for (int unsigned t = 0; t < WriteTags; t++) begin
      if (!write_free && !write_busy_q[t] && !write_hold_q[t]) begin
        write_free = 1'b1;
        write_free_index = LinkIdxW'(t);
      end
    end
  end

  // request channel
  always_comb begin
    head_needs_tag = head.kind != LINK_READ;
    head_has_data = head.kind inside {LINK_WRITE, LINK_REDUCE, LINK_ATOMIC};
    send = head_valid && req_credits_q != '0 && (!head_needs_tag || write_free)
        && (!head_has_data || !wd_full);
    send_tag = head_needs_tag ? write_tag(write_free_index) : read_tag(head.index);
    req_credits_d = req_credits_q + ReqCreditW'(link_req_credit_i) - ReqCreditW'(send);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q    <= ReqCreditW'(ReqCredits);
      link_req_valid_o <= 1'b0;
      sent_valid_o     <= 1'b0;
    end else begin
      req_credits_q    <= req_credits_d;
      link_req_valid_o <= send;
      sent_valid_o     <= send && head_needs_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      link_req_o.kind     <= head.kind;
      link_req_o.tag      <= send_tag;
      link_req_o.line     <= head.line;
      link_req_o.amo      <= head.amo;
      link_req_o.amo_wide <= head.amo_wide;
      sent_tag_o          <= send_tag;
      sent_entry_o        <= head;
    end
  end

  // outstanding tags
  //
  // A write tag stays busy until its acknowledgement has been reported to the write tracking,
  // or for a returning atomic until its old line has passed C. A write, reduction or atomic
  // acknowledged with an error also holds its tag until the invalidate of its line is admitted
  // at A, so the invalidate queue never holds more entries than there are write tags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q      <= '0;
      write_busy_q    <= '0;
      write_wait_q    <= '0;
      write_data_q    <= '0;
      write_payload_q <= '0;
      write_hold_q    <= '0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (rsp_done && rsp_done_tag == read_tag(LinkIdxW'(m))) read_out_q[m] <= 1'b0;
        if (rsp_abort && rsp_abort_tag == read_tag(LinkIdxW'(m))) read_out_q[m] <= 1'b0;
        if (send && head.kind == LINK_READ && head.index == LinkIdxW'(m)) read_out_q[m] <= 1'b1;
      end
      for (int unsigned t = 0; t < WriteTags; t++) begin
        if (rsp_done && rsp_done_tag == write_tag(LinkIdxW'(t))) write_wait_q[t] <= 1'b0;
        if (rsp_abort && rsp_abort_tag == write_tag(LinkIdxW'(t))) write_wait_q[t] <= 1'b0;
        if (ack_valid_o && ack_tag_o == write_tag(LinkIdxW'(t))) begin
          if (!write_data_q[t]) write_busy_q[t] <= 1'b0;
          if (ack_error_o && write_payload_q[t]) write_hold_q[t] <= 1'b1;
        end
        if (tag_free_i && tag_free_index_i == LinkIdxW'(t)) write_busy_q[t] <= 1'b0;
        if (inval_free_i && inval_free_index_i == LinkIdxW'(t)) write_hold_q[t] <= 1'b0;
        if (send && head_needs_tag && write_free_index == LinkIdxW'(t)) begin
          write_busy_q[t]    <= 1'b1;
          write_wait_q[t]    <= 1'b1;
          write_data_q[t]    <= head.kind == LINK_ATOMIC;
          write_payload_q[t] <= head_has_data;
        end
      end
    end
  end

  // Write-data queue in request order. Its head is kept in flops, because the entry it names is
  // looked up for pending data and freed in the cycle of the last beat.
  assign wd_push = send && head_has_data;
  assign wd_pop = wd_send && wd_last;
  assign wd_head_load = !wd_head_valid_q || wd_pop;
  assign wd_queue_pop = wd_head_load && !wd_queue_empty;
  assign wd_queue_push = wd_push && !(wd_head_load && wd_queue_empty);
  assign wd_full = wd_head_valid_q && wd_queue_full;
  assign wd_empty = !wd_head_valid_q;

  al1_fifo #(
      .Depth(WdQueueDepth - 1),
      .Width(LinkIdxW + $bits(data_src_e))
  ) u_wd_queue (
      .clk_i,
      .rst_ni,
      .push_i (wd_queue_push),
      .data_i ({head.data_src, head.index}),
      .full_o (wd_queue_full),
      .pop_i  (wd_queue_pop),
      .data_o ({wd_queue_head_src, wd_queue_head}),
      .empty_o(wd_queue_empty),
      .count_o(wd_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_head_valid_q <= 1'b0;
    end else if (wd_head_load) begin
      wd_head_valid_q <= wd_queue_pop || wd_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wd_queue_pop) begin
      wd_head_q     <= wd_queue_head;
      wd_head_src_q <= wd_queue_head_src;
    end else if (wd_head_load && wd_push) begin
      wd_head_q     <= head.index;
      wd_head_src_q <= head.data_src;
    end
  end

  // write-data beats, held while the entry's data is still being computed
  assign wd_send = !wd_empty && wd_credits_q != '0 && !wd_pending_i;
  assign wd_last = wd_beat_q == LinkBeatW'(LinkBeats - 1);
  assign wd_index_o = wd_head_q;
  assign wd_src_o = wd_head_src_q;
  assign wd_take_o = wd_send;
  assign wd_beat_o = wd_beat_q;
  assign wd_done_o = wd_send && wd_last;
  assign wd_done_index_o = wd_head_q;
  assign wd_credits_d = wd_credits_q + WdCreditW'(link_wd_credit_i) - WdCreditW'(wd_send);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_beat_q       <= '0;
      wd_credits_q    <= WdCreditW'(WdCredits);
      link_wd_valid_o <= 1'b0;
    end else begin
      if (wd_send) wd_beat_q <= wd_last ? '0 : wd_beat_q + 1'b1;
      wd_credits_q    <= wd_credits_d;
      link_wd_valid_o <= wd_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wd_send) begin
      wd_from_wc_q   <= wd_head_src_q == DATA_WC;
      link_wd_mask_o <= wd_mask_i;
      link_wd_last_o <= wd_last;
    end
    if (wd_send && wd_head_src_q == DATA_CMB) wd_cmb_data_q <= wd_cmb_data_i;
  end

  // A store path beat goes out straight from its RAM, whose read takes the place of the
  // output register.
  assign link_wd_data_o    = wd_from_wc_q ? wd_wc_data_i : wd_cmb_data_q;

  assign read_out_all      = TagSpace'(read_out_q);
  assign write_busy_all    = TagSpace'(write_busy_q);
  assign write_wait_all    = TagSpace'(write_wait_q);
  assign write_data_all    = TagSpace'(write_data_q);
  assign write_payload_all = TagSpace'(write_payload_q);
  assign write_hold_all    = TagSpace'(write_hold_q);

  // response channel
  al1_rsp_buf #(
      .Mshrs(Mshrs),
      .WriteTags(WriteTags),
      .LinkBytes(LinkBytes),
      .RspLines(RspLines)
  ) u_rsp_buf (
      .clk_i,
      .rst_ni,
      .read_out_i     (read_out_q),
      .write_wait_i   (write_wait_q),
      .write_data_i   (write_data_q),
      .req_valid_i    (link_req_valid_o),
      .req_tag_i      (link_req_o.tag),
      .rsp_done_o     (rsp_done),
      .rsp_done_tag_o (rsp_done_tag),
      .rsp_abort_o    (rsp_abort),
      .rsp_abort_tag_o(rsp_abort_tag),
      .ack_valid_o,
      .ack_tag_o,
      .ack_error_o,
      .fill_valid_o,
      .fill_ready_i,
      .fill_o,
      .d_rsp_line_i,
      .d_rsp_data_o,
      .d_rsp_free_i,
      .link_rsp_valid_i,
      .link_rsp_i,
      .link_rsp_data_i,
      .link_rsp_credit_o,
      .abort_err_o,
      .beat_err_o
  );

  `AL1_ASSERT_INIT(TagsFitIndex, Mshrs <= TagSpace && WriteTags <= TagSpace)
  `AL1_ASSERT_INIT(CreditsNonZero, ReqCredits >= 1 && WdCredits >= 1)

  // request side
  `AL1_ASSERT_KNOWN(ReqCreditKnown, link_req_credit_i)
  `AL1_ASSERT_KNOWN(WdCreditKnown, link_wd_credit_i)
  `AL1_ASSERT(ReqCreditsBounded, req_credits_q <= ReqCreditW'(ReqCredits))
  `AL1_ASSERT(WdCreditsBounded, wd_credits_q <= WdCreditW'(WdCredits))
  `AL1_ASSERT(ReqCreditReturnedOnce,
              link_req_credit_i |-> req_credits_q < ReqCreditW'(ReqCredits) || send)
  `AL1_ASSERT(WdCreditReturnedOnce,
              link_wd_credit_i |-> wd_credits_q < WdCreditW'(WdCredits) || wd_send)
  `AL1_ASSERT(ReadIndexInRange, send && head.kind == LINK_READ |-> 32'(head.index) < Mshrs)
  `AL1_ASSERT(ReadTagNotReused, send && head.kind == LINK_READ |-> !read_out_all[head.index])
  `AL1_ASSERT(
      HeadKindLegal,
      head_valid |-> head.kind inside {LINK_READ, LINK_WRITE, LINK_REDUCE, LINK_ATOMIC, LINK_SYS_ACQ, LINK_SYS_REL})
  `AL1_ASSERT(DataSourceGiven, send && head_has_data |-> head.data_src != DATA_NONE)
  `AL1_ASSERT(
      DoneOfWaitingTag,
      rsp_done |-> (rsp_done_tag[LinkTagW-1] ? write_wait_all[rsp_done_tag[LinkIdxW-1:0]] : read_out_all[rsp_done_tag[LinkIdxW-1:0]]))
  `AL1_ASSERT(
      AbortOfWaitingTag,
      rsp_abort |-> (rsp_abort_tag[LinkTagW-1] ? write_wait_all[rsp_abort_tag[LinkIdxW-1:0]] : read_out_all[rsp_abort_tag[LinkIdxW-1:0]]))
  `AL1_ASSERT(AckOfBusyTag,
              ack_valid_o |-> ack_tag_o[LinkTagW-1] && write_busy_all[ack_tag_o[LinkIdxW-1:0]])
  `AL1_ASSERT(
      TagFreeOfAtomic,
      tag_free_i |-> 32'(tag_free_index_i) < WriteTags && write_busy_all[tag_free_index_i] && write_data_all[tag_free_index_i] && !write_wait_all[tag_free_index_i])
  `AL1_ASSERT(
      InvalFreeOfHeld,
      inval_free_i |-> 32'(inval_free_index_i) < WriteTags && write_hold_all[inval_free_index_i])
  `AL1_ASSERT_NEVER(
      HoldTwice,
      ack_valid_o && ack_error_o && write_payload_all[ack_tag_o[LinkIdxW-1:0]] && write_hold_all[ack_tag_o[LinkIdxW-1:0]])
  `AL1_ASSERT(WaitImpliesBusy, (write_wait_q & ~write_busy_q) == '0)
  `AL1_ASSERT_NEVER(TagFreeTwice, tag_free_i && ack_valid_o && ack_tag_o == write_tag(
                    tag_free_index_i) && !write_data_all[tag_free_index_i])
  `AL1_ASSERT(
      WriteTagHandedOnce,
      send && head_needs_tag |-> !write_busy_all[write_free_index] && !write_hold_all[write_free_index])

`ifndef SYNTHESIS
  // write tags handed out less those acknowledged or freed, against the busy bits
  logic [LinkIdxW:0] write_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q <= '0;
    end else begin
      write_held_q <= write_held_q + (LinkIdxW + 1)'(send && head_needs_tag)
          - (LinkIdxW + 1)'(ack_valid_o && !write_data_all[ack_tag_o[LinkIdxW-1:0]])
          - (LinkIdxW + 1)'(tag_free_i);
    end
  end

  `AL1_ASSERT(WriteTagsConserved, 32'(write_held_q) == $countones(write_busy_q))
`endif

  `AL1_ASSERT(WdBeatKnown, link_wd_valid_o |-> !$isunknown({link_wd_mask_o, link_wd_last_o}))
  `AL1_ASSERT(ReqKnown, link_req_valid_o |-> !$isunknown(link_req_o))

endmodule
