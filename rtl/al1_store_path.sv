`include "al1_assert.svh"

module al1_store_path
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned LinkBeats = 2,
    parameter int unsigned WcEntries = 8,
    parameter int unsigned WriteTags = 64,
    parameter int unsigned LinkBytes = 64,
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned RelQueueDepth = 4,
    parameter int unsigned InvalDepth = 2,
    parameter int unsigned DrainPatience = 16,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // entry reservation at A
    output logic avail_o,
    input  logic a_take_i,

    // release reservation at A
    output logic  [MaxWaves-1:0] rel_full_o,
    input  logic                 a_rel_take_i,
    input  wave_t                a_rel_wave_i,

    // stage T lookup
    input logic     t_valid_i,
    input pipe_op_t t_op_i,

    // stage C
    input  logic                    c_valid_i,
    input  pipe_op_t                c_op_i,
    input  line_data_t              c_data_i,
    input  logic                    c_hit_i,
    input  logic                    c_inplace_i,
    input  logic                    c_cmb_join_i,
    output logic                    c_push_valid_o,
    output outq_entry_t             c_push_o,
    output logic        [Waves-1:0] phase_o,

    // internal operations offered to A
    output logic     int_valid_o,
    output logic     int_urgent_o,
    input  logic     int_ready_i,
    output int_req_t int_o,

    // write data read by the link, the data in the cycle after the take
    input  logic [ LinkIdxW-1:0] wd_index_i,
    input  logic [LinkBeatW-1:0] wd_beat_i,
    input  logic                 wd_take_i,
    output logic [ LinkBits-1:0] wd_data_o,
    output logic [LinkBytes-1:0] wd_mask_o,
    output logic                 wd_pending_o,
    input  logic                 wd_done_i,
    input  logic [ LinkIdxW-1:0] wd_done_index_i,

    // link tag events
    input logic        sent_valid_i,
    input link_tag_t   sent_tag_i,
    input outq_entry_t sent_entry_i,
    input logic        ack_valid_i,
    input link_tag_t   ack_tag_i,
    input logic        ack_error_i,

    // write tag held for an invalidate that has been admitted
    output logic                inval_free_o,
    output logic [LinkIdxW-1:0] inval_free_index_o,

    // combining entry named by a sent message
    input logic [Waves-1:0] cmb_sent_waves_i,
    input logic [Waves-1:0] cmb_sent_phases_i,

    // in-place atomic result, written through at W
    input logic       w_amo_valid_i,
    input logic       w_amo_last_i,
    input byte_mask_t w_amo_mask_i,
    input line_data_t w_amo_data_i,

    input ctrl_t ctrl_i,

    // release lane
    output logic rel_cpl_valid_o,
    input  logic rel_cpl_ready_i,
    output cpl_t rel_cpl_o,

    output perf_event_t perf_o
);

  localparam int unsigned EntryW = WcEntries > 1 ? $clog2(WcEntries) : 1;
  localparam int unsigned CountW = $clog2(WcEntries + 1);
  localparam int unsigned BeatW = LinkBeats > 1 ? $clog2(LinkBeats) : 1;
  localparam int unsigned AgeW = 16;
  localparam int unsigned InFlightW = 3;
  localparam int unsigned WriteThroughDepth = 4;
  localparam int unsigned WriteThroughCountW = $clog2(WriteThroughDepth + 1);

  typedef enum logic [1:0] {
    WC_FREE   = 2'd0,
    WC_OPEN   = 2'd1,
    WC_CLOSED = 2'd2,
    WC_PUSHED = 2'd3
  } wc_state_e;

  typedef enum logic [1:0] {
    INT_SYSREL  = 2'd0,
    INT_INVAL   = 2'd1,
    INT_DRAIN   = 2'd2,
    INT_RELFLIP = 2'd3
  } int_kind_e;

  // entries
  wc_state_e                  state_q       [WcEntries];
  wc_state_e                  state_d       [WcEntries];
  line_addr_t                 line_q        [WcEntries];
  byte_mask_t                 bytes_q       [WcEntries];
  logic       [    Waves-1:0] waves_q       [WcEntries];
  logic       [    Waves-1:0] phases_q      [WcEntries];
  logic       [     AgeW-1:0] age_q         [WcEntries];
  logic       [WcEntries-1:0] older_q       [WcEntries];
  logic       [   CountW-1:0] reserved_q;
  logic       [InFlightW-1:0] drains_q;
  logic       [WcEntries-1:0] match_q;

  // entry views
  logic       [WcEntries-1:0] is_free;
  logic       [WcEntries-1:0] is_open;
  logic       [WcEntries-1:0] is_closed;
  logic       [WcEntries-1:0] is_pushed;
  logic       [WcEntries-1:0] is_stale;
  logic       [   CountW-1:0] free_count;
  logic       [   CountW-1:0] closed_count;
  logic       [   EntryW-1:0] free_slot;
  logic       [   EntryW-1:0] oldest_open;
  logic       [   EntryW-1:0] oldest_closed;
  logic                       buffer_full;

  // stage C decode
  logic                       c_front;
  logic                       c_load;
  logic                       c_store;
  logic                       c_local;
  logic                       c_through;
  logic                       c_outbound;
  logic                       c_write;
  logic                       c_release;
  logic                       c_relflip;
  logic                       c_drain;
  logic                       c_sysrel;
  logic       [WcEntries-1:0] line_hit;
  logic       [   EntryW-1:0] hit_slot;
  logic                       hit_open;
  logic                       hit_any;
  logic                       push_hit;
  logic                       push_drain;
  logic       [   EntryW-1:0] push_slot;
  logic                       store_merge;
  logic                       store_open;
  logic                       join_wave;
  logic       [    Waves-1:0] wave_onehot;
  logic       [WcEntries-1:0] close_wave;

  // tracker
  logic       [    Waves-1:0] phase;
  logic       [    Waves-1:0] sent_waves;
  logic       [    Waves-1:0] sent_phases;
  logic                       relflip_valid;
  wave_t                      relflip_wave;
  logic                       relflip_ready;
  logic                       sysrel_valid;
  wave_t                      sysrel_wave;
  logic                       sysrel_ready;
  logic                       inval_valid;
  line_addr_t                 inval_line;
  logic       [ LinkIdxW-1:0] inval_tag;
  logic                       inval_ready;
  logic                       release_done;

  // internal operation arbitration
  logic                       drain_valid;
  logic                       drain_urgent;
  int_kind_e                  int_kind;

  // entry views from flops
  always_comb begin
    free_count   = '0;
    closed_count = '0;
    for (int unsigned i = 0; i < WcEntries; i++) begin
      is_free[i]   = state_q[i] == WC_FREE;
      is_open[i]   = state_q[i] == WC_OPEN;
      is_closed[i] = state_q[i] == WC_CLOSED;
      is_pushed[i] = state_q[i] == WC_PUSHED;
      is_stale[i]  = is_closed[i] && age_q[i] > AgeW'(DrainPatience);
      free_count += CountW'(is_free[i]);
      closed_count += CountW'(is_closed[i]);
    end

    free_slot = '0;
    for (int i = WcEntries - 1; i >= 0; i--) begin
      if (is_free[i]) free_slot = EntryW'(i);
    end

    // oldest by opening order
    oldest_open   = '0;
    oldest_closed = '0;
    for (int unsigned i = 0; i < WcEntries; i++) begin
      if (is_open[i] && !(|(is_open & ~older_q[i] & ~(WcEntries'(1) << i)))) begin
        oldest_open = EntryW'(i);
      end
    end
    for (int unsigned i = 0; i < WcEntries; i++) begin
      if (is_closed[i] && !(|(is_closed & ~older_q[i] & ~(WcEntries'(1) << i)))) begin
        oldest_closed = EntryW'(i);
      end
    end
  end

  assign avail_o = free_count > reserved_q;

  // Close the oldest open entry on a full buffer only while no other entry is on its way out,
  // because a closed or pushed entry frees a place without giving up more combining.
  assign buffer_full = free_count <= reserved_q && !(|is_closed) && !(|is_pushed) && |is_open;

  // stage C decode
  always_comb begin
    c_front = c_valid_i && c_op_i.src == SRC_FRONT;
    c_load = c_front && c_op_i.op == OP_LOAD && !c_op_i.illegal;
    c_store = c_front && c_op_i.op == OP_STORE && !c_op_i.illegal;
    c_local = c_front && c_op_i.op == OP_ATOMIC && !c_op_i.illegal && c_op_i.scope == SCOPE_WG;
    c_through = c_local && c_inplace_i;
    c_outbound = c_front && c_op_i.op == OP_ATOMIC && !c_op_i.illegal && !c_inplace_i;
    c_write = c_store || c_through;
    c_release = c_front && c_op_i.op == OP_RELEASE && !c_op_i.illegal;
    c_relflip = c_valid_i && c_op_i.src == SRC_RELFLIP;
    c_drain = c_valid_i && c_op_i.src == SRC_DRAIN;
    c_sysrel = c_valid_i && c_op_i.src == SRC_SYSREL;

    for (int unsigned w = 0; w < Waves; w++) wave_onehot[w] = c_op_i.wave == wave_t'(w);

    // the line's unpushed entry, at most one
    line_hit = match_q & (is_open | is_closed);
    hit_any  = |line_hit;
    hit_open = |(line_hit & is_open);
    hit_slot = '0;
    for (int unsigned i = 0; i < WcEntries; i++) begin
      if (line_hit[i]) hit_slot = EntryW'(i);
    end

    push_hit = (c_load && !c_hit_i && hit_any) || (c_write && hit_any && !hit_open) ||
        (c_outbound && hit_any);
    push_drain = c_drain && |is_closed;
    push_slot = push_drain ? oldest_closed : hit_slot;
    store_merge = c_store && hit_open;
    store_open = c_write && !hit_open;
    join_wave = c_through || (c_store && (!hit_open || !(|(waves_q[hit_slot] & wave_onehot))));

    for (int unsigned i = 0; i < WcEntries; i++) begin
      close_wave[i] = (c_release || c_relflip) && is_open[i] && |(waves_q[i] & wave_onehot);
    end
  end

  // flush port
  always_comb begin
    c_push_valid_o = push_hit || push_drain || c_sysrel;
    c_push_o = '0;
    c_push_o.amo = AMO_ADD;
    if (c_sysrel) begin
      c_push_o.kind = LINK_SYS_REL;
      c_push_o.data_src = DATA_NONE;
      c_push_o.wave = c_op_i.wave;
    end else begin
      c_push_o.kind = LINK_WRITE;
      c_push_o.data_src = DATA_WC;
      c_push_o.line = line_q[push_slot];
      c_push_o.index = LinkIdxW'(push_slot);
    end
  end

  // entry states
  always_comb begin
    for (int unsigned i = 0; i < WcEntries; i++) begin
      state_d[i] = state_q[i];
      if (is_open[i] && (age_q[i] >= ctrl_i.wc_timeout || close_wave[i])) state_d[i] = WC_CLOSED;
      if (buffer_full && oldest_open == EntryW'(i)) state_d[i] = WC_CLOSED;
      if (store_open && free_slot == EntryW'(i)) state_d[i] = WC_OPEN;
      if ((push_hit || push_drain) && push_slot == EntryW'(i)) state_d[i] = WC_PUSHED;
      if (wd_done_i && wd_done_index_i == LinkIdxW'(i)) state_d[i] = WC_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      drains_q <= '0;
      match_q <= '0;
      for (int unsigned i = 0; i < WcEntries; i++) begin
        state_q[i] <= WC_FREE;
        age_q[i]   <= '0;
        older_q[i] <= '0;
      end
    end else begin
      reserved_q <= reserved_q + CountW'(a_take_i) - CountW'(c_store || c_local);
      drains_q <= drains_q + InFlightW'(int_ready_i && int_kind == INT_DRAIN) - InFlightW'(c_drain);

      // line match at T, seeing the entry opened by the op now at C
      for (int unsigned i = 0; i < WcEntries; i++) begin
        if (store_open && free_slot == EntryW'(i)) match_q[i] <= t_op_i.line == c_op_i.line;
        else match_q[i] <= t_op_i.line == line_q[i];
      end

      for (int unsigned i = 0; i < WcEntries; i++) begin
        state_q[i] <= state_d[i];
        if (state_d[i] != state_q[i]) age_q[i] <= '0;
        else if (age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
      end

      // age order, youngest on open
      if (store_open) begin
        for (int unsigned i = 0; i < WcEntries; i++) begin
          older_q[free_slot][i] <= 1'b0;
          if (EntryW'(i) != free_slot) older_q[i][free_slot] <= 1'b1;
        end
      end
    end
  end

  // entries written through by in-place atomics
  logic [            EntryW-1:0] through_head;
  logic [            EntryW-1:0] through_slot;
  logic [         WcEntries-1:0] pending_q;
  logic                          through_full;
  logic                          through_empty;
  logic [WriteThroughCountW-1:0] through_count_unused;
  logic                          through_done;

  // entry payload
  always_ff @(posedge clk_i) begin
    if (store_open) begin
      line_q[free_slot]   <= c_op_i.line;
      bytes_q[free_slot]  <= c_op_i.mask;
      waves_q[free_slot]  <= wave_onehot;
      phases_q[free_slot] <= phase;
    end
    if (store_merge) begin
      bytes_q[hit_slot] <= bytes_q[hit_slot] | c_op_i.mask;
      if (join_wave) begin
        waves_q[hit_slot]  <= waves_q[hit_slot] | wave_onehot;
        phases_q[hit_slot] <= (phases_q[hit_slot] & ~wave_onehot) | (phase & wave_onehot);
      end
    end
  end

  // entry data, one RAM per link beat with a row per entry
  logic                                      data_write;
  logic       [   EntryW-1:0]                data_row;
  line_data_t                                data_line;
  byte_mask_t                                data_mask;
  logic       [LinkBeats-1:0]                data_beat_write;
  logic       [LinkBeats-1:0]                result_beat_write;
  logic       [LinkBeats-1:0]                beat_read;
  logic       [LinkBeats-1:0][ LinkBits-1:0] beat_data;
  logic       [    BeatW-1:0]                read_beat_q;

  // store write stage
  logic       [LinkBeats-1:0]                stage_write_q;
  logic       [   EntryW-1:0]                stage_row_q;
  logic       [LinkBeats-1:0][ LinkBits-1:0] stage_line_q;
  logic       [LinkBeats-1:0][LinkBytes-1:0] stage_mask_q;

  // ram write port
  logic       [LinkBeats-1:0]                port_write;
  logic       [   EntryW-1:0]                port_row;
  logic       [LinkBeats-1:0][ LinkBits-1:0] port_line;
  logic       [LinkBeats-1:0][LinkBytes-1:0] port_mask;

  // An opening store writes the whole line, with zeros in the bytes it does not carry. Row and
  // mask are chosen from the line lookup alone, because the in-place test at C is late and
  // should reach only the write enables.
  always_comb begin
    data_write = store_open || store_merge;
    data_row   = hit_open ? hit_slot : free_slot;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      data_line[8*b+:8] = c_op_i.mask[b] ? c_data_i[8*b+:8] : 8'h00;
    end
    data_mask = hit_open ? c_op_i.mask : '1;

    for (int unsigned k = 0; k < LinkBeats; k++) begin
      data_beat_write[k]   = data_write && |data_mask[k*LinkBytes+:LinkBytes];
      result_beat_write[k] = w_amo_valid_i && |w_amo_mask_i[k*LinkBytes+:LinkBytes];
    end
  end

  // A store write is registered and reaches the macros a cycle later, because its write enable
  // is decided from the in-place test at C and the macros need their write pins early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= '0;
    end else begin
      stage_write_q <= data_beat_write;
    end
  end

  // payload loaded every cycle, so that no enable fans out from the late write decision
  always_ff @(posedge clk_i) begin
    stage_row_q  <= data_row;
    stage_line_q <= data_line;
    stage_mask_q <= data_mask;
  end

  // The in-place result comes from the data banks' W registers and goes straight to the port.
  // The stage is empty then, because a store at C in the atomic's E cycle is held at A by the
  // bank slots, and a store at C in the W cycle reaches the port a cycle after the result.
  always_comb begin
    port_write = stage_write_q | result_beat_write;
    if (w_amo_valid_i) begin
      port_row  = through_head;
      port_line = w_amo_data_i;
      port_mask = w_amo_mask_i;
    end else begin
      port_row  = stage_row_q;
      port_line = stage_line_q;
      port_mask = stage_mask_q;
    end
  end

  // Macros even where the wrapper would keep the beat in flops, because the lines in flops
  // with their byte write enables were most of the unit's cells.
  for (genvar k = 0; k < LinkBeats; k++) begin : g_beat
    assign beat_read[k] = wd_take_i && wd_beat_i[BeatW-1:0] == BeatW'(k);

    al1_ram_1r1w #(
        .Depth(WcEntries),
        .Width(LinkBits),
        .MaskWidth(LinkBytes),
        .FlopMaxBits(0)
    ) u_data (
        .clk_i,
        .re_i   (beat_read[k]),
        .raddr_i(wd_index_i[EntryW-1:0]),
        .rdata_o(beat_data[k]),
        .we_i   (port_write[k]),
        .waddr_i(port_row),
        .wdata_i(port_line[k]),
        .wmask_i(port_mask[k])
    );
  end

  // an in-place result always opens an entry, which waits for that result
  assign through_slot = free_slot;

  al1_fifo #(
      .Depth(WriteThroughDepth),
      .Width(EntryW)
  ) u_through (
      .clk_i,
      .rst_ni,
      .push_i (c_through),
      .data_i (through_slot),
      .full_o (through_full),
      .pop_i  (through_done),
      .data_o (through_head),
      .empty_o(through_empty),
      .count_o(through_count_unused)
  );

  assign through_done = w_amo_valid_i && w_amo_last_i;

  // The bit clears in the cycle the last result beat is written, so the channel reads the row
  // from the next cycle on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned i = 0; i < WcEntries; i++) begin
        if (through_done && through_head == EntryW'(i)) pending_q[i] <= 1'b0;
        if (c_through && through_slot == EntryW'(i)) pending_q[i] <= 1'b1;
      end
    end
  end

  assign wd_pending_o = pending_q[wd_index_i[EntryW-1:0]];

  // write data by link beat, the mask at once and the data from the RAM a cycle later
  always_comb begin
    logic [LinkBeats-1:0][LinkBytes-1:0] masks;
    masks = bytes_q[wd_index_i[EntryW-1:0]];
    wd_mask_o = masks[wd_beat_i[BeatW-1:0]];
  end

  always_ff @(posedge clk_i) begin
    if (wd_take_i) read_beat_q <= wd_beat_i[BeatW-1:0];
  end

  // A read never meets a write of its row in the read's cycle, so the RAM output is the newest
  // data.
  assign wd_data_o = beat_data[read_beat_q];

  assign phase_o = phase;

  // tag table copy of the sent entry
  assign sent_waves = sent_entry_i.data_src == DATA_CMB ? cmb_sent_waves_i :
      waves_q[sent_entry_i.index[EntryW-1:0]];
  assign sent_phases = sent_entry_i.data_src == DATA_CMB ? cmb_sent_phases_i :
      phases_q[sent_entry_i.index[EntryW-1:0]];

  al1_wr_track #(
      .Waves(Waves),
      .WcEntries(WcEntries),
      .CmbEntries(CmbEntries),
      .WriteTags(WriteTags),
      .RelQueueDepth(RelQueueDepth),
      .InvalDepth(InvalDepth)
  ) u_track (
      .clk_i,
      .rst_ni,
      .rel_full_o,
      .a_rel_take_i,
      .a_rel_wave_i,
      .c_valid_i,
      .c_op_i,
      .c_join_i       (join_wave || c_cmb_join_i),
      .phase_o        (phase),
      .sent_valid_i,
      .sent_tag_i,
      .sent_entry_i,
      .sent_waves_i   (sent_waves),
      .sent_phases_i  (sent_phases),
      .ack_valid_i,
      .ack_tag_i,
      .ack_error_i,
      .relflip_valid_o(relflip_valid),
      .relflip_wave_o (relflip_wave),
      .relflip_ready_i(relflip_ready),
      .sysrel_valid_o (sysrel_valid),
      .sysrel_wave_o  (sysrel_wave),
      .sysrel_ready_i (sysrel_ready),
      .inval_valid_o  (inval_valid),
      .inval_line_o   (inval_line),
      .inval_tag_o    (inval_tag),
      .inval_ready_i  (inval_ready),
      .rel_cpl_valid_o,
      .rel_cpl_ready_i,
      .rel_cpl_o,
      .release_done_o (release_done)
  );

  // Internal operations in order: invalidates, system releases, urgent drains, deferred flips,
  // other drains. An invalidate goes first because it needs no outbound queue place. Behind a
  // system release waiting for one, it could wait on a queue whose head waits for the write tag
  // it holds.
  assign drain_valid  = closed_count > CountW'(drains_q);
  assign drain_urgent = |is_stale || free_count <= reserved_q;

  always_comb begin
    int_kind = INT_DRAIN;
    int_valid_o = 1'b1;
    int_urgent_o = 1'b1;
    if (inval_valid) int_kind = INT_INVAL;
    else if (sysrel_valid) int_kind = INT_SYSREL;
    else if (drain_valid && drain_urgent) int_kind = INT_DRAIN;
    else if (relflip_valid) int_kind = INT_RELFLIP;
    else begin
      int_valid_o  = drain_valid;
      int_urgent_o = 1'b0;
    end

    int_o = '0;
    case (int_kind)
      INT_SYSREL: begin
        int_o.src  = SRC_SYSREL;
        int_o.wave = sysrel_wave;
      end
      INT_INVAL: begin
        int_o.src  = SRC_INVAL;
        int_o.line = inval_line;
      end
      INT_RELFLIP: begin
        int_o.src  = SRC_RELFLIP;
        int_o.wave = relflip_wave;
      end
      default: begin
        int_o.src  = SRC_DRAIN;
        int_o.line = line_q[oldest_closed];
      end
    endcase
    int_o.set = int_o.line[SetW-1:0];

    sysrel_ready = int_ready_i && int_kind == INT_SYSREL;
    inval_ready = int_ready_i && int_kind == INT_INVAL;
    relflip_ready = int_ready_i && int_kind == INT_RELFLIP;
  end

  assign inval_free_o = inval_ready;
  assign inval_free_index_o = inval_tag;

  always_comb begin
    perf_o = '0;
    perf_o.release_done = release_done;
  end

  logic unused_inputs;
  assign unused_inputs = ^{t_valid_i, t_op_i, c_op_i, ctrl_i.cmb_timeout, ctrl_i.sweep_pace,
                           ctrl_i.irq_enable, wd_index_i, wd_beat_i, wd_done_index_i,
                           sent_entry_i, sent_tag_i};

  // checks
  logic [WcEntries-1:0] hit_dup;
  logic                 line_dup;

  always_comb begin
    line_dup = 1'b0;
    for (int unsigned i = 0; i < WcEntries; i++) begin
      hit_dup[i] = line_hit[i] && (line_hit & ~(WcEntries'(1) << i)) != '0;
      for (int unsigned j = i + 1; j < WcEntries; j++) begin
        if ((is_open[i] || is_closed[i]) && (is_open[j] || is_closed[j]) && line_q[i] == line_q[j])
        begin
          line_dup = 1'b1;
        end
      end
    end
  end

  `AL1_ASSERT_NEVER(OneUnpushedPerLine, line_dup)
  `AL1_ASSERT_NEVER(LineHitNotUnique, (c_load || c_store) && |hit_dup)
  `AL1_ASSERT_NEVER(OpenWithoutFree, store_open && !(|is_free))
  `AL1_ASSERT_NEVER(ReservedBeyondFree, reserved_q > free_count)
  `AL1_ASSERT_NEVER(TakeWithoutAvail, a_take_i && !avail_o)
  `AL1_ASSERT_NEVER(StoreWithoutReserve, (c_store || c_local) && reserved_q == '0)
  `AL1_ASSERT_NEVER(ThroughOverflow, c_through && through_full)
  // An atomic runs in place only on a line not written since its fill, and the miss of that fill
  // pushed every entry of the line, so its result always opens a new entry.
  `AL1_ASSERT_NEVER(ThroughOnUnpushedEntry, c_through && hit_any)
  `AL1_ASSERT_NEVER(ThroughUnderflow, w_amo_valid_i && through_empty)
  `AL1_ASSERT_NEVER(
      ThroughPendingTwice,
      c_through && pending_q[through_slot] && !(through_done && through_head == through_slot))
  `AL1_ASSERT_NEVER(WdDoneWhilePending, wd_done_i && pending_q[wd_done_index_i[EntryW-1:0]])
  `AL1_ASSERT_NEVER(DrainUnderflow, c_drain && drains_q == '0)
  `AL1_ASSERT_NEVER(DrainsOverflow, int_ready_i && int_kind == INT_DRAIN && drains_q == '1)
  `AL1_ASSERT_NEVER(ReadyWithoutValid, int_ready_i && !int_valid_o)
  `AL1_ASSERT_NEVER(StoreMeetsAmoResult, |stage_write_q && w_amo_valid_i)
  `AL1_ASSERT_NEVER(ReadOfWrittenRow, wd_take_i && data_write && data_row == wd_index_i[EntryW-1:0])
  `AL1_ASSERT_NEVER(ReadOfStagedRow,
                    wd_take_i && |stage_write_q && stage_row_q == wd_index_i[EntryW-1:0])
  `AL1_ASSERT_NEVER(ReadOfResultRow,
                    wd_take_i && w_amo_valid_i && through_head == wd_index_i[EntryW-1:0])
  `AL1_ASSERT(
      TakeOnPushed,
      wd_take_i |-> 32'(wd_index_i) < WcEntries && state_q[wd_index_i[EntryW-1:0]] == WC_PUSHED && !pending_q[wd_index_i[EntryW-1:0]])
  `AL1_ASSERT(WdIndexInRange, wd_done_i |-> 32'(wd_done_index_i) < WcEntries)
  `AL1_ASSERT(WdDoneOnPushed, wd_done_i |-> state_q[wd_done_index_i[EntryW-1:0]] == WC_PUSHED)
  `AL1_ASSERT(
      SentWriteOnPushed,
      sent_valid_i && sent_entry_i.kind == LINK_WRITE && sent_entry_i.data_src == DATA_WC |-> 32'(sent_entry_i.index) < WcEntries && state_q[sent_entry_i.index[EntryW-1:0]] == WC_PUSHED)
  `AL1_ASSERT_KNOWN(PushValidKnown, c_push_valid_o)
  `AL1_ASSERT_KNOWN(IntValidKnown, int_valid_o)
  `AL1_ASSERT_INIT(EntriesInRange, WcEntries >= 2 && WcEntries <= 32)
  `AL1_ASSERT_INIT(LinkBeatsLegal, LinkBeats * LinkBytes == LineBytes && LinkBeats <= MaxLinkBeats)

`ifndef SYNTHESIS
  // entry data kept as plain flops, against which every beat read is checked
  line_data_t                shadow_q         [WcEntries];
  line_data_t                shadow_next;
  logic       [LinkBits-1:0] expected_q;
  logic                      expected_valid_q;

  // result first, because a store at C in the result's cycle is younger
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (w_amo_valid_i && w_amo_mask_i[b]) shadow_q[through_head][8*b+:8] <= w_amo_data_i[8*b+:8];
      if (data_write && data_mask[b]) shadow_q[data_row][8*b+:8] <= data_line[8*b+:8];
    end
  end

  always_comb begin
    shadow_next = shadow_q[wd_index_i[EntryW-1:0]];
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (w_amo_valid_i && w_amo_mask_i[b] && through_head == wd_index_i[EntryW-1:0]) begin
        shadow_next[8*b+:8] = w_amo_data_i[8*b+:8];
      end
      if (data_write && data_mask[b] && data_row == wd_index_i[EntryW-1:0]) begin
        shadow_next[8*b+:8] = data_line[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expected_valid_q <= 1'b0;
    else expected_valid_q <= wd_take_i;
  end

  always_ff @(posedge clk_i) begin
    if (wd_take_i) expected_q <= shadow_next[32'(wd_beat_i[BeatW-1:0])*LinkBits+:LinkBits];
  end

  `AL1_ASSERT(ReadSeesNewestBytes, expected_valid_q |-> wd_data_o == expected_q)
`endif

endmodule
