`include "al1_assert.svh"

module al1_atomic
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned DrainPatience = 16,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // entry reservation at A
    output logic avail_o,
    input  logic a_take_i,

    // stage T lookup
    input logic     t_valid_i,
    input pipe_op_t t_op_i,

    // stage C
    input  logic                    c_valid_i,
    input  pipe_op_t                c_op_i,
    input  line_data_t              c_data_i,
    input  logic                    c_inplace_i,
    input  logic        [Waves-1:0] phase_i,
    output logic                    c_push_valid_o,
    output outq_entry_t             c_push_o,
    output logic                    c_amo_push_valid_o,
    output outq_entry_t             c_amo_push_o,
    output logic                    c_join_o,

    // combining drain offered to A
    output logic     int_valid_o,
    output logic     int_urgent_o,
    input  logic     int_ready_i,
    output int_req_t int_o,

    // write data read by the link
    input  logic [ LinkIdxW-1:0] wd_index_i,
    input  logic [LinkBeatW-1:0] wd_beat_i,
    output logic [ LinkBits-1:0] wd_data_o,
    output logic [LinkBytes-1:0] wd_mask_o,
    output logic                 wd_pending_o,
    input  logic                 wd_take_i,

    // link tag events
    input  logic                    sent_valid_i,
    input  link_tag_t               sent_tag_i,
    input  outq_entry_t             sent_entry_i,
    output logic        [Waves-1:0] sent_waves_o,
    output logic        [Waves-1:0] sent_phases_o,

    // returning atomics coming back through A
    input  logic       [LinkIdxW-1:0] a_ret_tag_i,
    output line_addr_t                a_ret_line_o,
    input  logic       [LinkIdxW-1:0] err_tag_i,
    output line_addr_t                err_line_o,
    output ret_idx_t                  c_ret_slot_o,
    output logic                      tag_free_o,
    output logic       [LinkIdxW-1:0] tag_free_index_o,

    input ctrl_t ctrl_i,

    output perf_event_t perf_o
);

  localparam int unsigned EntryW = CmbEntries > 1 ? $clog2(CmbEntries) : 1;

  logic                        acc_start;
  logic       [    EntryW-1:0] acc_entry;
  byte_mask_t                  acc_prior;
  logic       [CmbEntries-1:0] acc_pending;
  logic       [    EntryW-1:0] acc_read_index;
  line_data_t                  acc_read_data;
  amo_e                        alu_amo;
  logic                        alu_wide;
  byte_mask_t                  alu_mask;
  byte_mask_t                  alu_prior;
  line_data_t                  alu_old;
  line_data_t                  alu_operand;
  line_data_t                  alu_result;
  logic                        acc_write_valid;
  logic       [    EntryW-1:0] acc_write_index;
  logic       [    EntryW-1:0] wd_entry;

  // entry control and returning-atomic tags
  al1_cmb_ctrl #(
      .Waves        (Waves),
      .CmbEntries   (CmbEntries),
      .WriteTags    (WriteTags),
      .LinkBytes    (LinkBytes),
      .DrainPatience(DrainPatience)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .avail_o           (avail_o),
      .a_take_i          (a_take_i),
      .t_valid_i         (t_valid_i),
      .t_op_i            (t_op_i),
      .c_valid_i         (c_valid_i),
      .c_op_i            (c_op_i),
      .c_inplace_i       (c_inplace_i),
      .phase_i           (phase_i),
      .c_push_valid_o    (c_push_valid_o),
      .c_push_o          (c_push_o),
      .c_amo_push_valid_o(c_amo_push_valid_o),
      .c_amo_push_o      (c_amo_push_o),
      .c_join_o          (c_join_o),
      .acc_start_o       (acc_start),
      .acc_entry_o       (acc_entry),
      .acc_prior_o       (acc_prior),
      .acc_pending_i     (acc_pending),
      .int_valid_o       (int_valid_o),
      .int_urgent_o      (int_urgent_o),
      .int_ready_i       (int_ready_i),
      .int_o             (int_o),
      .wd_index_i        (wd_index_i),
      .wd_beat_i         (wd_beat_i),
      .wd_entry_o        (wd_entry),
      .wd_mask_o         (wd_mask_o),
      .wd_pending_o      (wd_pending_o),
      .wd_take_i         (wd_take_i),
      .sent_valid_i      (sent_valid_i),
      .sent_tag_i        (sent_tag_i),
      .sent_entry_i      (sent_entry_i),
      .sent_waves_o      (sent_waves_o),
      .sent_phases_o     (sent_phases_o),
      .a_ret_tag_i       (a_ret_tag_i),
      .a_ret_line_o      (a_ret_line_o),
      .err_tag_i         (err_tag_i),
      .err_line_o        (err_line_o),
      .c_ret_slot_o      (c_ret_slot_o),
      .tag_free_o        (tag_free_o),
      .tag_free_index_o  (tag_free_index_o),
      .ctrl_i            (ctrl_i),
      .perf_o            (perf_o)
  );

  // accumulate stage
  al1_cmb_accum #(
      .CmbEntries(CmbEntries)
  ) u_accum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (acc_start),
      .entry_i      (acc_entry),
      .amo_i        (c_op_i.amo),
      .wide_i       (c_op_i.amo_wide),
      .mask_i       (c_op_i.mask),
      .prior_i      (acc_prior),
      .operand_i    (c_data_i),
      .read_index_o (acc_read_index),
      .read_data_i  (acc_read_data),
      .e_amo_o      (alu_amo),
      .e_wide_o     (alu_wide),
      .e_mask_o     (alu_mask),
      .e_prior_o    (alu_prior),
      .e_old_o      (alu_old),
      .e_operand_o  (alu_operand),
      .e_result_i   (alu_result),
      .write_valid_o(acc_write_valid),
      .write_index_o(acc_write_index),
      .pending_o    (acc_pending)
  );

  // lane ALU across the line
  al1_amo_alu #(
      .Bytes(LineBytes)
  ) u_alu (
      .amo_i    (alu_amo),
      .wide_i   (alu_wide),
      .mask_i   (alu_mask),
      .prior_i  (alu_prior),
      .old_i    (alu_old),
      .operand_i(alu_operand),
      .result_o (alu_result)
  );

  // entry data
  al1_cmb_data #(
      .CmbEntries(CmbEntries),
      .LinkBytes (LinkBytes)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .acc_index_i  (acc_read_index),
      .acc_data_o   (acc_read_data),
      .write_valid_i(acc_write_valid),
      .write_index_i(acc_write_index),
      .write_data_i (alu_result),
      .wd_entry_i   (wd_entry),
      .wd_beat_i    (wd_beat_i),
      .wd_take_i    (wd_take_i),
      .wd_data_o    (wd_data_o)
  );

  `AL1_ASSERT_KNOWN(AccStartKnown, acc_start)
  `AL1_ASSERT_KNOWN(WdPendingKnown, wd_pending_o)

endmodule
