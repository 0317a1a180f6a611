module tag_holder_harness
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 2,
    parameter int unsigned Ways = 2,
    parameter int unsigned EpochW = 4,
    parameter int unsigned LineBeats = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      req_valid_i,
    input req_t                      req_i,
    input logic                      fill_valid_i,
    input fill_t                     fill_i,
    input line_addr_t                a_fill_line_i,
    input logic                      store_int_valid_i,
    input logic                      store_int_urgent_i,
    input int_req_t                  store_int_i,
    input logic                      sweep_valid_i,
    input logic                      sweep_urgent_i,
    input int_req_t                  sweep_i,
    input logic                      mshr_avail_i,
    input logic                      ret_avail_i,
    input ret_idx_t                  a_ret_entry_i,
    input ret_idx_t                  a_ret_slot_i,
    input logic                      wc_avail_i,
    input logic                      cmb_avail_i,
    input logic                      outq_avail_i,
    input logic                      acq_avail_i,
    input logic       [MaxWaves-1:0] rel_full_i,
    input logic                      advance_i,
    input epoch_t                    c_wave_epoch_i,
    input logic                      c_fill_open_i,
    input epoch_t                    c_fill_epoch_i,
    input ret_idx_t                  c_fill_slot_i
);

  localparam int unsigned Waves = 2;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned TagW = LineAddrW - SetBits;
  localparam int unsigned RetireAge = 1 << (EpochW - 2);
  localparam int unsigned LineSelW = SetBits + 2;

  typedef logic [EpochW-1:0] age_t;

  // current epoch, one step per advance
  age_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_q <= '0;
    else epoch_q <= epoch_q + age_t'(advance_i);
  end

  logic                       req_ready;
  logic                       fill_ready;
  logic        [LinkIdxW-1:0] a_fill_index;
  logic                       store_int_ready;
  logic                       sweep_ready;
  logic                       a_mshr_take;
  logic                       a_ret_take;
  wave_t                      a_ret_wave;
  lane_mask_t                 a_ret_lanes;
  logic                       a_wc_take;
  logic                       a_cmb_take;
  logic                       a_outq_take;
  logic                       c_outq_done;
  logic                       a_acq_take;
  logic                       a_rel_take;
  wave_t                      a_rel_wave;
  logic                       t_valid;
  pipe_op_t                   t_op;
  logic                       c_valid;
  pipe_op_t                   c_op;
  line_data_t                 c_data;
  logic                       c_hit;
  logic                       c_inplace;
  data_op_t                   c_dop;
  err_event_t                 err;
  perf_event_t                perf;

  al1_tag_pipe #(
      .Sets     (Sets),
      .Ways     (Ways),
      .Waves    (Waves),
      .EpochW   (EpochW),
      .LineBeats(LineBeats)
  ) u_tag (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o      (req_ready),
      .req_i,
      .fill_valid_i,
      .fill_ready_o     (fill_ready),
      .fill_i,
      .a_fill_index_o   (a_fill_index),
      .a_fill_line_i,
      .store_int_valid_i,
      .store_int_urgent_i,
      .store_int_ready_o(store_int_ready),
      .store_int_i,
      .sweep_valid_i,
      .sweep_urgent_i,
      .sweep_ready_o    (sweep_ready),
      .sweep_i,
      .mshr_avail_i,
      .a_mshr_take_o    (a_mshr_take),
      .ret_avail_i,
      .a_ret_take_o     (a_ret_take),
      .a_ret_wave_o     (a_ret_wave),
      .a_ret_lanes_o    (a_ret_lanes),
      .a_ret_entry_i,
      .a_ret_slot_i,
      .wc_avail_i,
      .a_wc_take_o      (a_wc_take),
      .cmb_avail_i,
      .a_cmb_take_o     (a_cmb_take),
      .outq_avail_i,
      .a_outq_take_o    (a_outq_take),
      .c_outq_done_o    (c_outq_done),
      .acq_avail_i,
      .a_acq_take_o     (a_acq_take),
      .rel_full_i,
      .a_rel_take_o     (a_rel_take),
      .a_rel_wave_o     (a_rel_wave),
      .t_valid_o        (t_valid),
      .t_op_o           (t_op),
      .c_valid_o        (c_valid),
      .c_op_o           (c_op),
      .c_data_o         (c_data),
      .c_hit_o          (c_hit),
      .c_inplace_o      (c_inplace),
      .cur_epoch_i      (epoch_t'(epoch_q)),
      .c_wave_epoch_i,
      .c_fill_open_i,
      .c_fill_epoch_i,
      .c_fill_slot_i,
      .c_dop_o          (c_dop),
      .err_o            (err),
      .perf_o           (perf)
  );

  // array contents, read straight from the tag RAM flops and the valid and written bits
  logic [Ways-1:0][  TagW-1:0] array_tag    [Sets];
  logic [Ways-1:0][EpochW-1:0] array_epoch  [Sets];
  logic [Ways-1:0]             array_valid  [Sets];
  logic [Ways-1:0]             array_written[Sets];

  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar s = 0; s < Sets; s++) begin : g_set
      assign array_tag[s][w]   = u_tag.u_tag_array.g_way[w].u_ram.g_flops.mem_q[s][TagW+EpochW-1:EpochW];
      assign array_epoch[s][w] = u_tag.u_tag_array.g_way[w].u_ram.g_flops.mem_q[s][EpochW-1:0];
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_valid
    assign array_valid[s]   = u_tag.u_tag_array.valid_q[s];
    assign array_written[s] = u_tag.u_tag_array.written_q[s];
  end

  // ways whose bank copy took a write since their last install, from the data ops alone
  logic [Ways-1:0] bank_written_q[Sets];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) bank_written_q[s] <= '0;
    end else if (c_dop.kind == DOP_RMW || c_dop.kind == DOP_AMO) begin
      bank_written_q[c_dop.set[SetBits-1:0]][c_dop.way] <= 1'b1;
    end else if (c_dop.kind == DOP_FILL && c_dop.install) begin
      bank_written_q[c_dop.set[SetBits-1:0]][c_dop.way] <= 1'b0;
    end
  end

  // C lookup after the commit record correction
  logic [SetBits-1:0] c_set;
  logic [TagW-1:0]    c_tag;

  assign c_set = c_op.line[SetBits-1:0];
  assign c_tag = c_op.line[LineAddrW-1:SetBits];

  // reset for the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // reset at the start and never again
    assume (rst_ni == !init_q);

    // four lines per set, enough for two ways to collide and to evict
    assume (req_i.line[LineAddrW-1:LineSelW] == '0);
    assume (a_fill_line_i[LineAddrW-1:LineSelW] == '0);
    assume (store_int_i.line[LineAddrW-1:LineSelW] == '0);

    // the epoch manager keeps every wave younger than the retire age
    assume (c_wave_epoch_i[MaxEpochW-1:EpochW] == '0);
    assume (age_t'(epoch_q - age_t'(c_wave_epoch_i)) < age_t'(RetireAge));

    // the MSHR reports an installable fill only for a fill at C without a data error
    if (c_fill_open_i) assume (c_valid && c_op.src == SRC_FILL && !c_op.rsp_error);

    if (rst_ni) begin
      // two valid ways of one set never hold the same tag
      for (int unsigned s = 0; s < Sets; s++) begin
        for (int unsigned i = 0; i < Ways; i++) begin
          for (int unsigned j = i + 1; j < Ways; j++) begin
            if (array_valid[s][i] && array_valid[s][j]) assert (array_tag[s][i] != array_tag[s][j]);
          end
        end
      end

      // the corrected lookup at C sees the arrays as they are now
      if (u_tag.c_lookup) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          assert (u_tag.c_valid[w] == array_valid[c_set][w]);
          assert (u_tag.c_written[w] == array_written[c_set][w]);
          if (array_valid[c_set][w]) begin
            assert (u_tag.c_match[w] == (array_tag[c_set][w] == c_tag));
            assert (u_tag.c_epoch[w] == array_epoch[c_set][w]);
          end
        end
      end

      // never in place on a way written since its fill
      if (u_tag.c_inplace) assert ((u_tag.c_resident & array_written[c_set]) == '0);
      if (u_tag.c_inplace) assert ((u_tag.c_resident & bank_written_q[c_set]) == '0);

      // an offered invalidate is admitted at once
      if (store_int_valid_i && store_int_i.src == SRC_INVAL) assert (store_int_ready);
    end
  end

endmodule
