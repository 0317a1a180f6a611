`include "al1_assert.svh"

module al1_top
  import al1_pkg::*;
#(
    parameter int unsigned CacheBytes = al1_cfg_pkg::CacheBytes,
    parameter int unsigned Ways = al1_cfg_pkg::Ways,
    parameter int unsigned Banks = al1_cfg_pkg::Banks,
    parameter int unsigned Mshrs = al1_cfg_pkg::Mshrs,
    parameter int unsigned Waves = al1_cfg_pkg::Waves,
    parameter int unsigned EpochW = al1_cfg_pkg::EpochW,
    parameter int unsigned CmbEntries = al1_cfg_pkg::CmbEntries,
    parameter int unsigned WcEntries = al1_cfg_pkg::WcEntries,
    parameter int unsigned LinkBytes = al1_cfg_pkg::LinkBytes,
    parameter int unsigned RspLines = al1_cfg_pkg::RspLines,
    parameter int unsigned RetSlots = al1_cfg_pkg::RetSlots,
    parameter int unsigned RetEntries = al1_cfg_pkg::RetEntries,
    parameter int unsigned WriteTags = al1_cfg_pkg::WriteTags,
    parameter int unsigned OutqDepth = al1_cfg_pkg::OutqDepth,
    parameter int unsigned ReqCredits = al1_cfg_pkg::ReqCredits,
    parameter int unsigned WdCredits = al1_cfg_pkg::WdCredits,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // front side
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    // load and returning atomic responses
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o,

    // acquire completions
    output logic acq_cpl_valid_o,
    input  logic acq_cpl_ready_i,
    output cpl_t acq_cpl_o,

    // release completions
    output logic rel_cpl_valid_o,
    input  logic rel_cpl_ready_i,
    output cpl_t rel_cpl_o,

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

    // register port
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,
    output logic                irq_o
);

  localparam int unsigned Sets = CacheBytes / LineBytes / Ways;
  localparam int unsigned LineBeats = LineSlices / Banks;
  localparam int unsigned LinkBeats = LineBytes / LinkBytes;

  // resource reservation at A
  logic mshr_avail;
  logic a_mshr_take;
  logic ret_avail;
  logic a_ret_take;
  wave_t a_ret_wave;
  lane_mask_t a_ret_lanes;
  ret_idx_t a_ret_entry;
  ret_idx_t a_ret_slot;
  logic wc_avail;
  logic a_wc_take;
  logic cmb_avail;
  logic a_cmb_take;
  logic outq_avail;
  logic a_outq_take;
  logic c_outq_done;
  logic acq_avail;
  logic a_acq_take;
  logic [MaxWaves-1:0] rel_full;
  logic a_rel_take;
  wave_t a_rel_wave;

  // internal work entering A
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic [LinkIdxW-1:0] a_fill_index;
  line_addr_t a_fill_line;
  logic store_int_valid;
  logic store_int_urgent;
  logic store_int_ready;
  int_req_t store_int;
  logic wc_int_valid;
  logic wc_int_urgent;
  logic wc_int_ready;
  int_req_t wc_int;
  logic cmb_int_valid;
  logic cmb_int_urgent;
  logic cmb_int_ready;
  int_req_t cmb_int;
  logic int_pick_cmb;
  line_addr_t mshr_fill_line;
  line_addr_t amo_fill_line;
  logic sweep_valid;
  logic sweep_urgent;
  logic sweep_ready;
  int_req_t sweep;

  // stage broadcasts
  logic t_valid;
  pipe_op_t t_op;
  logic c_valid;
  pipe_op_t c_op;
  line_data_t c_data;
  logic c_hit;
  logic c_inplace;

  // epochs
  epoch_t cur_epoch;
  epoch_t c_wave_epoch;
  logic epoch_advance;
  logic c_miss_tagged;

  // miss handling at C
  logic c_mshr_merge;
  ret_idx_t c_merge_slot;
  logic c_fill_open;
  epoch_t c_fill_epoch;
  ret_idx_t c_fill_slot;
  ret_idx_t mshr_fill_slot;
  ret_idx_t amo_ret_slot;

  // outbound queue pushes at C, flush first
  logic c_push_flush_valid;
  outq_entry_t c_push_flush;
  logic c_push_read_valid;
  outq_entry_t c_push_read;
  logic wc_push_valid;
  outq_entry_t wc_push;
  logic cmb_push_valid;
  outq_entry_t cmb_push;
  logic mshr_push_valid;
  outq_entry_t mshr_push;
  logic amo_push_valid;
  outq_entry_t amo_push;

  // data banks and return path
  data_op_t c_dop;
  rsp_idx_t d_rsp_line;
  line_data_t d_rsp_data;
  logic d_rsp_free;
  logic e_slot_valid;
  ret_idx_t e_slot;
  line_data_t e_slot_data;
  logic e_slot_error;
  logic w_amo_valid;
  logic w_amo_last;
  byte_mask_t w_amo_mask;
  line_data_t w_amo_data;

  // write data and tag events
  logic [LinkIdxW-1:0] wd_index;
  data_src_e wd_src;
  logic [LinkBeatW-1:0] wd_beat;
  logic [LinkBytes-1:0] wd_mask;
  logic wd_pending;
  logic wd_take;
  logic [LinkBits-1:0] wc_wd_data;
  logic [LinkBytes-1:0] wc_wd_mask;
  logic wc_wd_pending;
  logic [LinkBits-1:0] cmb_wd_data;
  logic [LinkBytes-1:0] cmb_wd_mask;
  logic cmb_wd_pending;
  logic wd_done;
  logic [LinkIdxW-1:0] wd_done_index;
  logic sent_valid;
  link_tag_t sent_tag;
  outq_entry_t sent_entry;
  logic ack_valid;
  link_tag_t ack_tag;
  logic ack_error;
  logic [Waves-1:0] wave_phase;
  logic [Waves-1:0] cmb_sent_waves;
  logic [Waves-1:0] cmb_sent_phases;
  logic cmb_join;
  logic amo_tag_free;
  logic [LinkIdxW-1:0] amo_tag_free_index;

  // registers, events and errors
  ctrl_t ctrl;
  err_event_t pipe_err;
  err_event_t link_err;
  err_event_t link_second_err;
  link_err_t link_abort_err;
  link_err_t link_beat_err;
  link_tag_t err_tag;
  line_addr_t mshr_err_line;
  line_addr_t amo_err_line;
  line_addr_t err_line;
  logic inval_free;
  logic [LinkIdxW-1:0] inval_free_index;
  perf_event_t pipe_perf;
  perf_event_t epoch_perf;
  perf_event_t store_perf;
  perf_event_t mshr_perf;
  perf_event_t atomic_perf;
  perf_event_t perf;

  al1_tag_pipe #(
      .Sets     (Sets),
      .Ways     (Ways),
      .Waves    (Waves),
      .EpochW   (EpochW),
      .LineBeats(LineBeats)
  ) u_tag_pipe (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .fill_valid_i      (fill_valid),
      .fill_ready_o      (fill_ready),
      .fill_i            (fill),
      .a_fill_index_o    (a_fill_index),
      .a_fill_line_i     (a_fill_line),
      .store_int_valid_i (store_int_valid),
      .store_int_urgent_i(store_int_urgent),
      .store_int_ready_o (store_int_ready),
      .store_int_i       (store_int),
      .sweep_valid_i     (sweep_valid),
      .sweep_urgent_i    (sweep_urgent),
      .sweep_ready_o     (sweep_ready),
      .sweep_i           (sweep),
      .mshr_avail_i      (mshr_avail),
      .a_mshr_take_o     (a_mshr_take),
      .ret_avail_i       (ret_avail),
      .a_ret_take_o      (a_ret_take),
      .a_ret_wave_o      (a_ret_wave),
      .a_ret_lanes_o     (a_ret_lanes),
      .a_ret_entry_i     (a_ret_entry),
      .a_ret_slot_i      (a_ret_slot),
      .wc_avail_i        (wc_avail),
      .a_wc_take_o       (a_wc_take),
      .cmb_avail_i       (cmb_avail),
      .a_cmb_take_o      (a_cmb_take),
      .outq_avail_i      (outq_avail),
      .a_outq_take_o     (a_outq_take),
      .c_outq_done_o     (c_outq_done),
      .acq_avail_i       (acq_avail),
      .a_acq_take_o      (a_acq_take),
      .rel_full_i        (rel_full),
      .a_rel_take_o      (a_rel_take),
      .a_rel_wave_o      (a_rel_wave),
      .t_valid_o         (t_valid),
      .t_op_o            (t_op),
      .c_valid_o         (c_valid),
      .c_op_o            (c_op),
      .c_data_o          (c_data),
      .c_hit_o           (c_hit),
      .c_inplace_o       (c_inplace),
      .cur_epoch_i       (cur_epoch),
      .c_wave_epoch_i    (c_wave_epoch),
      .c_fill_open_i     (c_fill_open),
      .c_fill_epoch_i    (c_fill_epoch),
      .c_fill_slot_i     (c_fill_slot),
      .c_dop_o           (c_dop),
      .err_o             (pipe_err),
      .perf_o            (pipe_perf)
  );

  al1_epoch_mgr #(
      .Sets  (Sets),
      .Waves (Waves),
      .EpochW(EpochW)
  ) u_epoch_mgr (
      .clk_i,
      .rst_ni,
      .acq_avail_o    (acq_avail),
      .a_acq_take_i   (a_acq_take),
      .t_op_i         (t_op),
      .c_valid_i      (c_valid),
      .c_op_i         (c_op),
      .c_miss_tagged_i(c_miss_tagged),
      .cur_epoch_o    (cur_epoch),
      .c_wave_epoch_o (c_wave_epoch),
      .advance_o      (epoch_advance),
      .sweep_valid_o  (sweep_valid),
      .sweep_urgent_o (sweep_urgent),
      .sweep_ready_i  (sweep_ready),
      .sweep_o        (sweep),
      .ctrl_i         (ctrl),
      .acq_cpl_valid_o,
      .acq_cpl_ready_i,
      .acq_cpl_o,
      .perf_o         (epoch_perf)
  );

  al1_mshr #(
      .Mshrs (Mshrs),
      .Waves (Waves),
      .EpochW(EpochW)
  ) u_mshr (
      .clk_i,
      .rst_ni,
      .avail_o        (mshr_avail),
      .a_take_i       (a_mshr_take),
      .a_fill_index_i (a_fill_index),
      .a_fill_line_o  (mshr_fill_line),
      .err_index_i    (err_tag[LinkIdxW-1:0]),
      .err_line_o     (mshr_err_line),
      .t_valid_i      (t_valid),
      .t_op_i         (t_op),
      .c_valid_i      (c_valid),
      .c_op_i         (c_op),
      .c_hit_i        (c_hit),
      .cur_epoch_i    (cur_epoch),
      .c_wave_epoch_i (c_wave_epoch),
      .advance_i      (epoch_advance),
      .c_merge_o      (c_mshr_merge),
      .c_merge_slot_o (c_merge_slot),
      .c_miss_tagged_o(c_miss_tagged),
      .c_fill_open_o  (c_fill_open),
      .c_fill_epoch_o (c_fill_epoch),
      .c_fill_slot_o  (mshr_fill_slot),
      .c_push_valid_o (mshr_push_valid),
      .c_push_o       (mshr_push),
      .perf_o         (mshr_perf)
  );

  al1_data_banks #(
      .Sets (Sets),
      .Ways (Ways),
      .Banks(Banks)
  ) u_data_banks (
      .clk_i,
      .rst_ni,
      .c_dop_i       (c_dop),
      .c_data_i      (c_data),
      .d_rsp_line_o  (d_rsp_line),
      .d_rsp_data_i  (d_rsp_data),
      .d_rsp_free_o  (d_rsp_free),
      .e_slot_valid_o(e_slot_valid),
      .e_slot_o      (e_slot),
      .e_slot_data_o (e_slot_data),
      .e_slot_error_o(e_slot_error),
      .w_amo_valid_o (w_amo_valid),
      .w_amo_last_o  (w_amo_last),
      .w_amo_mask_o  (w_amo_mask),
      .w_amo_data_o  (w_amo_data)
  );

  al1_ret_path #(
      .Waves     (Waves),
      .RetSlots  (RetSlots),
      .RetEntries(RetEntries),
      .Banks     (Banks)
  ) u_ret_path (
      .clk_i,
      .rst_ni,
      .avail_o       (ret_avail),
      .a_take_i      (a_ret_take),
      .a_wave_i      (a_ret_wave),
      .a_lanes_i     (a_ret_lanes),
      .a_entry_o     (a_ret_entry),
      .a_slot_o      (a_ret_slot),
      .c_valid_i     (c_valid),
      .c_op_i        (c_op),
      .c_merge_i     (c_mshr_merge),
      .c_merge_slot_i(c_merge_slot),
      .e_slot_valid_i(e_slot_valid),
      .e_slot_i      (e_slot),
      .e_slot_data_i (e_slot_data),
      .e_slot_error_i(e_slot_error),
      .rsp_valid_o,
      .rsp_ready_i,
      .rsp_o
  );

  al1_store_path #(
      .Waves     (Waves),
      .LinkBeats (LinkBeats),
      .WcEntries (WcEntries),
      .WriteTags (WriteTags),
      .LinkBytes (LinkBytes),
      .CmbEntries(CmbEntries)
  ) u_store_path (
      .clk_i,
      .rst_ni,
      .avail_o           (wc_avail),
      .a_take_i          (a_wc_take),
      .rel_full_o        (rel_full),
      .a_rel_take_i      (a_rel_take),
      .a_rel_wave_i      (a_rel_wave),
      .t_valid_i         (t_valid),
      .t_op_i            (t_op),
      .c_valid_i         (c_valid),
      .c_op_i            (c_op),
      .c_data_i          (c_data),
      .c_hit_i           (c_hit),
      .c_inplace_i       (c_inplace),
      .c_cmb_join_i      (cmb_join),
      .c_push_valid_o    (wc_push_valid),
      .c_push_o          (wc_push),
      .phase_o           (wave_phase),
      .int_valid_o       (wc_int_valid),
      .int_urgent_o      (wc_int_urgent),
      .int_ready_i       (wc_int_ready),
      .int_o             (wc_int),
      .wd_index_i        (wd_index),
      .wd_beat_i         (wd_beat),
      .wd_take_i         (wd_take && wd_src == DATA_WC),
      .wd_data_o         (wc_wd_data),
      .wd_mask_o         (wc_wd_mask),
      .wd_pending_o      (wc_wd_pending),
      .wd_done_i         (wd_done && wd_src != DATA_CMB),
      .wd_done_index_i   (wd_done_index),
      .sent_valid_i      (sent_valid),
      .sent_tag_i        (sent_tag),
      .sent_entry_i      (sent_entry),
      .ack_valid_i       (ack_valid),
      .ack_tag_i         (ack_tag),
      .ack_error_i       (ack_error),
      .inval_free_o      (inval_free),
      .inval_free_index_o(inval_free_index),
      .cmb_sent_waves_i  (cmb_sent_waves),
      .cmb_sent_phases_i (cmb_sent_phases),
      .w_amo_valid_i     (w_amo_valid),
      .w_amo_last_i      (w_amo_last),
      .w_amo_mask_i      (w_amo_mask),
      .w_amo_data_i      (w_amo_data),
      .ctrl_i            (ctrl),
      .rel_cpl_valid_o,
      .rel_cpl_ready_i,
      .rel_cpl_o,
      .perf_o            (store_perf)
  );

  al1_link #(
      .Mshrs     (Mshrs),
      .LinkBytes (LinkBytes),
      .RspLines  (RspLines),
      .WriteTags (WriteTags),
      .OutqDepth (OutqDepth),
      .ReqCredits(ReqCredits),
      .WdCredits (WdCredits)
  ) u_link (
      .clk_i,
      .rst_ni,
      .outq_avail_o        (outq_avail),
      .a_outq_take_i       (a_outq_take),
      .c_outq_done_i       (c_outq_done),
      .c_push_flush_valid_i(c_push_flush_valid),
      .c_push_flush_i      (c_push_flush),
      .c_push_read_valid_i (c_push_read_valid),
      .c_push_read_i       (c_push_read),
      .wd_index_o          (wd_index),
      .wd_src_o            (wd_src),
      .wd_beat_o           (wd_beat),
      .wd_cmb_data_i       (cmb_wd_data),
      .wd_wc_data_i        (wc_wd_data),
      .wd_mask_i           (wd_mask),
      .wd_pending_i        (wd_pending),
      .wd_take_o           (wd_take),
      .wd_done_o           (wd_done),
      .wd_done_index_o     (wd_done_index),
      .sent_valid_o        (sent_valid),
      .sent_tag_o          (sent_tag),
      .sent_entry_o        (sent_entry),
      .ack_valid_o         (ack_valid),
      .ack_tag_o           (ack_tag),
      .ack_error_o         (ack_error),
      .tag_free_i          (amo_tag_free),
      .tag_free_index_i    (amo_tag_free_index),
      .inval_free_i        (inval_free),
      .inval_free_index_i  (inval_free_index),
      .fill_valid_o        (fill_valid),
      .fill_ready_i        (fill_ready),
      .fill_o              (fill),
      .d_rsp_line_i        (d_rsp_line),
      .d_rsp_data_o        (d_rsp_data),
      .d_rsp_free_i        (d_rsp_free),
      .link_req_valid_o,
      .link_req_o,
      .link_req_credit_i,
      .link_wd_valid_o,
      .link_wd_data_o,
      .link_wd_mask_o,
      .link_wd_last_o,
      .link_wd_credit_i,
      .link_rsp_valid_i,
      .link_rsp_i,
      .link_rsp_data_i,
      .link_rsp_credit_o,
      .abort_err_o         (link_abort_err),
      .beat_err_o          (link_beat_err)
  );

  al1_atomic #(
      .Waves     (Waves),
      .CmbEntries(CmbEntries),
      .WriteTags (WriteTags),
      .LinkBytes (LinkBytes)
  ) u_atomic (
      .clk_i,
      .rst_ni,
      .avail_o           (cmb_avail),
      .a_take_i          (a_cmb_take),
      .t_valid_i         (t_valid),
      .t_op_i            (t_op),
      .c_valid_i         (c_valid),
      .c_op_i            (c_op),
      .c_data_i          (c_data),
      .c_inplace_i       (c_inplace),
      .phase_i           (wave_phase),
      .c_push_valid_o    (cmb_push_valid),
      .c_push_o          (cmb_push),
      .c_amo_push_valid_o(amo_push_valid),
      .c_amo_push_o      (amo_push),
      .c_join_o          (cmb_join),
      .int_valid_o       (cmb_int_valid),
      .int_urgent_o      (cmb_int_urgent),
      .int_ready_i       (cmb_int_ready),
      .int_o             (cmb_int),
      .wd_index_i        (wd_index),
      .wd_beat_i         (wd_beat),
      .wd_data_o         (cmb_wd_data),
      .wd_mask_o         (cmb_wd_mask),
      .wd_pending_o      (cmb_wd_pending),
      .wd_take_i         (wd_take && wd_src == DATA_CMB),
      .sent_valid_i      (sent_valid),
      .sent_tag_i        (sent_tag),
      .sent_entry_i      (sent_entry),
      .sent_waves_o      (cmb_sent_waves),
      .sent_phases_o     (cmb_sent_phases),
      .a_ret_tag_i       (a_fill_index),
      .a_ret_line_o      (amo_fill_line),
      .err_tag_i         (err_tag[LinkIdxW-1:0]),
      .err_line_o        (amo_err_line),
      .c_ret_slot_o      (amo_ret_slot),
      .tag_free_o        (amo_tag_free),
      .tag_free_index_o  (amo_tag_free_index),
      .ctrl_i            (ctrl),
      .perf_o            (atomic_perf)
  );

  // fills and returning atomics share the fill port
  assign a_fill_line = fill.tag[LinkTagW-1] ? amo_fill_line : mshr_fill_line;
  assign c_fill_slot = c_op.src == SRC_AMORET ? amo_ret_slot : mshr_fill_slot;

  // at most one unpushed entry per line, so one buffer pushes on the flush port at a time
  assign c_push_flush_valid = wc_push_valid || cmb_push_valid;
  assign c_push_flush = cmb_push_valid ? cmb_push : wc_push;
  assign c_push_read_valid = mshr_push_valid || amo_push_valid;
  assign c_push_read = amo_push_valid ? amo_push : mshr_push;

  // write data by source
  assign wd_mask = wd_src == DATA_CMB ? cmb_wd_mask : wc_wd_mask;
  assign wd_pending = wd_src == DATA_CMB ? cmb_wd_pending : wc_wd_pending;

  // internal work, the store path first unless only the combining drain is urgent
  assign int_pick_cmb = cmb_int_valid && (!wc_int_valid || (cmb_int_urgent && !wc_int_urgent));
  assign store_int_valid = wc_int_valid || cmb_int_valid;
  assign store_int_urgent = int_pick_cmb ? cmb_int_urgent : wc_int_urgent;
  assign store_int = int_pick_cmb ? cmb_int : wc_int;
  assign wc_int_ready = store_int_ready && !int_pick_cmb;
  assign cmb_int_ready = store_int_ready && int_pick_cmb;

  // Link errors name a tag, and the line is looked up one cycle after the beat, while the MSHR
  // or atomic tag is still held. When a cut-off response and the beat that cut it off both
  // report, the cut-off is recorded first and only the status bit of the beat is set.
  assign err_tag = link_abort_err.valid ? link_abort_err.tag : link_beat_err.tag;
  assign err_line = err_tag[LinkTagW-1] ? amo_err_line : mshr_err_line;

  always_comb begin
    link_second_err = '0;
    if (link_abort_err.valid) begin
      link_err = '{
          valid: 1'b1,
          cause: link_abort_err.cause,
          line: link_abort_err.located ? err_line : '0
      };
      link_second_err = '{valid: link_beat_err.valid, cause: link_beat_err.cause, line: '0};
    end else begin
      link_err = '{
          valid: link_beat_err.valid,
          cause: link_beat_err.cause,
          line: link_beat_err.located ? err_line : '0
      };
    end
  end

  // counted events
  always_comb begin
    perf = pipe_perf | epoch_perf | store_perf | mshr_perf | atomic_perf;
  end

  al1_regs #(
      .CacheBytes(CacheBytes),
      .Ways      (Ways),
      .Banks     (Banks),
      .Mshrs     (Mshrs),
      .Waves     (Waves),
      .EpochW    (EpochW),
      .CmbEntries(CmbEntries),
      .WcEntries (WcEntries),
      .LinkBytes (LinkBytes)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_prdata_o,
      .apb_pready_o,
      .apb_pslverr_o,
      .pipe_err_i       (pipe_err),
      .link_err_i       (link_err),
      .link_second_err_i(link_second_err),
      .perf_i           (perf),
      .ctrl_o           (ctrl),
      .irq_o
  );

  `AL1_ASSERT_INIT(SetsPowerOfTwo, (Sets & (Sets - 1)) == 0 && Sets <= MaxSets)
  `AL1_ASSERT_INIT(WaysInRange, Ways >= 2 && Ways <= MaxWays)
  `AL1_ASSERT_INIT(MshrsInRange, Mshrs >= 4 && Mshrs <= MaxMshrs)
  `AL1_ASSERT_INIT(WavesInRange, Waves >= 2 && Waves <= MaxWaves)
  `AL1_ASSERT_INIT(EpochInRange, EpochW >= 4 && EpochW <= MaxEpochW)
  `AL1_ASSERT_INIT(BanksLegal, Banks == 2 || Banks == 4)
  `AL1_ASSERT_INIT(LinkLegal, LinkBytes == 32 || LinkBytes == 64)

  `AL1_ASSERT_NEVER(OneFlushPush, wc_push_valid && cmb_push_valid)
  `AL1_ASSERT_NEVER(OneReadPush, mshr_push_valid && amo_push_valid)
  `AL1_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `AL1_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `AL1_ASSERT_KNOWN(LinkReqValidKnown, link_req_valid_o)
  `AL1_ASSERT_KNOWN(LinkWdValidKnown, link_wd_valid_o)

endmodule
