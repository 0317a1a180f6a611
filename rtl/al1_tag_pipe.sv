`include "al1_assert.svh"

module al1_tag_pipe
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 64,
    parameter int unsigned Ways = 8,
    parameter int unsigned Waves = 32,
    parameter int unsigned EpochW = 12,
    parameter int unsigned LineBeats = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // front side
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    // fills from the response buffer
    input  logic                      fill_valid_i,
    output logic                      fill_ready_o,
    input  fill_t                     fill_i,
    output logic       [LinkIdxW-1:0] a_fill_index_o,
    input  line_addr_t                a_fill_line_i,

    // internal work
    input  logic     store_int_valid_i,
    input  logic     store_int_urgent_i,
    output logic     store_int_ready_o,
    input  int_req_t store_int_i,
    input  logic     sweep_valid_i,
    input  logic     sweep_urgent_i,
    output logic     sweep_ready_o,
    input  int_req_t sweep_i,

    // reservations at A
    input  logic                      mshr_avail_i,
    output logic                      a_mshr_take_o,
    input  logic                      ret_avail_i,
    output logic                      a_ret_take_o,
    output wave_t                     a_ret_wave_o,
    output lane_mask_t                a_ret_lanes_o,
    input  ret_idx_t                  a_ret_entry_i,
    input  ret_idx_t                  a_ret_slot_i,
    input  logic                      wc_avail_i,
    output logic                      a_wc_take_o,
    input  logic                      cmb_avail_i,
    output logic                      a_cmb_take_o,
    input  logic                      outq_avail_i,
    output logic                      a_outq_take_o,
    output logic                      c_outq_done_o,
    input  logic                      acq_avail_i,
    output logic                      a_acq_take_o,
    input  logic       [MaxWaves-1:0] rel_full_i,
    output logic                      a_rel_take_o,
    output wave_t                     a_rel_wave_o,

    // stage broadcasts
    output logic       t_valid_o,
    output pipe_op_t   t_op_o,
    output logic       c_valid_o,
    output pipe_op_t   c_op_o,
    output line_data_t c_data_o,
    output logic       c_hit_o,
    output logic       c_inplace_o,

    // epochs and fills at C
    input epoch_t   cur_epoch_i,
    input epoch_t   c_wave_epoch_i,
    input logic     c_fill_open_i,
    input epoch_t   c_fill_epoch_i,
    input ret_idx_t c_fill_slot_i,

    output data_op_t    c_dop_o,
    output err_event_t  err_o,
    output perf_event_t perf_o
);

  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned TagW = LineAddrW - SetBits;
  localparam int unsigned TreeBits = Ways - 1;
  localparam int unsigned RetireAge = 1 << (EpochW - 2);
  localparam int unsigned HalfRange = 1 << (EpochW - 1);

  // bank schedule offsets from the admitting cycle
  localparam int unsigned ReadFirst = 3;
  localparam int unsigned ReadLast = 2 + LineBeats;
  localparam int unsigned RmwFirst = 5;
  localparam int unsigned RmwLast = 4 + LineBeats;
  localparam int unsigned SlotCount = RmwLast;
  localparam int unsigned HoldDepth = LineBeats + 1;
  localparam int unsigned RmwTrack = 2 + LineBeats;

  typedef logic [SlotCount:1] slots_t;
  typedef logic [EpochW-1:0] age_t;

  function automatic slots_t slot_range(int unsigned first, int unsigned last);
    slots_t range;
    for (int unsigned s = 1; s <= SlotCount; s++) begin
      range[s] = s >= first && s <= last;
    end
    return range;
  endfunction

  localparam slots_t ReadSlots = slot_range(ReadFirst, ReadLast);
  localparam slots_t RmwSlots = slot_range(RmwFirst, RmwLast);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return line[SetBits-1:0];
  endfunction

  function automatic logic [TagW-1:0] tag_of(line_addr_t line);
    return line[LineAddrW-1:SetBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage A
  function automatic logic whole_words(byte_mask_t mask);
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < LineWords; k++) begin
      if (mask[4*k+:4] != 4'h0 && mask[4*k+:4] != 4'hf) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic whole_pairs(byte_mask_t mask);
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < LineBytes / 8; k++) begin
      if (mask[8*k+:8] != 8'h00 && mask[8*k+:8] != 8'hff) ok = 1'b0;
    end
    return ok;
  endfunction

  // front decode
  logic       front_load;
  logic       front_store;
  logic       front_acquire;
  logic       front_release;
  logic       front_atomic;
  logic       front_local;
  logic       front_returns;
  logic       front_illegal;
  err_cause_e front_cause;

  always_comb begin
    front_cause = ERR_NONE;
    if (!(req_i.op inside {OP_LOAD, OP_STORE, OP_ATOMIC, OP_ACQUIRE, OP_RELEASE})) begin
      front_cause = ERR_BAD_OP;
    end else if (req_i.scope == scope_e'(2'd3)) begin
      front_cause = ERR_BAD_SCOPE;
    end else if (int'(req_i.wave) >= int'(Waves)) begin
      front_cause = ERR_BAD_WAVE;
    end else if (req_i.op == OP_ATOMIC) begin
      if (4'(req_i.amo) > 4'(AMO_XOR)) begin
        front_cause = ERR_BAD_AMO;
      end else if (!whole_words(req_i.mask)) begin
        front_cause = ERR_AMO_MASK;
      end else if (req_i.amo_wide && !whole_pairs(req_i.mask)) begin
        front_cause = ERR_AMO_ALIGN;
      end
    end
  end

  assign front_illegal = front_cause != ERR_NONE;
  assign front_load    = req_i.op == OP_LOAD;
  assign front_store   = req_i.op == OP_STORE;
  assign front_acquire = req_i.op == OP_ACQUIRE;
  assign front_release = req_i.op == OP_RELEASE;
  assign front_atomic  = req_i.op == OP_ATOMIC && !front_illegal;
  assign front_local   = front_atomic && req_i.scope == SCOPE_WG;
  assign front_returns = front_load || (req_i.op == OP_ATOMIC && req_i.amo_return);

  // front needs
  logic   need_mshr;
  logic   need_wc;
  logic   need_cmb;
  logic   need_outq;
  logic   need_line;
  logic   front_rmw;
  slots_t front_slots;

  assign need_mshr = front_load && !front_illegal;
  // a workgroup atomic may run in place (write-through entry) or go out (combining entry)
  assign need_wc = (front_store && !front_illegal) || front_local;
  assign need_cmb = front_atomic;
  assign need_outq = !front_illegal &&
      (front_load || front_store || front_atomic || (front_acquire && req_i.scope == SCOPE_SYS));
  assign front_rmw = (front_store && !front_illegal) || front_local;
  assign need_line = ((front_load || front_store) && !front_illegal) || front_local;
  assign front_slots = (front_returns || front_rmw ? ReadSlots : '0) | (front_rmw ? RmwSlots : '0);

  // bank schedule and same-line hold
  slots_t                     bank_busy_q;
  logic       [HoldDepth-1:0] hold_valid_q;
  line_addr_t [HoldDepth-1:0] hold_line_q;
  logic                       front_held;
  logic                       fill_held;

  always_comb begin
    front_held = 1'b0;
    fill_held  = 1'b0;
    for (int unsigned k = 0; k < HoldDepth; k++) begin
      if (hold_valid_q[k] && hold_line_q[k] == req_i.line) front_held = 1'b1;
      if (hold_valid_q[k] && hold_line_q[k] == a_fill_line_i) fill_held = 1'b1;
    end
  end

  // candidates
  logic front_ok;
  logic front_yields;
  logic fill_ok;
  logic store_int_ok;
  logic store_int_outq;
  logic store_inval;

  assign front_ok = req_valid_i &&
      (!need_mshr || mshr_avail_i) &&
      (!front_returns || ret_avail_i) &&
      (!need_wc || wc_avail_i) &&
      (!need_cmb || cmb_avail_i) &&
      (!need_outq || outq_avail_i) &&
      (!front_acquire || acq_avail_i) &&
      (!front_release || !rel_full_i[req_i.wave]) &&
      (bank_busy_q & front_slots) == '0 &&
      !(need_line && front_held);

  // an urgent sweep goes ahead of loads, stores and atomics only, so an acquire never waits for it
  assign front_yields = req_i.op inside {OP_LOAD, OP_STORE, OP_ATOMIC};

  assign fill_ok = fill_valid_i && (bank_busy_q & ReadSlots) == '0 && !fill_held;

  assign store_int_outq = store_int_i.src inside {SRC_DRAIN, SRC_SYSREL, SRC_CMB_DRAIN};
  assign store_int_ok = store_int_valid_i && (!store_int_outq || outq_avail_i);
  assign store_inval = store_int_valid_i && store_int_i.src == SRC_INVAL;

  // arbitration
  logic fill_turn_q;
  logic grant_fill;
  logic grant_store_int;
  logic grant_sweep;
  logic grant_front;
  logic admit;

  always_comb begin
    grant_fill      = 1'b0;
    grant_store_int = 1'b0;
    grant_sweep     = 1'b0;
    grant_front     = 1'b0;
    if (!rst_ni) begin
      // nothing is admitted in reset
    end else if (store_inval) begin
      // An invalidate after a failed write goes ahead of fills too, so it is admitted a fixed
      // number of cycles after its acknowledgement however many fills wait.
      grant_store_int = 1'b1;
    end else if (fill_ok && (fill_turn_q || !front_ok)) begin
      grant_fill = 1'b1;
    end else if (store_int_ok && store_int_urgent_i) begin
      grant_store_int = 1'b1;
    end else if (sweep_valid_i && sweep_urgent_i && !(front_ok && !front_yields)) begin
      grant_sweep = 1'b1;
    end else if (front_ok) begin
      grant_front = 1'b1;
    end else if (store_int_ok) begin
      grant_store_int = 1'b1;
    end else if (sweep_valid_i) begin
      grant_sweep = 1'b1;
    end
  end

  assign admit = grant_fill || grant_store_int || grant_sweep || grant_front;

  assign req_ready_o = grant_front;
  assign fill_ready_o = grant_fill;
  assign store_int_ready_o = grant_store_int;
  assign sweep_ready_o = grant_sweep;
  assign a_fill_index_o = fill_i.tag[LinkIdxW-1:0];

  // reservations
  assign a_mshr_take_o = grant_front && need_mshr;
  assign a_ret_take_o = grant_front && front_returns;
  assign a_ret_wave_o = req_i.wave;
  assign a_ret_lanes_o = lanes_of(req_i.mask);
  assign a_wc_take_o = grant_front && need_wc;
  assign a_cmb_take_o = grant_front && need_cmb;
  assign a_outq_take_o = (grant_front && need_outq) || (grant_store_int && store_int_outq);
  assign a_acq_take_o = grant_front && front_acquire;
  assign a_rel_take_o = grant_front && front_release;
  assign a_rel_wave_o = req_i.wave;

  // admitted operation
  pipe_op_t a_op;
  slots_t   a_slots;
  logic     a_outq;

  always_comb begin
    a_op    = '0;
    a_slots = '0;
    a_outq  = a_outq_take_o;
    if (grant_fill) begin
      a_op.src        = fill_i.tag[LinkTagW-1] ? SRC_AMORET : SRC_FILL;
      a_op.op         = OP_LOAD;
      a_op.scope      = SCOPE_DEV;
      a_op.line       = a_fill_line_i;
      a_op.link_index = fill_i.tag[LinkIdxW-1:0];
      a_op.rsp_line   = fill_i.line;
      a_op.rsp_error  = fill_i.error;
      a_slots         = ReadSlots;
    end else if (grant_store_int) begin
      a_op.src  = store_int_i.src;
      a_op.wave = store_int_i.wave;
      a_op.line = store_int_i.line;
    end else if (grant_sweep) begin
      a_op.src  = SRC_SWEEP;
      a_op.line = line_addr_t'(sweep_i.set[SetBits-1:0]);
    end else if (grant_front) begin
      a_op.src        = SRC_FRONT;
      a_op.op         = req_i.op;
      a_op.scope      = req_i.scope;
      a_op.amo        = req_i.amo;
      a_op.amo_wide   = req_i.amo_wide;
      a_op.amo_return = req_i.amo_return;
      a_op.illegal    = front_illegal;
      a_op.cause      = front_cause;
      a_op.wave       = req_i.wave;
      a_op.line       = req_i.line;
      a_op.mask       = req_i.mask;
      a_op.ret_entry  = a_ret_entry_i;
      a_op.ret_slot   = a_ret_slot_i;
      a_slots         = front_slots;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_turn_q  <= 1'b0;
      bank_busy_q  <= '0;
      hold_valid_q <= '0;
    end else begin
      if (grant_fill) fill_turn_q <= 1'b0;
      else if (grant_front && fill_ok) fill_turn_q <= 1'b1;
      bank_busy_q  <= (bank_busy_q | a_slots) >> 1;
      hold_valid_q <= {hold_valid_q[HoldDepth-2:0], grant_front && front_rmw};
    end
  end

  always_ff @(posedge clk_i) begin
    hold_line_q <= {hold_line_q[HoldDepth-2:0], req_i.line};
  end

  // stage T
  logic                                t_valid_q;
  pipe_op_t                            t_op_q;
  line_data_t                          t_data_q;
  logic                                t_outq_q;
  logic       [    Ways-1:0][TagW-1:0] t_tag;
  age_t       [    Ways-1:0]           t_epoch;
  logic       [    Ways-1:0]           t_valid;
  logic       [    Ways-1:0]           t_written;
  logic       [TreeBits-1:0]           t_tree;
  logic       [    Ways-1:0]           t_match;
  logic                                t_same_set;
  logic                                t_same_line;

  // commit record of the op at C, kept for the op one behind it
  logic                                rec_valid_write_q;
  logic       [    Ways-1:0]           rec_valid_q;
  logic       [    Ways-1:0]           rec_written_q;
  logic                                rec_install_q;
  logic       [ WayBits-1:0]           rec_way_q;
  age_t                                rec_epoch_q;
  logic                                rec_touch_q;
  logic       [TreeBits-1:0]           rec_tree_q;

  // C stage registers
  logic                                c_valid_q;
  pipe_op_t                            c_op_q;
  line_data_t                          c_data_q;
  logic                                c_outq_q;
  logic       [    Ways-1:0]           c_match_q;
  age_t       [    Ways-1:0]           c_epoch_q;
  logic       [    Ways-1:0]           c_tvalid_q;
  logic       [    Ways-1:0]           c_twritten_q;
  logic       [TreeBits-1:0]           c_tree_q;
  logic                                c_same_set_q;
  logic                                c_same_line_q;

  logic       [ SetBits-1:0]           c_set;
  logic                                c_install;
  logic       [ WayBits-1:0]           c_install_way;
  logic       [    Ways-1:0]           c_valid_next;
  logic       [    Ways-1:0]           c_written_next;
  logic                                c_lookup;
  logic                                c_touch;
  logic       [ WayBits-1:0]           c_touch_way;
  logic       [TreeBits-1:0]           c_tree;
  logic       [TreeBits-1:0]           c_tree_next;
  logic       [ WayBits-1:0]           c_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_outq_q  <= 1'b0;
    end else begin
      t_valid_q <= admit;
      t_outq_q  <= admit && a_outq;
    end
  end

  always_ff @(posedge clk_i) begin
    t_op_q <= a_op;
    if (grant_front) t_data_q <= req_i.data;
  end

  al1_tag_array #(
      .Sets  (Sets),
      .Ways  (Ways),
      .TagW  (TagW),
      .EpochW(EpochW)
  ) u_tag_array (
      .clk_i,
      .rst_ni,
      .a_read_i       (admit),
      .a_set_i        (set_of(a_op.line)),
      .t_tag_o        (t_tag),
      .t_epoch_o      (t_epoch),
      .t_set_i        (set_of(t_op_q.line)),
      .t_valid_o      (t_valid),
      .t_written_o    (t_written),
      .c_install_i    (c_install),
      .c_set_i        (c_set),
      .c_way_i        (c_install_way),
      .c_tag_i        (tag_of(c_op_q.line)),
      .c_epoch_i      (c_fill_epoch_i[EpochW-1:0]),
      .c_valid_write_i(c_lookup),
      .c_valid_i      (c_valid_next),
      .c_written_i    (c_written_next)
  );

  al1_plru #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_plru (
      .clk_i,
      .rst_ni,
      .t_set_i   (set_of(t_op_q.line)),
      .t_tree_o  (t_tree),
      .c_tree_i  (c_tree),
      .c_victim_o(c_victim),
      .c_touch_i (c_touch),
      .c_set_i   (c_set),
      .c_way_i   (c_touch_way),
      .c_tree_o  (c_tree_next)
  );

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      t_match[w] = t_tag[w] == tag_of(t_op_q.line);
    end
  end

  assign t_same_set  = c_valid_q && set_of(c_op_q.line) == set_of(t_op_q.line);
  assign t_same_line = c_valid_q && c_op_q.line == t_op_q.line;

  assign t_valid_o   = t_valid_q;
  assign t_op_o      = t_op_q;

  // stage C
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_outq_q  <= 1'b0;
    end else begin
      c_valid_q <= t_valid_q;
      c_outq_q  <= t_valid_q && t_outq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_op_q        <= t_op_q;
    c_data_q      <= t_data_q;
    c_match_q     <= t_match;
    c_epoch_q     <= t_epoch;
    c_tvalid_q    <= t_valid;
    c_twritten_q  <= t_written;
    c_tree_q      <= t_tree;
    c_same_set_q  <= t_same_set;
    c_same_line_q <= t_same_line;
  end

  // op kinds
  logic c_front;
  logic c_legal;
  logic c_load;
  logic c_store;
  logic c_fill;
  logic c_inval;
  logic c_atomic;
  logic c_inplace;
  logic c_amoret;
  logic c_returns;

  assign c_front = c_valid_q && c_op_q.src == SRC_FRONT;
  assign c_legal = c_front && !c_op_q.illegal;
  assign c_load = c_legal && c_op_q.op == OP_LOAD;
  assign c_store = c_legal && c_op_q.op == OP_STORE;
  assign c_fill = c_valid_q && c_op_q.src == SRC_FILL;
  assign c_inval = c_valid_q && c_op_q.src == SRC_INVAL;
  assign c_atomic = c_legal && c_op_q.op == OP_ATOMIC;
  assign c_amoret = c_valid_q && c_op_q.src == SRC_AMORET;
  assign c_returns = c_front &&
      (c_op_q.op == OP_LOAD || (c_op_q.op == OP_ATOMIC && c_op_q.amo_return));
  assign c_lookup = c_load || c_store || c_atomic || c_fill || c_inval ||
      (c_valid_q && c_op_q.src == SRC_SWEEP);
  assign c_set = set_of(c_op_q.line);

  // lookup corrected by the commit record
  logic [Ways-1:0] c_valid;
  logic [Ways-1:0] c_written;
  logic [Ways-1:0] c_match;
  age_t [Ways-1:0] c_epoch;
  age_t [Ways-1:0] c_age;
  age_t            c_wave_age;
  logic [Ways-1:0] c_retired;
  logic [Ways-1:0] c_resident;
  logic [Ways-1:0] c_fresh;
  logic [Ways-1:0] c_holder;

  assign c_valid = c_same_set_q && rec_valid_write_q ? rec_valid_q : c_tvalid_q;
  assign c_written = c_same_set_q && rec_valid_write_q ? rec_written_q : c_twritten_q;
  assign c_tree = c_same_set_q && rec_touch_q ? rec_tree_q : c_tree_q;
  assign c_wave_age = cur_epoch_i[EpochW-1:0] - c_wave_epoch_i[EpochW-1:0];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      if (c_same_set_q && rec_install_q && rec_way_q == WayBits'(w)) begin
        c_match[w] = c_same_line_q;
        c_epoch[w] = rec_epoch_q;
      end else begin
        c_match[w] = c_match_q[w];
        c_epoch[w] = c_epoch_q[w];
      end
      c_age[w]      = cur_epoch_i[EpochW-1:0] - c_epoch[w];
      c_retired[w]  = c_valid[w] && c_age[w] >= age_t'(RetireAge);
      c_holder[w]   = c_valid[w] && c_match[w];
      c_resident[w] = c_holder[w] && !c_retired[w];
      c_fresh[w]    = c_resident[w] && c_age[w] <= c_wave_age;
    end
  end

  logic               c_hit;
  logic [WayBits-1:0] c_resident_way;

  assign c_hit = c_load && c_op_q.scope != SCOPE_SYS && |c_fresh;
  // A resident copy written since its fill can hold bytes whose write the L2 may still refuse,
  // so a workgroup atomic on it goes to the L2 behind that write instead of running in place.
  assign c_inplace = c_atomic && c_op_q.scope == SCOPE_WG && |(c_fresh & ~c_written);

  always_comb begin
    c_resident_way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (c_resident[w]) c_resident_way = WayBits'(w);
    end
  end

  // ways with a read-modify-write between its C and its last W
  logic [RmwTrack-1:0]              rmw_valid_q;
  logic [RmwTrack-1:0][SetBits-1:0] rmw_set_q;
  logic [RmwTrack-1:0][WayBits-1:0] rmw_way_q;
  logic [    Ways-1:0]              c_busy;
  logic                             c_rmw;

  always_comb begin
    c_busy = '0;
    for (int unsigned k = 0; k < RmwTrack; k++) begin
      if (rmw_valid_q[k] && rmw_set_q[k] == c_set) c_busy[rmw_way_q[k]] = 1'b1;
    end
  end

  // install way
  logic [Ways-1:0] c_spare;
  logic            c_install_ok;

  assign c_spare = ~(c_valid & ~c_retired) & ~c_busy;

  always_comb begin
    c_install_way = c_victim;
    c_install_ok  = !c_busy[c_victim];
    if (|c_holder) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (c_holder[w]) c_install_way = WayBits'(w);
      end
      c_install_ok = !c_busy[c_install_way];
    end else if (|c_spare) begin
      for (int unsigned w = Ways; w > 0; w--) begin
        if (c_spare[w-1]) c_install_way = WayBits'(w - 1);
      end
      c_install_ok = 1'b1;
    end
  end

  assign c_install = c_fill && c_fill_open_i && c_install_ok;

  // valid bits, retired ways die on every lookup of their set
  always_comb begin
    c_valid_next = c_valid & ~c_retired;
    // an atomic that goes out leaves no resident copy behind
    if (c_inval || (c_atomic && !c_inplace)) c_valid_next = c_valid_next & ~c_holder;
    if (c_install) c_valid_next[c_install_way] = 1'b1;
  end

  // written since fill
  always_comb begin
    c_written_next = c_written;
    if (c_store || c_inplace) c_written_next = c_written_next | c_resident;
    if (c_install) c_written_next[c_install_way] = 1'b0;
  end

  assign c_touch = c_hit || c_install;
  assign c_touch_way = c_hit ? c_resident_way : c_install_way;
  assign c_rmw = (c_store && |c_resident) || c_inplace;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_write_q <= 1'b0;
      rec_install_q     <= 1'b0;
      rec_touch_q       <= 1'b0;
      rmw_valid_q       <= '0;
    end else begin
      rec_valid_write_q <= c_lookup;
      rec_install_q     <= c_install;
      rec_touch_q       <= c_touch;
      rmw_valid_q       <= {rmw_valid_q[RmwTrack-2:0], c_rmw};
    end
  end

  always_ff @(posedge clk_i) begin
    rec_valid_q   <= c_valid_next;
    rec_written_q <= c_written_next;
    rec_way_q     <= c_install_way;
    rec_epoch_q   <= c_fill_epoch_i[EpochW-1:0];
    rec_tree_q    <= c_tree_next;
    rmw_set_q     <= {rmw_set_q[RmwTrack-2:0], c_set};
    rmw_way_q     <= {rmw_way_q[RmwTrack-2:0], c_resident_way};
  end

  // data op
  always_comb begin
    c_dop_o            = '0;
    c_dop_o.kind       = DOP_NONE;
    c_dop_o.set        = SetW'(c_set);
    c_dop_o.slot       = c_op_q.ret_slot;
    c_dop_o.rsp_line   = c_op_q.rsp_line;
    c_dop_o.mask       = c_op_q.mask;
    c_dop_o.amo        = c_op_q.amo;
    c_dop_o.amo_wide   = c_op_q.amo_wide;
    c_dop_o.amo_return = c_op_q.amo_return;
    if (c_fill) begin
      c_dop_o.kind    = DOP_FILL;
      c_dop_o.way     = WayW'(c_install_way);
      c_dop_o.install = c_install;
      c_dop_o.slot    = c_fill_slot_i;
      c_dop_o.error   = c_op_q.rsp_error;
    end else if (c_amoret) begin
      c_dop_o.kind  = DOP_FILL;
      c_dop_o.slot  = c_fill_slot_i;
      c_dop_o.error = c_op_q.rsp_error;
    end else if (c_hit) begin
      c_dop_o.kind = DOP_READ;
      c_dop_o.way  = WayW'(c_resident_way);
    end else if (c_returns && c_op_q.illegal) begin
      c_dop_o.kind  = DOP_ERROR;
      c_dop_o.error = 1'b1;
    end else if (c_inplace) begin
      c_dop_o.kind = DOP_AMO;
      c_dop_o.way  = WayW'(c_resident_way);
    end else if (c_rmw) begin
      c_dop_o.kind = DOP_RMW;
      c_dop_o.way  = WayW'(c_resident_way);
    end
  end

  // broadcasts
  assign c_valid_o = c_valid_q;
  assign c_op_o = c_op_q;
  assign c_data_o = c_data_q;
  assign c_hit_o = c_hit;
  assign c_inplace_o = c_inplace;
  assign c_outq_done_o = c_valid_q && c_outq_q;

  // errors and events
  always_comb begin
    err_o = '0;
    err_o.valid = c_front && c_op_q.illegal && !c_returns &&
        !(c_op_q.op inside {OP_ACQUIRE, OP_RELEASE});
    err_o.cause = c_op_q.cause;
    err_o.line = c_op_q.line;
  end

  always_comb begin
    perf_o      = '0;
    perf_o.hit  = c_hit;
    perf_o.miss = c_load && !c_hit;
  end

  // fields other units use
  logic unused_inputs;

  assign unused_inputs = ^{store_int_i.set, sweep_i, cur_epoch_i, c_wave_epoch_i, c_fill_epoch_i};

  // assertions
  `AL1_ASSERT_INIT(RetireAgeLegal, EpochW >= 4 && EpochW <= MaxEpochW)
  `AL1_ASSERT_INIT(SetsFit, Sets >= 2 && Sets <= MaxSets && (Sets & (Sets - 1)) == 0)
  `AL1_ASSERT_INIT(WaysFit, Ways >= 2 && Ways <= MaxWays)
  `AL1_ASSERT_INIT(BeatsLegal, LineBeats == 1 || LineBeats == 2)

  `AL1_ASSERT_KNOWN(ReadyKnown, req_ready_o)
  `AL1_ASSERT_KNOWN(FillReadyKnown, fill_ready_o)
  `AL1_ASSERT_KNOWN(CValidKnown, c_valid_q)
  `AL1_ASSERT(ReadyNeedsValid, req_ready_o |-> req_valid_i)
  `AL1_ASSERT(FillReadyNeedsValid, fill_ready_o |-> fill_valid_i)
  `AL1_ASSERT(StoreIntReadyNeedsValid, store_int_ready_o |-> store_int_valid_i)
  `AL1_ASSERT(SweepReadyNeedsValid, sweep_ready_o |-> sweep_valid_i)
  `AL1_ASSERT(InvalNeverWaits, store_inval |-> store_int_ready_o)
  `AL1_ASSERT(OneAdmitPerCycle, $onehot0({grant_fill, grant_store_int, grant_sweep, grant_front}))
  `AL1_ASSERT(BankSlotsFree, (bank_busy_q & a_slots) == '0)
  `AL1_ASSERT(LineHeldOnce, grant_front && need_line |-> !front_held)
  `AL1_ASSERT(FillNotHeld, grant_fill |-> !fill_held)
  `AL1_ASSERT(OneHolderPerLine, c_lookup |-> $onehot0(c_holder))
  `AL1_ASSERT(InstallKeepsOneHolder, c_install |-> (c_holder & ~(Ways'(1) << c_install_way)) == '0)
  `AL1_ASSERT(HitIsResident, c_hit |-> |c_resident)
  `AL1_ASSERT(InPlaceNotWritten, c_inplace |-> !(|(c_resident & c_written)))
  `AL1_ASSERT(RmwMarksWritten, c_rmw |-> c_written_next[c_resident_way])
  `AL1_ASSERT(BusyWayIsWritten, c_lookup |-> (c_busy & c_valid & ~c_written) == '0)
  `AL1_ASSERT(InstallNotBusy, c_install |-> !c_busy[c_install_way])
  `AL1_ASSERT(InstallOnlyFill, c_install |-> c_fill)
  `AL1_ASSERT(FillOpenNeedsNoError, c_fill && c_fill_open_i |-> !c_op_q.rsp_error)
  `AL1_ASSERT(WaveAgeBelowRetire, c_front && !c_op_q.illegal |-> c_wave_age < age_t'(RetireAge))

  // every valid way read at C is younger than half the counter range
  for (genvar w = 0; w < Ways; w++) begin : g_line_window
    `AL1_ASSERT(LineEpochInWindow, c_lookup && c_valid[w] |-> c_age[w] < age_t'(HalfRange))
  end

endmodule
