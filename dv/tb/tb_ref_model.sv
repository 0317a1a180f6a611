module tb_ref_model
  import al1_pkg::*;
#(
    parameter int unsigned Waves = 32,
    parameter int unsigned EpochW = 12,
    parameter int unsigned AcqLatency = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // front side
    input logic req_valid_i,
    input logic req_ready_i,
    input req_t req_i,
    input logic rsp_valid_i,
    input logic rsp_ready_i,
    input rsp_t rsp_i,
    input logic acq_cpl_valid_i,
    input logic acq_cpl_ready_i,
    input cpl_t acq_cpl_i,
    input logic rel_cpl_valid_i,
    input logic rel_cpl_ready_i,
    input cpl_t rel_cpl_i,

    // link, as seen between the block and the L2 model
    input logic      link_req_valid_i,
    input link_req_t link_req_i,
    input logic      link_rsp_valid_i,
    input link_rsp_t link_rsp_i,
    input logic      link_rsp_credit_i,

    // writes and reads performed by the L2 model
    input logic        wr_valid_i,
    input line_addr_t  wr_line_i,
    input byte_mask_t  wr_mask_i,
    input line_data_t  wr_data_i,
    input logic        wr_remote_i,
    input logic        wr_failed_i,
    input logic        rd_valid_i,
    input line_addr_t  rd_line_i,
    input int unsigned l2_errors_i
);

  localparam int unsigned WaveSlots = 1 << WaveW;

  // A release completion first offered this many cycles after an error acknowledgement beat
  // may report it, and the first one offered WriteErrorLatest or more cycles after must. Both are
  // signed, because a completion offered before the acknowledgement has a negative age.
  localparam int WriteErrorEarliest = 5;
  localparam int WriteErrorLatest = 6;

  // VER_ATOMIC is a device or system atomic (performed by L2), VER_ATOMIC_WG a workgroup one;
  // VER_DEAD is a store that L2 acknowledged with an error and never performed
  typedef enum logic [2:0] {
    VER_INIT      = 3'd0,
    VER_LOCAL     = 3'd1,
    VER_REMOTE    = 3'd2,
    VER_ATOMIC    = 3'd3,
    VER_ATOMIC_WG = 3'd4,
    VER_DEAD      = 3'd5
  } ver_kind_e;

  // one value of one byte; t_l2 is the cycle it reached L2 (-1 while only in the L1)
  typedef struct packed {
    logic [7:0] value;
    ver_kind_e  kind;
    logic [5:0] wave;
    longint     seq;
    longint     t_vis;
    longint     t_l2;
  } version_t;

  typedef version_t version_q_t[$];

  typedef struct packed {
    longint     seq;
    longint     t_acc;
    longint     acq_seq;
    line_addr_t line;
    byte_mask_t mask;
    logic       illegal;
    logic       system;
    logic       atomic;
  } load_t;

  typedef struct packed {
    longint seq;
    longint t_acc;
    logic   illegal;
    scope_e scope;
  } sync_t;

  typedef struct packed {
    logic [5:0] wave;
    int         remaining;
  } store_t;

  // A write-type link message: its kind and the newest request it can contain. A write or
  // reduction acknowledged with the error flag before the L2 reported it failed keeps its place
  // with the cycle of that acknowledgement, because the L2 can name its bytes only once the write
  // data has arrived.
  typedef struct packed {
    link_kind_e kind;
    link_tag_t  tag;
    amo_e       amo;
    logic       wide;
    longint     bound;
    logic       early;
    longint     acked_at;
  } write_msg_t;

  typedef struct packed {
    amo_e amo;
    logic wide;
    logic ret;
  } amo_class_t;

  typedef write_msg_t write_msg_q_t[$];

  typedef struct packed {
    longint     seq;
    logic [5:0] wave;
  } sys_rel_t;

  typedef struct packed {
    longint seq;
    longint offered;
    logic   error;
  } rel_event_t;

  typedef load_t load_q_t[$];
  typedef sync_t sync_q_t[$];
  typedef link_tag_t tag_q_t[$];
  typedef longint seq_q_t[$];

  // byte histories, keyed by line * LineBytes + byte, in coherence order
  version_q_t history[longint];
  int unsigned first_pending[longint];
  line_addr_t lines[$];
  bit line_known[line_addr_t];

  // outstanding front-side operations per wave slot
  load_q_t load_q[WaveSlots];
  sync_q_t acq_q[WaveSlots];
  sync_q_t rel_q[WaveSlots];
  longint last_acq[WaveSlots];
  longint acq_first_valid[longint];
  longint acq_accept[longint];
  store_t stores[longint];
  bit unperformed[WaveSlots][longint];

  // status visible to the tests
  longint cycle;
  longint seq;
  int unsigned fail_count;
  bit failed_reported;
  int unsigned load_responses;
  int unsigned error_responses;
  int unsigned acq_done[WaveSlots];
  int unsigned rel_done[WaveSlots];
  int unsigned acq_max_latency;
  int unsigned acq_checked;
  int unsigned write_msgs[line_addr_t];
  int unsigned sys_acq_msgs;
  int unsigned sys_rel_msgs;
  int unsigned sys_rel_acks;
  int unsigned sys_rel_done;
  int unsigned sys_acq_legal;
  int unsigned sys_rel_legal;
  longint rsp_data_beats;
  longint rsp_beats;
  longint rsp_credits_returned;
  longint last_progress;

  // knobs
  bit allow_load_error;
  bit allow_rel_error;
  bit check_acq_latency;
  longint acq_ready_low;

  bit sys_rel_tag[link_tag_t];

  // System messages acknowledged with the error flag. A system release owns the tag of its
  // message when it was the only one whose writes were acknowledged as the message left, and it
  // must then complete with the error flag when that acknowledgement carries it. An owner of -1
  // marks a message that more than one release could have sent.
  bit sys_acq_tag[link_tag_t];
  sys_rel_t sys_rel_owner[link_tag_t];
  bit sys_rel_failed[longint];
  int unsigned sys_acq_errors;
  int unsigned sys_rel_errors;

  // atomics: old values a returning atomic must see, lane operations and link messages
  line_data_t atomic_old[longint];
  int unsigned atomic_lane_ops;
  int unsigned reduce_lane_ops;
  int unsigned reduce_msgs;
  int unsigned atomic_msgs;
  int unsigned reduce_msgs_line[line_addr_t];
  write_msg_q_t write_order[line_addr_t];
  amo_class_t atomic_class[longint];
  int unsigned l2_errors_seen;
  line_data_t atomic_operands[longint];

  // Lane operations of the front side end up applied by L2 or dead (failed or lost in a reset),
  // each exactly once. Remote operations are applied in the order the remote units posted them.
  typedef struct packed {
    logic       reduce;
    line_addr_t line;
    byte_mask_t mask;
    line_data_t data;
    amo_e       amo;
    logic       wide;
  } remote_op_t;

  remote_op_t remote_expect[$];
  int unsigned remote_met_pending;

  // A workgroup atomic performed in place works on the L1 copy: L2's line as of one read, plus
  // every write of this block since. The copy may therefore lack remote operations that L2 applied
  // after the read, but none that it applied before the wave's last acquire took effect.
  // wg_limit[s] is the newest L2 cycle whose remote operations the copy of atomic s held. An open
  // atomic has no entry, is computed with NoLimit (every remote operation, which is also what an
  // atomic performed by L2 sees) and is checked against every limit it can still have.
  localparam longint NoLimit = 64'h7fff_ffff_ffff_ffff;
  localparam int unsigned MaxChoices = 4096;
  longint wg_acq[longint];
  longint wg_limit[longint];
  line_data_t wg_old_allowed[longint][$];
  longint remote_last[line_addr_t];
  longint read_at[line_addr_t][$];
  longint open_seq[$];
  longint open_limits[longint][$];
  int unsigned open_choices;
  version_q_t saved_history[LineBytes];
  line_data_t saved_old[longint];
  int unsigned remote_met_workgroup;
  int unsigned wg_remote_skipped;
  int unsigned wg_remote_taken;
  int unsigned wg_choice_checks;
  bit [255:0] load_allowed[LineBytes];
  bit load_near_dead;
  bit load_lenient;
  longint lane_ops_applied;
  longint lane_ops_dead;
  longint remote_ops_issued;
  longint remote_ops_applied;
  longint remote_lane_ops_issued;
  longint remote_lane_ops_applied;

  // Returning atomics whose response completes with the error flag. An atomic performed by L2 is
  // owned by its tag until its response completes, so that an error on it (a cut-off, or a beat
  // beyond the credits) is owed to the right wave. Atomics with an empty mask leave no version to
  // match, so they wait per line until a message claims them.
  typedef struct packed {
    longint     seq;
    logic [5:0] wave;
  } owner_t;

  typedef struct packed {
    longint     seq;
    logic [5:0] wave;
    scope_e     scope;
    amo_e       amo;
    logic       wide;
  } empty_atomic_t;

  typedef empty_atomic_t empty_atomic_q_t[$];

  bit atomic_failed[longint];
  owner_t atomic_owner[link_tag_t];

  // A returning atomic answered while earlier stores or atomics of its words were still pending
  // is checked on the assumption that they will be performed, and held with their seqs. When one
  // of them fails, it is checked again on the values without it, because its old value must
  // leave out a failed write, which the L1 cannot know when it answers in place.
  typedef struct packed {
    load_t ld;
    rsp_t  r;
  } atomic_check_t;

  atomic_check_t atomic_checks[$];
  bit atomic_check_ahead[longint][longint];
  int unsigned atomic_checks_held;
  int unsigned atomic_rechecks;
  bit atomic_msg_claimed[longint];
  empty_atomic_q_t empty_atomics[line_addr_t];
  bit empty_claimed[longint];
  int unsigned atomic_errors_owed;

  // data response being assembled at the L1, outstanding data tags, and the beats that spent
  // one of the L2's response credits
  localparam int unsigned LinkBeats = LineBytes / al1_cfg_pkg::LinkBytes;
  localparam int unsigned RspCredits = al1_cfg_pkg::RspLines * LinkBeats;
  bit assembly_active;
  link_tag_t assembly_tag;
  int unsigned assembly_next;
  bit assembly_error;
  bit data_tag_open[link_tag_t];
  longint rsp_beats_credited;

  // An atomic performed at L2 is never computed in the L1, so no load returns the result of one
  // that failed, not even within the grace after its error.
  bit never_loaded[longint];

  // Error acknowledgements taken before the L2 named the failed write. While one is open, a
  // store that it may carry excuses a release, which is then remembered under the store's seq
  // and fails the test if the store is performed or fails by another message. The error
  // accounting of a release offered after such an acknowledgement waits, in the wave's order,
  // until every one of them up to its offer is named. A load may skip a version that an open one
  // may carry.
  int unsigned early_open;
  int unsigned early_acks;
  int unsigned early_named;
  int unsigned early_excused;
  int unsigned early_lenient_loads;
  int unsigned rel_deferred_total;
  bit naming_early;
  longint excused[longint];
  line_addr_t store_line[longint];
  rel_event_t rel_deferred[WaveSlots][$];

  // Stores that L2 never performed (acknowledged with an error, or lost in a reset). A load
  // accepted at or after dead_after[seq] must not return their bytes. A failed store waits in
  // write_error_at, keyed by its seq and holding the cycle its error acknowledgement reached the
  // L1, until a release of its wave reports it.
  longint dead_after[longint];
  logic [5:0] failed_wave[longint];
  longint write_error_at[WaveSlots][longint];
  longint rel_offered_at[WaveSlots];
  seq_q_t failed_on_tag[link_tag_t];
  int unsigned dead_grace;

  // loads that would have read a failed store's bytes, accepted from dead_grace to 15 cycles
  // after its error acknowledgement, so that a test can tell it reached the bound
  longint dead_acked_at[longint];
  int unsigned dead_near_loads;
  longint reset_cycle;

  // load errors must follow an error data response for their line when strict_load_errors is set
  line_addr_t read_tag_line[link_tag_t];
  longint error_fill_at[line_addr_t];
  bit strict_load_errors;

  // traffic for the event counters: legal loads, and every completion on the two lanes
  longint loads_legal;
  longint acq_completed;
  longint rel_completed;

  // Line age, from the ports alone. Every read on the link is kept in link order with the first
  // and the last legal load of its line that can have allocated its MSHR, and every legal acquire
  // in front-side order. Advances are counted from these as a lower bound, so the count never
  // wraps and never rests on the block's own epochs.
  localparam longint RetireAge = longint'(1) << (EpochW - 2);
  localparam int unsigned AgeReadsShown = 8;
  localparam int unsigned AgeReadWindow = 32;

  typedef struct packed {
    longint seq;
    longint t_acc;
  } age_event_t;

  typedef struct packed {
    line_addr_t line;
    link_tag_t  tag;
    longint     t_sent;
    longint     first;
    longint     last;
    logic       done;
    logic       good;
  } age_read_t;

  typedef age_event_t age_event_q_t[$];
  typedef int age_index_q_t[$];

  age_event_q_t age_loads[line_addr_t];
  longint age_first[line_addr_t];
  age_read_t age_reads[$];
  age_index_q_t age_line_reads[line_addr_t];
  int age_read_of_tag[link_tag_t];
  age_event_q_t age_acqs;
  longint age_checked;
  longint age_refused;
  int unsigned age_refused_on[line_addr_t];

  // system release order: write tags per line in link order, and the tags each store still
  // waits on for its acknowledgement
  sys_rel_t sys_rel_wait[$];
  tag_q_t line_write_tags[line_addr_t];
  bit store_unacked[longint][link_tag_t];
  logic [5:0] store_wave[longint];
  seq_q_t tag_stores[link_tag_t];
  bit ack_errors_seen;

  logic rsp_hold_q;
  rsp_t rsp_held_q;
  logic acq_hold_q;
  cpl_t acq_held_q;
  logic rel_hold_q;
  cpl_t rel_held_q;

  initial begin
    cycle = 0;
    seq = 0;
    fail_count = 0;
    failed_reported = 0;
    load_responses = 0;
    error_responses = 0;
    acq_max_latency = 0;
    acq_checked = 0;
    sys_acq_msgs = 0;
    sys_rel_msgs = 0;
    sys_rel_acks = 0;
    sys_rel_done = 0;
    sys_acq_legal = 0;
    sys_rel_legal = 0;
    sys_acq_errors = 0;
    sys_rel_errors = 0;
    rsp_data_beats = 0;
    rsp_beats = 0;
    rsp_credits_returned = 0;
    rsp_beats_credited = 0;
    assembly_active = 0;
    last_progress = 0;
    allow_load_error = 0;
    allow_rel_error = 0;
    check_acq_latency = 1;
    acq_ready_low = 0;
    l2_errors_seen = 0;
    atomic_lane_ops = 0;
    reduce_lane_ops = 0;
    reduce_msgs = 0;
    atomic_msgs = 0;
    ack_errors_seen = 0;
    atomic_errors_owed = 0;
    atomic_checks_held = 0;
    atomic_rechecks = 0;
    early_open = 0;
    early_acks = 0;
    early_named = 0;
    early_excused = 0;
    early_lenient_loads = 0;
    rel_deferred_total = 0;
    naming_early = 0;
    dead_grace = 5;
    dead_near_loads = 0;
    reset_cycle = 1;
    strict_load_errors = 0;
    loads_legal = 0;
    acq_completed = 0;
    rel_completed = 0;
    lane_ops_applied = 0;
    lane_ops_dead = 0;
    remote_ops_issued = 0;
    remote_ops_applied = 0;
    remote_lane_ops_issued = 0;
    remote_lane_ops_applied = 0;
    remote_met_pending = 0;
    remote_met_workgroup = 0;
    wg_remote_skipped = 0;
    wg_remote_taken = 0;
    wg_choice_checks = 0;
    age_checked = 0;
    age_refused = 0;
    for (int w = 0; w < WaveSlots; w++) begin
      last_acq[w] = -1;
      rel_offered_at[w] = 0;
      acq_done[w] = 0;
      rel_done[w] = 0;
    end
  end

  function automatic void fail(string msg);
    /* verilator no_inline_task */
    fail_count++;
    if (!failed_reported) begin
      failed_reported = 1;
      $display("TEST FAILED");
    end
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic longint key(line_addr_t line, int unsigned b);
    return longint'(line) * LineBytes + b;
  endfunction

  function automatic logic [7:0] byte_of(line_data_t data, int unsigned b);
    return data[8*b+:8];
  endfunction

  // a line enters the model with the value L2 holds before this L1 touches it
  function automatic void init_line(line_addr_t line, line_data_t data);
    /* verilator no_inline_task */
    version_t v;
    if (line_known.exists(line)) return;
    line_known[line] = 1;
    lines.push_back(line);
    for (int unsigned b = 0; b < LineBytes; b++) begin
      v = '{value: byte_of(data, b), kind: VER_INIT, wave: '0, seq: -1, t_vis: 0, t_l2: 0};
      history[key(line, b)] = {v};
      first_pending[key(line, b)] = 1;
    end
  endfunction

  function automatic bit known(line_addr_t line);
    return line_known.exists(line);
  endfunction

  // atomic masks are whole words, and whole aligned word pairs at 64 bits
  function automatic bit amo_mask_ok(byte_mask_t mask, logic wide);
    /* verilator no_inline_task */
    for (int unsigned k = 0; k < LineWords; k++) begin
      if (mask[4*k+:4] != 4'h0 && mask[4*k+:4] != 4'hf) return 0;
    end
    if (wide) begin
      for (int unsigned e = 0; e < LineBytes / 8; e++) begin
        if (mask[8*e+:8] != 8'h00 && mask[8*e+:8] != 8'hff) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit illegal(req_t r);
    if (r.op > OP_RELEASE || r.scope == 2'd3 || r.wave >= Waves) return 1;
    if (r.op == OP_ATOMIC) return r.amo > AMO_XOR || !amo_mask_ok(r.mask, r.amo_wide);
    return 0;
  endfunction

  // one element of an atomic, computed independently of the L2 model
  function automatic logic [63:0] amo_apply(amo_e amo, logic wide, logic [63:0] old,
                                            logic [63:0] operand);
    /* verilator no_inline_task */
    logic [63:0] a;
    logic [63:0] b;
    logic signed_less;
    logic unsigned_less;
    a = wide ? old : {32'h0, old[31:0]};
    b = wide ? operand : {32'h0, operand[31:0]};
    unsigned_less = a < b;
    if (wide) signed_less = $signed(a) < $signed(b);
    else signed_less = $signed(a[31:0]) < $signed(b[31:0]);
    case (amo)
      AMO_ADD:  return a + b;
      AMO_SMIN: return signed_less ? a : b;
      AMO_SMAX: return signed_less ? b : a;
      AMO_UMIN: return unsigned_less ? a : b;
      AMO_UMAX: return unsigned_less ? b : a;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      default:  return a ^ b;
    endcase
  endfunction

  function automatic bit returns_data(req_t r);
    return r.op == OP_LOAD || (r.op == OP_ATOMIC && r.amo_return);
  endfunction

  function automatic int unsigned outstanding();
    /* verilator no_inline_task */
    int unsigned n = 0;
    for (int w = 0; w < WaveSlots; w++) begin
      n += load_q[w].size() + acq_q[w].size() + rel_q[w].size() + rel_deferred[w].size();
    end
    return n;
  endfunction

  function automatic void dump();
    /* verilator no_inline_task */
    for (int w = 0; w < WaveSlots; w++) begin
      if (load_q[w].size() != 0) begin
        $display("  wave %0d: %0d loads, oldest seq %0d line %h accepted at %0d", w,
                 load_q[w].size(), load_q[w][0].seq, load_q[w][0].line, load_q[w][0].t_acc);
      end
      if (acq_q[w].size() != 0) begin
        $display("  wave %0d: %0d acquires, oldest seq %0d accepted at %0d", w, acq_q[w].size(),
                 acq_q[w][0].seq, acq_q[w][0].t_acc);
      end
      if (rel_q[w].size() != 0) begin
        $display("  wave %0d: %0d releases, oldest seq %0d scope %0d accepted at %0d", w,
                 rel_q[w].size(), rel_q[w][0].seq, rel_q[w][0].scope, rel_q[w][0].t_acc);
      end
    end
  endfunction

  function automatic int unsigned unperformed_stores();
    int unsigned n = 0;
    for (int w = 0; w < WaveSlots; w++) n += unperformed[w].num();
    return n;
  endfunction

  // newest value of a byte in coherence order
  function automatic logic [7:0] newest(line_addr_t line, int unsigned b);
    /* verilator no_inline_task */
    longint k = key(line, b);
    for (int i = history[k].size() - 1; i > 0; i--) begin
      if (history[k][i].kind != VER_DEAD) return history[k][i].value;
    end
    return history[k][0].value;
  endfunction

  function automatic line_data_t model_line(line_addr_t line);
    line_data_t data;
    for (int unsigned b = 0; b < LineBytes; b++) data[8*b+:8] = newest(line, b);
    return data;
  endfunction

  // end of test: every store performed and L2 equal to the model
  function automatic void check_final_line(line_addr_t line, line_data_t l2_data);
    /* verilator no_inline_task */
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      if (first_pending[k] != history[k].size()) begin
        fail($sformatf(
             "line %h byte %0d: %0d accepted stores never reached L2",
             line,
             b,
             history[k].size() - first_pending[k]
             ));
        return;
      end
      if (byte_of(l2_data, b) != newest(line, b)) begin
        fail($sformatf(
             "line %h byte %0d: L2 holds %h, model expects %h",
             line,
             b,
             byte_of(
                 l2_data, b
             ),
             newest(
                 line, b
             )
             ));
        return;
      end
    end
  endfunction

  // accepted store: a new local version of every enabled byte
  function automatic void accept_store(req_t r);
    /* verilator no_inline_task */
    int n = 0;
    if (!line_known.exists(r.line)) begin
      fail($sformatf("store to line %h that the testbench never initialised", r.line));
      return;
    end
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (r.mask[b]) begin
        version_t v;
        v = '{
            value: byte_of(r.data, b),
            kind: VER_LOCAL,
            wave: r.wave,
            seq: seq,
            t_vis: cycle,
            t_l2: -1
        };
        history[key(r.line, b)].push_back(v);
        n++;
      end
    end
    if (n != 0) begin
      stores[seq] = '{wave: r.wave, remaining: n};
      unperformed[r.wave][seq] = 1;
      store_line[seq] = r.line;
    end
  endfunction

  // Accepted atomic: a new version of every byte of its elements, computed on the newest value.
  // The L1 orders the atomic against every earlier request to its line. A device atomic is
  // replayed when a remote operation or a failed write lands ahead of it at L2.
  function automatic void accept_atomic(req_t r);
    /* verilator no_inline_task */
    int unsigned size = r.amo_wide ? 8 : 4;
    line_data_t old;
    int n = 0;
    if (!line_known.exists(r.line)) begin
      fail($sformatf("atomic to line %h that the testbench never initialised", r.line));
      return;
    end
    old = model_line(r.line);
    if (r.amo_return) atomic_old[seq] = old;
    atomic_class[seq] = '{amo: r.amo, wide: r.amo_wide, ret: r.amo_return};
    atomic_operands[seq] = r.data;
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      logic [63:0] value;
      if (r.mask[size*e] == 1'b0) continue;
      if (r.amo_wide) value = amo_apply(r.amo, 1'b1, old[64*e+:64], r.data[64*e+:64]);
      else value = amo_apply(r.amo, 1'b0, {32'h0, old[32*e+:32]}, {32'h0, r.data[32*e+:32]});
      atomic_lane_ops++;
      if (!r.amo_return && r.scope != SCOPE_WG) reduce_lane_ops++;
      for (int unsigned b = 0; b < size; b++) begin
        version_t v;
        v = '{
            value: value[8*b+:8],
            kind: r.scope == SCOPE_WG ? VER_ATOMIC_WG : VER_ATOMIC,
            wave: r.wave,
            seq: seq,
            t_vis: cycle,
            t_l2: -1
        };
        history[key(r.line, size*e+b)].push_back(v);
        n++;
      end
    end
    if (n != 0) begin
      stores[seq] = '{wave: r.wave, remaining: n};
      unperformed[r.wave][seq] = 1;
      store_line[seq] = r.line;
    end
  endfunction

  function automatic void performed(longint store_seq);
    /* verilator no_inline_task */
    store_t s;
    if (!stores.exists(store_seq)) return;
    s = stores[store_seq];
    s.remaining--;
    stores[store_seq] = s;
    if (s.remaining == 0) begin
      unperformed[s.wave].delete(store_seq);
      stores.delete(store_seq);
      store_line.delete(store_seq);
      excused.delete(store_seq);
    end
  endfunction

  // an open early error acknowledgement on the line whose message may carry this version
  function automatic bit early_may_carry(line_addr_t line, version_t v);
    /* verilator no_inline_task */
    if (early_open == 0 || !write_order.exists(line) || v.t_l2 >= 0) return 0;
    if (v.kind != VER_LOCAL && !is_atomic(v.kind)) return 0;
    foreach (write_order[line][i]) begin
      write_msg_t m = write_order[line][i];
      if (m.early && v.seq <= m.bound && fits_message(v, m)) return 1;
    end
    return 0;
  endfunction

  // every pending version of request s is one that an open early error acknowledgement may carry
  function automatic bit early_may_fail(longint s);
    /* verilator no_inline_task */
    line_addr_t line;
    bit found = 0;
    if (early_open == 0 || !store_line.exists(s)) return 0;
    line = store_line[s];
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      for (int i = first_pending[k]; i < history[k].size(); i++) begin
        if (history[k][i].seq != s) continue;
        if (!early_may_carry(line, history[k][i])) return 0;
        found = 1;
      end
    end
    return found;
  endfunction

  // a release passed store s on an early acknowledgement that did not carry it after all
  function automatic void excused_settled(longint s, string how);
    /* verilator no_inline_task */
    if (!excused.exists(s)) return;
    fail($sformatf(
         "a release completed at cycle %0d before store seq %0d reached L2, which %s later",
         excused[s],
         s,
         how
         ));
    excused.delete(s);
  endfunction

  // any early error acknowledgement taken at or before cycle t and not yet named
  function automatic bit early_open_by(longint t);
    /* verilator no_inline_task */
    if (early_open == 0) return 0;
    foreach (write_order[line]) begin
      foreach (write_order[line][i]) begin
        if (write_order[line][i].early && write_order[line][i].acked_at <= t) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit is_atomic(ver_kind_e kind);
    return kind == VER_ATOMIC || kind == VER_ATOMIC_WG;
  endfunction

  // A WRITE carries stores and workgroup atomics written through, a REDUCE no-return atomics of
  // its opcode and width, an ATOMIC one returning atomic. Each ends where a request of another
  // class closed its entry.
  function automatic bit fits_message(version_t v, write_msg_t m);
    /* verilator no_inline_task */
    amo_class_t c;
    if (m.kind == LINK_WRITE) return v.kind == VER_LOCAL || v.kind == VER_ATOMIC_WG;
    if (!is_atomic(v.kind) || !atomic_class.exists(v.seq)) return 0;
    c = atomic_class[v.seq];
    return c.amo == m.amo && c.wide == m.wide && c.ret == (m.kind == LINK_ATOMIC);
  endfunction

  function automatic int unsigned element_bytes(longint s);
    return atomic_class.exists(s) && atomic_class[s].wide ? 8 : 4;
  endfunction

  function automatic logic [63:0] element_of(line_data_t data, int unsigned size, int unsigned e);
    if (size == 8) return data[64*e+:64];
    return {32'h0, data[32*e+:32]};
  endfunction

  // value L2 holds for a byte: the newest performed version that did not fail
  function automatic logic [7:0] l2_value(longint k);
    /* verilator no_inline_task */
    for (int i = int'(first_pending[k]) - 1; i > 0; i--) begin
      if (history[k][i].kind != VER_DEAD) return history[k][i].value;
    end
    return history[k][0].value;
  endfunction

  function automatic logic [7:0] value_before(longint k, int index);
    /* verilator no_inline_task */
    for (int i = index - 1; i > 0; i--) begin
      if (history[k][i].kind != VER_DEAD) return history[k][i].value;
    end
    return history[k][0].value;
  endfunction

  // a lane operation is counted once, at the first byte of its element
  function automatic void count_lane(version_t v, int unsigned b, bit dead);
    if (!is_atomic(v.kind) || b % element_bytes(v.seq) != 0) return;
    if (dead) lane_ops_dead++;
    else lane_ops_applied++;
  endfunction

  function automatic int pending_index(line_addr_t line, int unsigned b, longint s);
    /* verilator no_inline_task */
    longint k = key(line, b);
    for (int i = first_pending[k]; i < history[k].size(); i++) begin
      if (history[k][i].seq == s && is_atomic(history[k][i].kind)) return i;
    end
    return -1;
  endfunction

  function automatic bit pending_atomic(line_addr_t line, int unsigned b);
    /* verilator no_inline_task */
    longint k = key(line, b);
    for (int i = first_pending[k]; i < history[k].size(); i++) begin
      if (is_atomic(history[k][i].kind)) return 1;
    end
    return 0;
  endfunction

  // the value of a word just ahead of request s in its history, failed versions left out
  function automatic logic [31:0] word_ahead(line_addr_t line, int unsigned word, longint s);
    /* verilator no_inline_task */
    logic [31:0] value = 'x;
    if (!line_known.exists(line)) return value;
    for (int unsigned t = 0; t < 4; t++) begin
      longint k = key(line, 4 * word + t);
      int at = -1;
      foreach (history[k][i]) if (history[k][i].seq == s) at = i;
      if (at < 0) return 'x;
      value[8*t+:8] = value_before(k, at);
    end
    return value;
  endfunction

  function automatic longint wg_limit_of(longint s);
    return wg_limit.exists(s) ? wg_limit[s] : NoLimit;
  endfunction

  // value of a byte just ahead of history index `index` on a copy that holds the remote
  // operations up to L2 cycle `limit`
  function automatic logic [7:0] copy_before(longint k, int index, longint limit);
    /* verilator no_inline_task */
    for (int i = index - 1; i > 0; i--) begin
      if (history[k][i].kind == VER_DEAD) continue;
      if (history[k][i].kind == VER_REMOTE && history[k][i].t_l2 > limit) continue;
      return history[k][i].value;
    end
    return history[k][0].value;
  endfunction

  // Recompute one pending atomic on the values ahead of it, in L2 order for one that L2 performs
  // and on its copy for one performed in place, and the old value a returning one must see.
  function automatic void replay_atomic(line_addr_t line, longint s);
    /* verilator no_inline_task */
    amo_class_t c = atomic_class[s];
    int unsigned size = c.wide ? 8 : 4;
    line_data_t operands = atomic_operands[s];
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      int at[8];
      bit present = 1;
      logic [63:0] old = '0;
      logic [63:0] value;
      longint limit = NoLimit;
      for (int unsigned t = 0; t < size; t++) begin
        at[t] = pending_index(line, size * e + t, s);
        if (at[t] < 0) present = 0;
      end
      if (!present) continue;
      if (history[key(line, size * e)][at[0]].kind == VER_ATOMIC_WG) limit = wg_limit_of(s);
      for (int unsigned t = 0; t < size; t++) begin
        old[8*t+:8] = copy_before(key(line, size * e + t), at[t], limit);
      end
      value = amo_apply(c.amo, c.wide, old, element_of(operands, size, e));
      for (int unsigned t = 0; t < size; t++) begin
        longint k = key(line, size * e + t);
        version_t v = history[k][at[t]];
        v.value = value[8*t+:8];
        history[k][at[t]] = v;
      end
      if (c.ret && atomic_old.exists(s)) begin
        line_data_t o = atomic_old[s];
        for (int unsigned t = 0; t < size; t++) o[8*(size*e+t)+:8] = old[8*t+:8];
        atomic_old[s] = o;
      end
    end
  endfunction

  // L2 applies the line's messages in the order they arrived, so pending device atomics are
  // replayed in request order whenever something lands or fails ahead of them. Workgroup atomics
  // are replayed too after any failed message, because a later atomic is applied to the value
  // from before the failed one, whether it runs in place or at L2.
  function automatic void replay_line(line_addr_t line, bit with_workgroup);
    /* verilator no_inline_task */
    longint order[$];
    bit listed[longint];
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      for (int i = first_pending[k]; i < history[k].size(); i++) begin
        version_t v = history[k][i];
        if ((v.kind == VER_ATOMIC || (with_workgroup && v.kind == VER_ATOMIC_WG)) &&
            !listed.exists(v.seq)) begin
          listed[v.seq] = 1;
          order.push_back(v.seq);
        end
      end
    end
    order.sort();
    foreach (order[j]) replay_atomic(line, order[j]);
  endfunction

  // Limits under which the open workgroup atomic s takes another value. Its copy came from a read
  // of the line that L2 performed after the wave's last acquire took effect, and a read sees the
  // line as it was before the remote operation of its own cycle. A limit is kept when it leaves
  // out a remote operation on the atomic's bytes that no write of this block covers and that no
  // other limit leaves out first.
  function automatic void wg_limits(line_addr_t line, longint s, ref longint limits[$]);
    /* verilator no_inline_task */
    longint t_a = acq_bound(wg_acq.exists(s) ? wg_acq[s] : -1);
    longint remotes[$];
    longint firsts[$];
    limits.delete();
    limits.push_back(NoLimit);
    if (!read_at.exists(line)) return;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      int at = pending_index(line, b, s);
      if (at < 0) continue;
      for (int i = at - 1; i > 0; i--) begin
        version_t v = history[k][i];
        if (v.kind == VER_DEAD) continue;
        if (v.kind != VER_REMOTE || v.t_l2 < t_a) break;
        remotes.push_back(v.t_l2);
      end
    end
    if (remotes.size() == 0) return;
    for (int i = read_at[line].size() - 1; i >= 0 && read_at[line][i] >= t_a; i--) begin
      longint limit = read_at[line][i] - 1;
      longint first = NoLimit;
      bit listed = 0;
      foreach (remotes[j]) if (remotes[j] > limit && remotes[j] < first) first = remotes[j];
      if (first == NoLimit) continue;
      foreach (firsts[j]) listed |= firsts[j] == first;
      if (listed) continue;
      firsts.push_back(first);
      limits.push_back(limit);
    end
  endfunction

  // the open workgroup atomics of a line up to seq bound that can take more than one value
  function automatic void find_open(line_addr_t line, longint bound);
    /* verilator no_inline_task */
    bit listed[longint];
    open_seq.delete();
    open_limits.delete();
    open_choices = 1;
    if (!remote_last.exists(line)) return;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      for (int i = first_pending[k]; i < history[k].size(); i++) begin
        version_t v = history[k][i];
        longint limits[$];
        if (v.kind != VER_ATOMIC_WG || v.seq > bound || wg_limit.exists(v.seq) ||
            listed.exists(v.seq)) begin
          continue;
        end
        listed[v.seq] = 1;
        wg_limits(line, v.seq, limits);
        if (limits.size() < 2) continue;
        open_seq.push_back(v.seq);
        open_limits[v.seq] = limits;
        if (open_choices <= MaxChoices) open_choices *= limits.size();
      end
    end
    open_seq.sort();
    if (open_choices > MaxChoices) begin
      fail($sformatf(
           "line %h has %0d open workgroup atomics with more than %0d combined values, which the model cannot try",
           line,
           open_seq.size(),
           MaxChoices
           ));
    end
  endfunction

  // Choice c of the open atomics, as a mixed-radix number with the first limit (NoLimit) of each
  // as digit zero, so choice 0 is what the model assumes when nothing is open.
  function automatic void apply_choice(line_addr_t line, int unsigned c);
    /* verilator no_inline_task */
    foreach (open_seq[j]) begin
      int unsigned n = open_limits[open_seq[j]].size();
      wg_limit[open_seq[j]] = open_limits[open_seq[j]][c%n];
      c /= n;
    end
    replay_line(line, 1'b1);
  endfunction

  function automatic longint choice_limit(longint s, int unsigned c);
    /* verilator no_inline_task */
    foreach (open_seq[j]) begin
      int unsigned n = open_limits[open_seq[j]].size();
      if (open_seq[j] == s) return open_limits[s][c%n];
      c /= n;
    end
    return NoLimit;
  endfunction

  function automatic void save_line(line_addr_t line);
    for (int unsigned b = 0; b < LineBytes; b++) saved_history[b] = history[key(line, b)];
    saved_old = atomic_old;
  endfunction

  function automatic void restore_line(line_addr_t line);
    for (int unsigned b = 0; b < LineBytes; b++) history[key(line, b)] = saved_history[b];
    atomic_old = saved_old;
    foreach (open_seq[j]) wg_limit.delete(open_seq[j]);
  endfunction

  // An atomic whose copy turned out to be the one of this limit. NoLimit becomes the present
  // cycle, because a copy that held every remote operation so far holds none that comes later.
  function automatic void fix_limit(longint s, longint limit);
    /* verilator no_inline_task */
    if (limit == NoLimit) begin
      wg_remote_taken++;
      wg_limit[s] = cycle;
    end else begin
      wg_remote_skipped++;
      wg_limit[s] = limit;
    end
  endfunction

  // a remote unit posts an operation; L2 applies them in this order
  function automatic void remote_posted(bit reduce, line_addr_t line, byte_mask_t mask,
                                        line_data_t data, amo_e amo, logic wide);
    /* verilator no_inline_task */
    remote_expect.push_back('{reduce: reduce, line: line, mask: mask, data: data, amo: amo,
                              wide: wide});
    remote_ops_issued++;
    if (reduce) begin
      int unsigned size = wide ? 8 : 4;
      for (int unsigned e = 0; e < LineBytes / size; e++) begin
        if (mask[size*e]) remote_lane_ops_issued++;
      end
    end
  endfunction

  // A remote operation applied by L2 takes its place after every performed version and ahead of
  // the pending ones, whose atomics are then replayed on it.
  function automatic void l2_remote(line_addr_t line, byte_mask_t mask, line_data_t data);
    /* verilator no_inline_task */
    bit met_workgroup = 0;
    remote_op_t op;
    line_data_t expected;
    int unsigned size;
    if (remote_expect.size() == 0) begin
      fail($sformatf("L2 applied a remote operation to line %h that no remote unit posted", line));
      return;
    end
    op = remote_expect.pop_front();
    remote_ops_applied++;
    if (op.line != line || mask != op.mask) begin
      fail($sformatf(
           "remote %s of line %h bytes %h applied as line %h bytes %h, out of order or torn",
           op.reduce ? "reduction" : "write",
           op.line,
           op.mask,
           line,
           mask
           ));
      return;
    end
    size = op.wide ? 8 : 4;
    for (int unsigned b = 0; b < LineBytes; b++) expected[8*b+:8] = l2_value(key(line, b));
    if (op.reduce) begin
      for (int unsigned e = 0; e < LineBytes / size; e++) begin
        logic [63:0] value;
        if (!op.mask[size*e]) continue;
        value = amo_apply(op.amo, op.wide, element_of(expected, size, e),
                          element_of(op.data, size, e));
        for (int unsigned t = 0; t < size; t++) expected[8*(size*e+t)+:8] = value[8*t+:8];
        remote_lane_ops_applied++;
      end
    end else begin
      for (int unsigned b = 0; b < LineBytes; b++) begin
        if (op.mask[b]) expected[8*b+:8] = byte_of(op.data, b);
      end
    end
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (op.mask[b] && byte_of(data, b) != byte_of(expected, b)) begin
        fail($sformatf(
             "remote %s of line %h byte %0d left %h in L2, expected %h",
             op.reduce ? "reduction" : "write",
             line,
             b,
             byte_of(
                 data, b
             ),
             byte_of(
                 expected, b
             )
             ));
        break;
      end
    end
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (op.mask[b] && pending_atomic(line, b)) begin
        remote_met_pending++;
        break;
      end
    end
    // a workgroup atomic pending on these bytes is replayed with its limit, like every other
    // workgroup atomic of the line that may depend on it
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      for (int i = first_pending[k]; i < history[k].size(); i++) begin
        met_workgroup |= op.mask[b] && history[k][i].kind == VER_ATOMIC_WG;
      end
    end
    if (met_workgroup) remote_met_workgroup++;
    remote_last[line] = cycle;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k;
      int unsigned fp;
      version_t v;
      if (!op.mask[b]) continue;
      k  = key(line, b);
      fp = first_pending[k];
      v = '{
          value: byte_of(expected, b),
          kind: VER_REMOTE,
          wave: '0,
          seq: -1,
          t_vis: cycle,
          t_l2: cycle
      };
      history[k].insert(fp, v);
      first_pending[k] = fp + 1;
    end
    replay_line(line, met_workgroup);
  endfunction

  // An ATOMIC message with an empty mask belongs to the oldest unclaimed returning atomic of its
  // line with an empty mask and its opcode and width. A workgroup one may have run in place
  // instead, and the model then cannot tell which request the message carries.
  function automatic bit claim_empty_atomic(line_addr_t line, write_msg_t msg, output owner_t owner);
    /* verilator no_inline_task */
    int found = -1;
    owner = '0;
    if (!empty_atomics.exists(line)) begin
      fail($sformatf("ATOMIC message with an empty mask on line %h, and no such atomic pending",
                     line));
      return 0;
    end
    foreach (empty_atomics[line][i]) begin
      empty_atomic_t a = empty_atomics[line][i];
      if (a.seq > msg.bound || a.amo != msg.amo || a.wide != msg.wide) continue;
      if (found < 0) begin
        found = i;
      end else if (empty_atomics[line][found].scope == SCOPE_WG) begin
        fail($sformatf(
             "ATOMIC message with an empty mask on line %h may carry atomic seq %0d or %0d, a workgroup atomic that may have run in place",
             line,
             empty_atomics[line][found].seq,
             a.seq
             ));
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("ATOMIC message with an empty mask on line %h matches no pending atomic",
                     line));
      return 0;
    end
    owner = '{seq: empty_atomics[line][found].seq, wave: empty_atomics[line][found].wave};
    empty_atomics[line].delete(found);
    empty_claimed[owner.seq] = 1;
    return 1;
  endfunction

  function automatic bit response_pending(logic [5:0] wave, longint s);
    foreach (load_q[wave][i]) if (load_q[wave][i].seq == s) return 1;
    return 0;
  endfunction

  // index of a performed version of request s in a byte's history, -1 if there is none
  function automatic int performed_index(longint k, longint s);
    for (int i = int'(first_pending[k]) - 1; i >= 1; i--) if (history[k][i].seq == s) return i;
    return -1;
  endfunction

  // A returning workgroup atomic that left its element unchanged also fits a write message ahead
  // of it where no pending request of its line preceded it, which then took it although the
  // atomic went to L2 in an ATOMIC of its own. When that ATOMIC is performed, it belongs to such
  // an atomic: one of its class up to the message's bound, whose value the L2's operation leaves
  // as it was, whose own message has not been seen and whose response has not returned. One that
  // ran in place fits as well, so two candidates leave the owner open and fail the test.
  function automatic bit taken_by_write(line_addr_t line, int unsigned size, int unsigned e,
                                        write_msg_t msg, logic [63:0] result,
                                        output owner_t owner);
    /* verilator no_inline_task */
    longint k0 = key(line, size * e);
    longint found[$];
    owner = '0;
    for (int at = int'(first_pending[k0]) - 1; at >= 1 && at >= int'(first_pending[k0]) - 64;
         at--) begin
      version_t v = history[k0][at];
      logic [63:0] applied;
      bit whole = 1;
      if (v.kind != VER_ATOMIC_WG || !fits_message(v, msg) || v.seq > msg.bound) continue;
      if (atomic_msg_claimed.exists(v.seq) || !response_pending(v.wave, v.seq)) continue;
      for (int unsigned t = 0; t < size; t++) begin
        longint k = key(line, size * e + t);
        int index = performed_index(k, v.seq);
        if (index < 1 || history[k][index].value != value_before(k, index)) whole = 0;
      end
      applied = amo_apply(msg.amo, msg.wide, result, element_of(atomic_operands[v.seq], size, e));
      if (size == 4) applied[63:32] = '0;
      if (!whole || applied != result) continue;
      found.push_front(v.seq);
      owner = '{seq: v.seq, wave: v.wave};
    end
    if (found.size() > 1) begin
      fail($sformatf(
           "ATOMIC tag %h on line %h element %0d may carry workgroup atomic seq %0d or %0d, which a write took with their words unchanged",
           msg.tag,
           line,
           e,
           found[0],
           found[1]
           ));
      return 0;
    end
    return found.size() == 1;
  endfunction

  // A REDUCE or ATOMIC performed by L2, matched per element: the message carries a run of the
  // line's pending operations of its class, and every byte of the element must agree on the run.
  function automatic void l2_atomic_write(line_addr_t line, byte_mask_t mask, line_data_t data,
                                          write_msg_t msg);
    /* verilator no_inline_task */
    int unsigned size = msg.wide ? 8 : 4;
    owner_t owner;
    bit owned = 0;
    if (msg.kind == LINK_ATOMIC && mask == '0) begin
      if (claim_empty_atomic(line, msg, owner)) atomic_owner[msg.tag] = owner;
      return;
    end
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      longint k0 = key(line, size * e);
      longint run[$];
      int last = -1;
      bit unchanged = 1;
      if (!mask[size*e]) continue;
      for (int i = first_pending[k0]; i < history[k0].size(); i++) begin
        version_t v = history[k0][i];
        if (!fits_message(v, msg) || v.seq > msg.bound) break;
        if (msg.kind == LINK_ATOMIC && run.size() == 1) break;
        run.push_back(v.seq);
      end
      foreach (run[j]) begin
        bit same = 1;
        for (int unsigned t = 0; t < size; t++) begin
          longint k = key(line, size * e + t);
          int index = int'(first_pending[k]) + j;
          if (index >= history[k].size() || history[k][index].seq != run[j] ||
              history[k][index].value != byte_of(data, size * e + t)) begin
            same = 0;
          end
        end
        if (same) last = j;
      end
      for (int unsigned t = 0; t < size; t++) begin
        if (l2_value(key(line, size * e + t)) != byte_of(data, size * e + t)) unchanged = 0;
      end
      // an idempotent operation taken by the message before may repeat the value
      if (last < 0 && unchanged) begin
        if (msg.kind == LINK_ATOMIC && !owned &&
            taken_by_write(line, size, e, msg, element_of(data, size, e), owner)) begin
          atomic_owner[msg.tag] = owner;
          atomic_msg_claimed[owner.seq] = 1;
          owned = 1;
        end
        continue;
      end
      if (last < 0) begin
        string versions = "";
        for (int i = int'(first_pending[k0]) - 1; i < history[k0].size(); i++) begin
          if (i < 0) continue;
          versions = {
            versions,
            $sformatf(
                " %h(kind %0d seq %0d)",
                history[k0][i].value,
                history[k0][i].kind,
                history[k0][i].seq
            )
          };
        end
        fail($sformatf(
             "L2 applied message kind %0d to line %h element %0d giving %h, which no run of its pending operations up to seq %0d gives; byte %0d last performed and pending:%s",
             msg.kind,
             line,
             e,
             element_of(
                 data, size, e
             ),
             msg.bound,
             size * e,
             versions
             ));
        continue;
      end
      if (msg.kind == LINK_ATOMIC && !owned) begin
        version_t v = history[k0][first_pending[k0]];
        atomic_owner[msg.tag] = '{seq: v.seq, wave: v.wave};
        atomic_msg_claimed[v.seq] = 1;
        owned = 1;
      end
      for (int unsigned t = 0; t < size; t++) begin
        longint k = key(line, size * e + t);
        int unsigned fp = first_pending[k];
        for (int j = 0; j <= last; j++) begin
          version_t v = history[k][fp+j];
          v.t_l2 = cycle;
          history[k][fp+j] = v;
          count_lane(v, size * e + t, 0);
          excused_settled(v.seq, "L2 performed");
          performed(v.seq);
        end
        first_pending[k] = fp + last + 1;
      end
    end
    if (msg.kind == LINK_ATOMIC && !owned) begin
      $display("cycle %0d: ATOMIC tag %h on line %h performed with no owner found", cycle, msg.tag,
               line);
      for (int unsigned e = 0; e < LineBytes / size; e++) begin
        longint k0 = key(line, size * e);
        string versions = "";
        if (!mask[size*e]) continue;
        for (int i = int'(first_pending[k0]) - 4; i < history[k0].size(); i++) begin
          if (i < 0) continue;
          versions = {versions, $sformatf(" %s%h(kind %0d seq %0d wave %0d%s)",
                                          i == int'(first_pending[k0]) ? "| " : "",
                                          history[k0][i].value, history[k0][i].kind,
                                          history[k0][i].seq, history[k0][i].wave,
                                          response_pending(history[k0][i].wave,
                                                           history[k0][i].seq) ? " waiting" : "")};
        end
        $display("  element %0d gives %h, bound %0d:%s", e, element_of(data, size, e), msg.bound,
                 versions);
      end
    end
  endfunction

  // last pending version of a byte that a write message can carry with this value
  function automatic int write_match(line_addr_t line, int unsigned b, logic [7:0] value,
                                     write_msg_t msg, bit have_msg, longint cut);
    /* verilator no_inline_task */
    longint k = key(line, b);
    int unsigned fp = first_pending[k];
    bit with_atomics = 0;
    int match = -1;
    for (int i = fp; i < history[k].size(); i++) with_atomics |= is_atomic(history[k][i].kind);
    if (fp > 0) with_atomics |= is_atomic(history[k][fp-1].kind);
    if (with_atomics && have_msg) begin
      // bytes touched by atomics: only the requests this message can hold
      for (int i = fp; i < history[k].size(); i++) begin
        version_t v = history[k][i];
        if (!fits_message(v, msg) || v.seq > msg.bound || v.seq >= cut) break;
        if (v.value == value) match = i;
      end
    end else begin
      for (int i = history[k].size() - 1; i >= int'(fp); i--) begin
        if (history[k][i].seq < cut && history[k][i].value == value) return i;
      end
    end
    return match;
  endfunction

  // An in-place atomic needs a line that no store or in-place atomic has written since its fill,
  // and the read of that fill follows every earlier write of the line. A write message therefore
  // carries a workgroup atomic only as its first request. One that any pending request precedes
  // went to the L2 in a message of its own behind this one, even when it left its bytes unchanged,
  // so the cut is placed at it.
  function automatic longint inplace_cut(line_addr_t line, longint cut);
    /* verilator no_inline_task */
    longint first = NoLimit;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      if (first_pending[k] < history[k].size() && history[k][first_pending[k]].seq < first) begin
        first = history[k][first_pending[k]].seq;
      end
    end
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      for (int i = first_pending[k]; i < history[k].size() && history[k][i].seq < cut; i++) begin
        if (history[k][i].kind == VER_ATOMIC_WG && history[k][i].seq > first) begin
          cut = history[k][i].seq;
          break;
        end
      end
    end
    return cut;
  endfunction

  // A write message carries a prefix of the line's pending requests. A request that the message
  // leaves out on one of its bytes is therefore left out on all of them, and so is every later
  // one. Without this cut a workgroup atomic that left a byte unchanged would be taken by the
  // write ahead of it on that byte, although it reaches L2 in the reduction or atomic behind.
  function automatic longint write_cut(line_addr_t line, byte_mask_t mask, line_data_t data,
                                       write_msg_t msg, bit have_msg);
    /* verilator no_inline_task */
    longint cut = have_msg ? msg.bound + 1 : 64'h7fff_ffff_ffff_ffff;
    bit changed = 1;
    longint inplace;
    while (changed) begin
      changed = 0;
      for (int unsigned b = 0; b < LineBytes; b++) begin
        longint k = key(line, b);
        int next = first_pending[k];
        if (mask[b]) begin
          int match = write_match(line, b, byte_of(data, b), msg, have_msg, cut);
          if (match < 0) continue;
          next = match + 1;
        end
        if (next < history[k].size() && history[k][next].seq < cut) begin
          cut = history[k][next].seq;
          changed = 1;
        end
      end
      inplace = inplace_cut(line, cut);
      if (inplace < cut) begin
        cut = inplace;
        changed = 1;
      end
    end
    return cut;
  endfunction

  // whether every byte of a write message matches the line's pending requests, as l2_write
  // matches them
  function automatic bit write_fits(line_addr_t line, byte_mask_t mask, line_data_t data,
                                    write_msg_t msg);
    /* verilator no_inline_task */
    longint cut = write_cut(line, mask, data, msg, 1'b1);
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      int unsigned fp = first_pending[k];
      if (!mask[b]) continue;
      if (write_match(line, b, byte_of(data, b), msg, 1'b1, cut) >= 0) continue;
      if (fp > 0 && is_atomic(history[k][fp-1].kind) && history[k][fp-1].value == byte_of(data, b))
        continue;
      return 0;
    end
    return 1;
  endfunction

  // A write message carries the results of in-place atomics. The open ones it may carry take the
  // first choice under which every byte of the message matches. A returning one keeps the old
  // values of every choice that matches, because its response may show any of them.
  function automatic void resolve_write(line_addr_t line, byte_mask_t mask, line_data_t data,
                                        write_msg_t msg, ref longint resolved[$]);
    /* verilator no_inline_task */
    int fit = -1;
    line_data_t olds[longint][$];
    resolved.delete();
    find_open(line, msg.bound);
    if (open_seq.size() == 0 || open_choices > MaxChoices) return;
    wg_choice_checks++;
    save_line(line);
    for (int unsigned c = 0; c < open_choices; c++) begin
      apply_choice(line, c);
      if (!write_fits(line, mask, data, msg)) continue;
      if (fit < 0) fit = c;
      foreach (open_seq[j]) begin
        longint s = open_seq[j];
        bit listed = 0;
        if (!atomic_old.exists(s)) continue;
        if (olds.exists(s)) foreach (olds[s][i]) listed |= olds[s][i] == atomic_old[s];
        if (!listed) olds[s].push_back(atomic_old[s]);
      end
    end
    restore_line(line);
    if (fit < 0) return;
    foreach (open_seq[j]) begin
      longint s = open_seq[j];
      resolved.push_back(s);
      if (olds.exists(s) && olds[s].size() > 1) wg_old_allowed[s] = olds[s];
    end
    apply_choice(line, fit);
  endfunction

  // An atomic that the write did not carry is open again. One that it carried keeps its limit.
  function automatic void settle_write(line_addr_t line, longint resolved[$]);
    /* verilator no_inline_task */
    bit reopened = 0;
    foreach (resolved[j]) begin
      longint s = resolved[j];
      bit pending = 0;
      for (int unsigned b = 0; b < LineBytes; b++) pending |= pending_index(line, b, s) >= 0;
      if (pending) begin
        wg_limit.delete(s);
        wg_old_allowed.delete(s);
        reopened = 1;
      end else if (wg_limit[s] == NoLimit) begin
        wg_remote_taken++;
      end else begin
        wg_remote_skipped++;
      end
    end
    if (reopened) replay_line(line, 1'b1);
  endfunction

  // the word of a byte, version by version, with the operands of its atomics
  function automatic void dump_word(line_addr_t line, int unsigned b);
    /* verilator no_inline_task */
    int unsigned w0 = b & ~32'd3;
    longint k0 = key(line, w0);
    for (int i = 0; i < history[k0].size(); i++) begin
      version_t v = history[k0][i];
      logic [31:0] value = '0;
      string operand = "";
      for (int unsigned t = 0; t < 4; t++) begin
        longint k = key(line, w0 + t);
        if (i < history[k].size() && history[k][i].seq == v.seq) value[8*t+:8] = history[k][i].value;
      end
      if (atomic_operands.exists(v.seq) && atomic_class.exists(v.seq)) begin
        operand = $sformatf(" amo %0d wide %0d operand %h", atomic_class[v.seq].amo,
                            atomic_class[v.seq].wide, atomic_operands[v.seq][32*(w0/4)+:32]);
      end
      $display("  word %0d index %0d%s: %h kind %0d seq %0d wave %0d visible %0d l2 %0d%s%s", w0 / 4,
               i, i == int'(first_pending[k0]) ? " (first pending)" : "", value, v.kind, v.seq,
               v.wave, v.t_vis, v.t_l2, operand,
               dead_acked_at.exists(v.seq) ? $sformatf(" error acknowledged at %0d", dead_acked_at[v.seq]) : "");
    end
  endfunction

  // a write performed by L2
  function automatic void l2_write(line_addr_t line, byte_mask_t mask, line_data_t data,
                                   bit remote);
    /* verilator no_inline_task */
    write_msg_t msg;
    bit have_msg = 0;
    link_tag_t tag;
    bit has_tag = 0;
    longint cut;
    longint resolved[$];
    if (!line_known.exists(line)) begin
      fail($sformatf("L2 performed a write to line %h that no request touched", line));
      return;
    end
    if (remote) begin
      l2_remote(line, mask, data);
      return;
    end
    // L2 performs the messages of one line in the order they arrived
    if (write_order.exists(line) && write_order[line].size() != 0) begin
      msg = write_order[line].pop_front();
      have_msg = 1;
    end
    if (have_msg && msg.early) begin
      fail($sformatf("L2 performed the write tag %h on line %h that it acknowledged with the error flag",
                     msg.tag, line));
      early_open--;
    end
    if (line_write_tags.exists(line) && line_write_tags[line].size() != 0) begin
      tag = line_write_tags[line].pop_front();
      has_tag = 1;
    end
    if (have_msg && msg.kind != LINK_WRITE) begin
      l2_atomic_write(line, mask, data, msg);
      return;
    end
    if (have_msg) resolve_write(line, mask, data, msg, resolved);
    cut = have_msg ? write_cut(line, mask, data, msg, 1'b1) : 64'h7fff_ffff_ffff_ffff;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k;
      int unsigned fp;
      int match;
      if (!mask[b]) continue;
      k  = key(line, b);
      fp = first_pending[k];
      match = write_match(line, b, byte_of(data, b), msg, have_msg, cut);
      // an atomic that leaves its word unchanged repeats the value already performed
      if (match < 0 && fp > 0) begin
        version_t last = history[k][fp-1];
        if (is_atomic(last.kind) && last.value == byte_of(data, b)) continue;
      end
      if (match < 0) begin
        string versions = "";
        for (int i = (fp > 0 ? fp - 1 : 0); i < history[k].size(); i++) begin
          versions = {
            versions,
            $sformatf(
                " %h(kind %0d seq %0d)",
                history[k][i].value,
                history[k][i].kind,
                history[k][i].seq
            )
          };
        end
        dump_word(line, b);
        fail($sformatf(
             "L2 write of line %h byte %0d value %h (message kind %0d, requests up to seq %0d) matches no pending accepted store or atomic; last performed and pending:%s",
             line,
             b,
             byte_of(
                 data, b
             ),
             have_msg ? int'(msg.kind) : -1,
             have_msg ? msg.bound : -1,
             versions
             ));
        continue;
      end
      for (int i = fp; i <= match; i++) begin
        version_t v = history[k][i];
        v.t_l2 = cycle;
        history[k][i] = v;
        if (has_tag && v.kind == VER_LOCAL) wait_ack(v.seq, v.wave, tag);
        count_lane(v, b, 0);
        excused_settled(v.seq, "L2 performed");
        performed(v.seq);
      end
      first_pending[k] = match + 1;
    end
    settle_write(line, resolved);
  endfunction

  // one pending version that L2 never performed
  function automatic void kill_version(longint k, int index, int unsigned b,
                                       ref logic [5:0] died[longint]);
    /* verilator no_inline_task */
    version_t v = history[k][index];
    if (!naming_early) excused_settled(v.seq, "failed in another message");
    count_lane(v, b, 1);
    died[v.seq] = v.wave;
    v.kind = VER_DEAD;
    history[k][index] = v;
    performed(v.seq);
  endfunction

  // A workgroup atomic that left its element unchanged also fits a write message ahead of it
  // where no pending request of its line preceded it, which then took it although the atomic went
  // to L2 in a message of its own. When that message fails, the atomic is taken back from the
  // write and dies. Returns whether it did.
  function automatic bit take_back_from_write(line_addr_t line, int unsigned size, int unsigned e,
                                              write_msg_t msg, logic [63:0] sent,
                                              ref logic [5:0] died[longint]);
    /* verilator no_inline_task */
    longint k0 = key(line, size * e);
    int at = int'(first_pending[k0]) - 1;
    version_t v;
    logic [63:0] operand;
    if (at < 1) return 0;
    v = history[k0][at];
    if (v.kind != VER_ATOMIC_WG || v.seq > msg.bound || !fits_message(v, msg)) return 0;
    operand = element_of(atomic_operands[v.seq], size, e);
    if (operand != sent) return 0;
    for (int unsigned t = 0; t < size; t++) begin
      longint k = key(line, size * e + t);
      int index = int'(first_pending[k]) - 1;
      if (index < 1 || history[k][index].seq != v.seq ||
          history[k][index].value != value_before(k, index)) begin
        return 0;
      end
    end
    for (int unsigned t = 0; t < size; t++) begin
      longint k = key(line, size * e + t);
      int index = int'(first_pending[k]) - 1;
      version_t dead = history[k][index];
      dead.kind = VER_DEAD;
      dead.t_l2 = -1;
      history[k][index] = dead;
    end
    lane_ops_applied--;
    lane_ops_dead++;
    died[v.seq] = v.wave;
    return 1;
  endfunction

  // A REDUCE or ATOMIC that failed: per element, the run of pending operations whose combined
  // operand the message carried.
  function automatic void atomic_msg_failed(line_addr_t line, byte_mask_t mask, line_data_t data,
                                            write_msg_t msg, ref logic [5:0] died[longint]);
    /* verilator no_inline_task */
    int unsigned size = msg.wide ? 8 : 4;
    owner_t owner;
    if (msg.kind == LINK_ATOMIC && mask == '0) begin
      if (claim_empty_atomic(line, msg, owner)) died[owner.seq] = owner.wave;
      return;
    end
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      longint k0 = key(line, size * e);
      longint run[$];
      logic [63:0] combined;
      logic [63:0] sent = element_of(data, size, e);
      int last = -1;
      if (!mask[size*e]) continue;
      for (int i = first_pending[k0]; i < history[k0].size(); i++) begin
        version_t v = history[k0][i];
        if (!fits_message(v, msg) || v.seq > msg.bound) break;
        if (msg.kind == LINK_ATOMIC && run.size() == 1) break;
        run.push_back(v.seq);
      end
      foreach (run[j]) begin
        logic [63:0] operand = element_of(atomic_operands[run[j]], size, e);
        combined = j == 0 ? operand : amo_apply(msg.amo, msg.wide, combined, operand);
        if (size == 4) combined[63:32] = '0;
        if (combined == sent) last = j;
      end
      if (last < 0 && take_back_from_write(line, size, e, msg, sent, died)) continue;
      if (last < 0) begin
        fail($sformatf(
             "failed message kind %0d on line %h element %0d carries %h, which no run of its pending operations gives",
             msg.kind,
             line,
             e,
             sent
             ));
        continue;
      end
      for (int unsigned t = 0; t < size; t++) begin
        longint k = key(line, size * e + t);
        int unsigned fp = first_pending[k];
        for (int j = 0; j <= last; j++) begin
          if (fp + j >= history[k].size() || history[k][fp+j].seq != run[j]) begin
            fail($sformatf("line %h byte %0d: failed message does not cover its element evenly",
                           line, size * e + t));
            break;
          end
          kill_version(k, fp + j, size * e + t, died);
        end
        first_pending[k] = fp + last + 1;
      end
    end
  endfunction

  // the prefix of the line's pending requests that a failed write message carried
  function automatic longint failed_write_cut(line_addr_t line, byte_mask_t mask, line_data_t data,
                                              write_msg_t msg);
    /* verilator no_inline_task */
    longint cut = msg.bound + 1;
    bit changed = 1;
    longint inplace;
    while (changed) begin
      changed = 0;
      for (int unsigned b = 0; b < LineBytes; b++) begin
        longint k = key(line, b);
        int next = first_pending[k];
        if (mask[b]) begin
          int match = -1;
          for (int i = first_pending[k]; i < history[k].size(); i++) begin
            version_t v = history[k][i];
            if (!fits_message(v, msg) || v.seq >= cut) break;
            if (v.value == byte_of(data, b)) match = i;
          end
          if (match < 0) continue;
          next = match + 1;
        end
        if (next < history[k].size() && history[k][next].seq < cut) begin
          cut = history[k][next].seq;
          changed = 1;
        end
      end
      inplace = inplace_cut(line, cut);
      if (inplace < cut) begin
        cut = inplace;
        changed = 1;
      end
    end
    return cut;
  endfunction

  // a write that L2 acknowledged with an error, or an atomic it answered with a data error: the
  // pending versions it carried die
  function automatic void l2_write_failed(line_addr_t line, byte_mask_t mask, line_data_t data);
    /* verilator no_inline_task */
    write_msg_t msg;
    bit have_msg = 0;
    link_tag_t tag;
    bit has_tag = 0;
    logic [5:0] died[longint];
    longint resolved[$];
    if (!line_known.exists(line)) begin
      fail($sformatf("L2 failed a write to line %h that no request touched", line));
      return;
    end
    if (write_order.exists(line) && write_order[line].size() != 0) begin
      msg = write_order[line].pop_front();
      have_msg = 1;
    end
    if (line_write_tags.exists(line) && line_write_tags[line].size() != 0) begin
      tag = line_write_tags[line].pop_front();
      has_tag = 1;
    end
    naming_early = have_msg && msg.early;
    if (have_msg && msg.kind != LINK_WRITE) begin
      atomic_msg_failed(line, mask, data, msg, died);
    end else begin
      longint cut;
      // the in-place atomics that the message carries take the copy under which it matches
      if (have_msg) resolve_write(line, mask, data, msg, resolved);
      cut = have_msg ? failed_write_cut(line, mask, data, msg) : 64'h7fff_ffff_ffff_ffff;
      for (int unsigned b = 0; b < LineBytes; b++) begin
        longint k;
        int unsigned fp;
        int match = -1;
        if (!mask[b]) continue;
        k  = key(line, b);
        fp = first_pending[k];
        for (int i = fp; i < history[k].size(); i++) begin
          version_t v = history[k][i];
          if (have_msg) begin
            if (!fits_message(v, msg) || v.seq > msg.bound || v.seq >= cut) break;
          end else if (v.kind != VER_LOCAL) begin
            continue;
          end
          if (v.value == byte_of(data, b)) match = i;
        end
        if (match < 0) begin
          string versions = "";
          for (int i = (fp > 0 ? fp - 1 : 0); i < history[k].size(); i++) begin
            versions = {versions, $sformatf(" %h(kind %0d seq %0d)", history[k][i].value,
                                            history[k][i].kind, history[k][i].seq)};
          end
          fail($sformatf(
               "failed L2 write of line %h byte %0d value %h (requests up to seq %0d) matches no pending accepted store; last performed and pending:%s",
               line,
               b,
               byte_of(
                   data, b
               ),
               have_msg ? msg.bound : -1,
               versions
               ));
          continue;
        end
        for (int i = fp; i <= match; i++) begin
          if (history[k][i].kind == VER_LOCAL || history[k][i].kind == VER_ATOMIC_WG) begin
            kill_version(k, i, b, died);
          end
        end
        first_pending[k] = match + 1;
      end
      settle_write(line, resolved);
    end
    naming_early = 0;
    if (have_msg && msg.early) begin
      // its error acknowledgement has already reached the L1
      early_open--;
      early_named++;
      foreach (died[s]) begin
        dead_after[s] = msg.acked_at + dead_grace;
        dead_acked_at[s] = msg.acked_at;
        write_error_at[died[s]][s] = msg.acked_at;
      end
      replay_line(line, 1'b1);
      recheck_atomics(line, died);
      flush_deferred();
      return;
    end
    foreach (died[s]) begin
      if (!dead_after.exists(s)) dead_after[s] = 64'h7fff_ffff_ffff_ffff;
      if (have_msg && msg.kind == LINK_ATOMIC) begin
        atomic_failed[s] = 1;
        never_loaded[s] = 1;
      end
      failed_wave[s] = died[s];
      if (has_tag) failed_on_tag[tag].push_back(s);
    end
    if (died.num() != 0 && !has_tag) begin
      fail($sformatf("failed L2 write of line %h has no write tag to time its error by", line));
    end
    replay_line(line, 1'b1);
    recheck_atomics(line, died);
  endfunction

  // the error acknowledgement reached the L1, which then invalidates the line and owes each
  // wave of the write an error on a release
  function automatic void failed_write_acked(link_tag_t tag);
    /* verilator no_inline_task */
    if (!failed_on_tag.exists(tag)) return;
    foreach (failed_on_tag[tag][i]) begin
      longint s = failed_on_tag[tag][i];
      dead_after[s] = cycle + dead_grace;
      dead_acked_at[s] = cycle;
      if (failed_wave.exists(s)) begin
        write_error_at[failed_wave[s]][s] = cycle;
        failed_wave.delete(s);
      end
    end
    failed_on_tag.delete(tag);
  endfunction

  // Reset discards every operation in flight. A store L2 had not performed by then is lost, and
  // L2's memory decides which pending versions it holds: the test calls settle_line for every
  // line while the block is still in reset.
  function automatic void forget_in_flight();
    /* verilator no_inline_task */
    atomic_checks.delete();
    atomic_check_ahead.delete();
    for (int w = 0; w < WaveSlots; w++) begin
      load_q[w].delete();
      acq_q[w].delete();
      rel_q[w].delete();
      last_acq[w] = -1;
      unperformed[w].delete();
      write_error_at[w].delete();
    end
    stores.delete();
    store_line.delete();
    excused.delete();
    for (int w = 0; w < WaveSlots; w++) rel_deferred[w].delete();
    early_open = 0;
    failed_on_tag.delete();
    failed_wave.delete();
    write_order.delete();
    atomic_owner.delete();
    atomic_msg_claimed.delete();
    empty_atomics.delete();
    empty_claimed.delete();
    wg_old_allowed.delete();
    assembly_active = 0;
    data_tag_open.delete();
    sys_rel_tag.delete();
    sys_acq_tag.delete();
    sys_rel_owner.delete();
    sys_rel_failed.delete();
    read_tag_line.delete();
    age_loads.delete();
    age_first.delete();
    age_reads.delete();
    age_line_reads.delete();
    age_read_of_tag.delete();
    age_acqs.delete();
    reset_cycle = cycle + 1;
    foreach (dead_after[s]) if (dead_after[s] > reset_cycle) dead_after[s] = reset_cycle;
    last_progress = cycle;
    sys_acq_msgs = 0;
    sys_acq_legal = 0;
    sys_rel_msgs = 0;
    sys_rel_legal = 0;
    sys_rel_acks = 0;
    sys_rel_done = 0;
    rsp_beats = 0;
    rsp_credits_returned = 0;
    rsp_beats_credited = 0;
    loads_legal = 0;
    acq_completed = 0;
    rel_completed = 0;
  endfunction

  function automatic void settle_line(line_addr_t line, line_data_t l2_data);
    /* verilator no_inline_task */
    if (!line_known.exists(line)) return;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(line, b);
      int unsigned fp = first_pending[k];
      int match = int'(fp) - 1;
      // nothing pending was performed where L2 still holds the last performed value
      for (int i = history[k].size() - 1; i >= int'(fp) && l2_value(k) != byte_of(l2_data, b); i--) begin
        if ((history[k][i].kind == VER_LOCAL || is_atomic(history[k][i].kind)) &&
            history[k][i].value == byte_of(l2_data, b)) begin
          match = i;
          break;
        end
      end
      for (int i = fp; i < history[k].size(); i++) begin
        version_t v = history[k][i];
        if (v.kind != VER_LOCAL && !is_atomic(v.kind)) continue;
        count_lane(v, b, i > match);
        if (i <= match) begin
          v.t_l2 = cycle;
        end else begin
          v.kind = VER_DEAD;
          dead_after[v.seq] = reset_cycle;
        end
        history[k][i] = v;
      end
      first_pending[k] = history[k].size();
    end
  endfunction

  function automatic void wait_ack(longint store_seq, logic [5:0] wave, link_tag_t tag);
    /* verilator no_inline_task */
    if (store_unacked.exists(store_seq) && store_unacked[store_seq].exists(tag)) return;
    store_unacked[store_seq][tag] = 1;
    store_wave[store_seq] = wave;
    tag_stores[tag].push_back(store_seq);
  endfunction

  function automatic void write_acked(link_tag_t tag, bit error);
    /* verilator no_inline_task */
    if (error) ack_errors_seen = 1;
    if (!tag_stores.exists(tag)) return;
    foreach (tag_stores[tag][i]) begin
      longint s = tag_stores[tag][i];
      if (!store_unacked.exists(s)) continue;
      store_unacked[s].delete(tag);
      if (store_unacked[s].num() == 0) begin
        store_unacked.delete(s);
        store_wave.delete(s);
      end
    end
    tag_stores.delete(tag);
  endfunction

  // every store of the wave accepted before seq performed and, unless an acknowledgement
  // error made the tag bookkeeping unreliable, acknowledged
  function automatic bit writes_acked_before(logic [5:0] wave, longint rel_seq);
    /* verilator no_inline_task */
    foreach (unperformed[wave][s]) begin
      if (s >= rel_seq) break;
      if (!early_may_fail(s)) return 0;
    end
    if (ack_errors_seen) return 1;
    foreach (store_unacked[s]) begin
      if (s >= rel_seq) break;
      if (store_wave[s] == wave) return 0;
    end
    return 1;
  endfunction

  // DR-5: a SYS_REL message leaves only after the acknowledgements of its wave's earlier writes
  function automatic void on_sys_rel_msg();
    /* verilator no_inline_task */
    int pick = -1;
    int eligible = 0;
    foreach (sys_rel_wait[i]) begin
      if (writes_acked_before(sys_rel_wait[i].wave, sys_rel_wait[i].seq)) begin
        if (pick < 0) pick = i;
        eligible++;
      end
    end
    if (pick >= 0) begin
      sys_rel_owner[link_req_i.tag] = eligible == 1 ? sys_rel_wait[pick] : '{seq: -1, wave: '0};
    end
    if (sys_rel_wait.size() == 0) begin
      fail("SYS_REL message with no system release outstanding");
    end else if (pick < 0) begin
      fail($sformatf(
           "SYS_REL message sent before the writes of wave %0d (release seq %0d) were acknowledged",
           sys_rel_wait[0].wave,
           sys_rel_wait[0].seq
           ));
      void'(sys_rel_wait.pop_front());
    end else begin
      sys_rel_wait.delete(pick);
    end
  endfunction

  function automatic void reset_sys_rel_check();
    /* verilator no_inline_task */
    sys_rel_wait.delete();
    line_write_tags.delete();
    store_unacked.delete();
    store_wave.delete();
    tag_stores.delete();
  endfunction

  // acquire bound: the acquire has taken effect once its completion is offered, and at the
  // latest AcqLatency cycles after its handshake
  function automatic longint acq_bound(longint acq_seq);
    /* verilator no_inline_task */
    longint bound;
    if (acq_seq < 0) return reset_cycle;
    bound = acq_accept[acq_seq] + AcqLatency;
    if (acq_first_valid.exists(acq_seq) && acq_first_valid[acq_seq] < bound) begin
      bound = acq_first_valid[acq_seq];
    end
    return bound;
  endfunction

  // A read leaves on the link. Reads of one line leave in the order their loads reached the
  // pipe, so its MSHR was allocated by a legal load of the line after the first load of the
  // previous read, accepted before this cycle.
  function automatic void age_read_sent(line_addr_t line, link_tag_t tag);
    /* verilator no_inline_task */
    age_read_t read;
    longint after = age_first.exists(line) ? age_first[line] : -1;
    read = '{line: line, tag: tag, t_sent: cycle, first: -1, last: -1, done: 0, good: 0};
    if (age_loads.exists(line)) begin
      while (age_loads[line].size() != 0 && age_loads[line][0].seq <= after) begin
        void'(age_loads[line].pop_front());
      end
      foreach (age_loads[line][i]) begin
        if (age_loads[line][i].t_acc >= cycle) break;
        if (read.first < 0) read.first = age_loads[line][i].seq;
        read.last = age_loads[line][i].seq;
      end
    end
    if (read.first < 0) begin
      fail($sformatf("read of line %h tag %h with no load of the line that could have missed",
                     line, tag));
      return;
    end
    age_first[line] = read.first;
    age_read_of_tag[tag] = age_reads.size();
    age_line_reads[line].push_back(age_reads.size());
    age_reads.push_back(read);
  endfunction

  function automatic void age_fill_done(link_tag_t tag, bit error);
    /* verilator no_inline_task */
    if (!age_read_of_tag.exists(tag)) return;
    age_reads[age_read_of_tag[tag]].done = 1;
    age_reads[age_read_of_tag[tag]].good = !error;
    age_read_of_tag.delete(tag);
  endfunction

  function automatic int age_acq_after(longint s);
    /* verilator no_inline_task */
    int low = 0;
    int high = age_acqs.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (age_acqs[middle].seq > s) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  function automatic int age_read_sent_after(longint t);
    /* verilator no_inline_task */
    int low = 0;
    int high = age_reads.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (age_reads[middle].t_sent > t) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // Advances that certainly took place between a read allocated at or before request from and
  // request upto, counted up to limit. The first legal acquire after the read advances, because
  // the read is an allocation since the last advance. Each further acquire counted needs a read
  // whose loads all lie between the acquire counted before and it.
  function automatic longint age_advances(longint from, longint upto, longint limit);
    /* verilator no_inline_task */
    longint count = 0;
    longint bound = from;
    while (count < limit) begin
      int a = age_acq_after(bound);
      longint next = upto;
      int scanned = 0;
      if (a >= age_acqs.size() || age_acqs[a].seq >= upto) break;
      count++;
      for (int k = age_read_sent_after(age_acqs[a].t_acc); k < age_reads.size(); k++) begin
        if (age_reads[k].first > age_acqs[a].seq && age_reads[k].last < next) begin
          next = age_reads[k].last;
        end
        if (++scanned == AgeReadWindow) break;
      end
      if (next >= upto) break;
      bound = next;
    end
    return count;
  endfunction

  // A read can have answered a load when its fill arrived without error and it was allocated
  // at or before the load, after the wave's last acquire and fewer than RetireAge advances
  // before the load. A system-scope load is answered by its own read only.
  function automatic bit age_answers(load_t ld, age_read_t read, output string why);
    /* verilator no_inline_task */
    longint at = read.last < ld.seq ? read.last : ld.seq;
    longint advances;
    why = "";
    if (!read.done || !read.good || read.first > ld.seq) begin
      why = "no fill for it";
      return 0;
    end
    if (ld.system) begin
      if (read.last < ld.seq) why = "read before the system-scope load";
      return read.last >= ld.seq;
    end
    if (at <= ld.acq_seq) begin
      why = $sformatf("allocated before acquire seq %0d", ld.acq_seq);
      return 0;
    end
    advances = age_advances(at, ld.seq, RetireAge);
    if (advances >= RetireAge) begin
      why = $sformatf("at least %0d advances old", advances);
      return 0;
    end
    return 1;
  endfunction

  // The newest read of the line that can answer the load must exist. An older filled read that
  // could not is counted, so that a test can tell the check turned down a copy.
  function automatic void check_line_age(load_t ld, logic [5:0] wave);
    /* verilator no_inline_task */
    int count = age_line_reads.exists(ld.line) ? age_line_reads[ld.line].size() : 0;
    string seen = "";
    bit answered = 0;
    age_checked++;
    for (int i = count - 1; i >= 0; i--) begin
      string why;
      age_read_t read = age_reads[age_line_reads[ld.line][i]];
      if (answered) begin
        if (read.done && read.good && read.first <= ld.seq) begin
          if (!age_answers(ld, read, why)) begin
            age_refused++;
            if (age_refused_on.exists(ld.line)) age_refused_on[ld.line]++;
            else age_refused_on[ld.line] = 1;
          end
          break;
        end
      end else if (age_answers(ld, read, why)) begin
        answered = 1;
      end else if (count - i <= AgeReadsShown) begin
        seen = {
          seen,
          $sformatf(
              " read sent at %0d for loads %0d to %0d (%s);", read.t_sent, read.first, read.last, why
          )
        };
      end
    end
    if (!answered) begin
      fail($sformatf(
           "load seq %0d wave %0d line %h accepted at %0d was answered with no read that may answer it:%s",
           ld.seq,
           wave,
           ld.line,
           ld.t_acc,
           count == 0 ? " no read of the line" : seen
           ));
    end
  endfunction

  // values that a byte of a load may return under the present history
  function automatic void load_values(load_t ld, int unsigned b, longint t_a);
    /* verilator no_inline_task */
    longint k = key(ld.line, b);
    int lower = 0;
    for (int i = 0; i < history[k].size(); i++) begin
      version_t v = history[k][i];
      bit own_l1 = v.kind == VER_LOCAL || is_atomic(v.kind);
      if ((v.t_l2 >= 0 && v.t_l2 < t_a) || (own_l1 && v.seq < ld.seq)) begin
        if (early_may_carry(ld.line, v)) load_lenient = 1;
        else lower = i;
      end
    end
    for (int i = lower; i < history[k].size(); i++) begin
      version_t v = history[k][i];
      if (v.kind == VER_DEAD && dead_acked_at.exists(v.seq) &&
          ld.t_acc >= dead_after[v.seq] && ld.t_acc < dead_acked_at[v.seq] + 16) begin
        load_near_dead = 1;
      end
      if (v.kind == VER_DEAD && (ld.t_acc >= dead_after[v.seq] || never_loaded.exists(v.seq)))
        continue;
      if (v.t_vis <= cycle) load_allowed[b][v.value] = 1'b1;
    end
  endfunction

  function automatic void collect_load_values(load_t ld, rsp_t r, longint t_a);
    /* verilator no_inline_task */
    for (int unsigned lane = 0; lane < LineWords; lane++) begin
      if (!r.lanes[lane]) continue;
      for (int unsigned b = 4 * lane; b < 4 * lane + 4; b++) load_values(ld, b, t_a);
    end
  endfunction

  // A load byte may return any version from the newest that it must see on. While workgroup
  // atomics of the line are open, every value that a choice of their copies gives is allowed.
  function automatic void check_load_data(load_t ld, rsp_t r);
    /* verilator no_inline_task */
    longint t_a;
    t_a = ld.system ? ld.t_acc : acq_bound(ld.acq_seq);
    for (int unsigned b = 0; b < LineBytes; b++) load_allowed[b] = '0;
    load_near_dead = 0;
    load_lenient = 0;
    find_open(ld.line, NoLimit);
    if (open_seq.size() == 0 || open_choices > MaxChoices) begin
      collect_load_values(ld, r, t_a);
    end else begin
      wg_choice_checks++;
      save_line(ld.line);
      for (int unsigned c = 0; c < open_choices; c++) begin
        apply_choice(ld.line, c);
        collect_load_values(ld, r, t_a);
      end
      restore_line(ld.line);
    end
    for (int unsigned lane = 0; lane < LineWords; lane++) begin
      if (!r.lanes[lane]) continue;
      for (int unsigned b = 4 * lane; b < 4 * lane + 4; b++) begin
        logic [7:0] got = byte_of(r.data, b);
        string allowed = "";
        if (load_allowed[b][got]) continue;
        for (int unsigned value = 0; value < 256; value++) begin
          if (load_allowed[b][value]) allowed = {allowed, $sformatf(" %h", value[7:0])};
        end
        fail($sformatf(
             {
               "load seq %0d wave %0d line %h byte %0d returned %h, allowed%s ",
               "(accepted %0d, acquire bound %0d)"
             },
             ld.seq,
             r.wave,
             ld.line,
             b,
             got,
             allowed,
             ld.t_acc,
             t_a
             ));
        return;
      end
    end
    if (load_near_dead) dead_near_loads++;
    if (load_lenient) early_lenient_loads++;
  endfunction

  function automatic bit lanes_equal(line_data_t old, rsp_t r);
    /* verilator no_inline_task */
    for (int unsigned lane = 0; lane < LineWords; lane++) begin
      if (r.lanes[lane] && r.data[32*lane+:32] != old[32*lane+:32]) return 0;
    end
    return 1;
  endfunction

  // A returning atomic gets exactly the value its operation was performed on. One performed in
  // place gets its copy, and the first of them that the response shows fixes its limit.
  function automatic void check_atomic_data(load_t ld, rsp_t r);
    /* verilator no_inline_task */
    line_data_t old;
    int match = -1;
    bit agree = 1;
    bit open = 0;
    if (wg_old_allowed.exists(ld.seq)) begin
      bit ok = 0;
      foreach (wg_old_allowed[ld.seq][i]) ok |= lanes_equal(wg_old_allowed[ld.seq][i], r);
      wg_old_allowed.delete(ld.seq);
      if (ok) begin
        atomic_old.delete(ld.seq);
        return;
      end
    end
    find_open(ld.line, ld.seq);
    if (open_seq.size() != 0 && open_choices <= MaxChoices) begin
      wg_choice_checks++;
      save_line(ld.line);
      for (int unsigned c = 0; c < open_choices; c++) begin
        apply_choice(ld.line, c);
        if (!atomic_old.exists(ld.seq) || !lanes_equal(atomic_old[ld.seq], r)) continue;
        if (match < 0) match = c;
        else if (choice_limit(ld.seq, c) != choice_limit(ld.seq, match)) agree = 0;
      end
      restore_line(ld.line);
      foreach (open_seq[j]) open |= open_seq[j] == ld.seq;
      if (match >= 0) begin
        if (open && agree) begin
          fix_limit(ld.seq, choice_limit(ld.seq, match));
          replay_line(ld.line, 1'b1);
        end
        atomic_old.delete(ld.seq);
        return;
      end
    end
    old = atomic_old[ld.seq];
    atomic_old.delete(ld.seq);
    for (int unsigned lane = 0; lane < LineWords; lane++) begin
      if (!r.lanes[lane]) continue;
      if (r.data[32*lane+:32] != old[32*lane+:32]) begin
        dump_word(ld.line, 4 * lane);
        fail($sformatf(
             "atomic seq %0d wave %0d line %h lane %0d returned %h, expected old value %h",
             ld.seq,
             r.wave,
             ld.line,
             lane,
             r.data[32*lane+:32],
             old[32*lane+:32]
             ));
        return;
      end
    end
  endfunction

  // seqs of the stores and atomics of this L1 still pending ahead of the atomic on its returned
  // bytes
  function automatic void atomic_ahead(load_t ld, rsp_t r, ref bit ahead[longint]);
    /* verilator no_inline_task */
    ahead.delete();
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint k = key(ld.line, b);
      int at;
      if (!r.lanes[b/4]) continue;
      at = pending_index(ld.line, b, ld.seq);
      for (int i = first_pending[k]; i < at; i++) begin
        if (history[k][i].kind == VER_LOCAL || is_atomic(history[k][i].kind)) begin
          ahead[history[k][i].seq] = 1;
        end
      end
    end
  endfunction

  function automatic bit atomic_pending(line_addr_t line, longint s);
    for (int unsigned b = 0; b < LineBytes; b++) if (pending_index(line, b, s) >= 0) return 1;
    return 0;
  endfunction

  // Held atomics of the line behind a request that has just failed are checked again. One that
  // failed in the same message is not, and keeps the old value it returned.
  function automatic void recheck_atomics(line_addr_t line, logic [5:0] died[longint]);
    /* verilator no_inline_task */
    atomic_check_t keep[$];
    foreach (atomic_checks[i]) begin
      atomic_check_t c = atomic_checks[i];
      longint s = c.ld.seq;
      bit hit = 0;
      if (c.ld.line == line) foreach (died[d]) hit |= atomic_check_ahead[s].exists(d);
      if (!hit || !atomic_pending(line, s)) begin
        keep.push_back(c);
        continue;
      end
      foreach (died[d]) atomic_check_ahead[s].delete(d);
      atomic_rechecks++;
      atomic_old[s] = '0;
      replay_atomic(line, s);
      check_atomic_data(c.ld, c.r);
      keep.push_back(c);
    end
    atomic_checks = keep;
  endfunction

  // held atomics with nothing pending ahead of them any more
  function automatic void drop_settled_checks();
    /* verilator no_inline_task */
    atomic_check_t keep[$];
    foreach (atomic_checks[i]) begin
      bit ahead[longint];
      atomic_ahead(atomic_checks[i].ld, atomic_checks[i].r, ahead);
      if (ahead.num() != 0 && atomic_pending(atomic_checks[i].ld.line, atomic_checks[i].ld.seq)) begin
        keep.push_back(atomic_checks[i]);
      end else begin
        atomic_check_ahead.delete(atomic_checks[i].ld.seq);
      end
    end
    atomic_checks = keep;
  endfunction

  function automatic void on_request(req_t r);
    /* verilator no_inline_task */
    bit bad = illegal(r);
    seq++;
    if (returns_data(r) || (bad && r.op == OP_LOAD)) begin
      load_t ld;
      ld = '{
          seq: seq,
          t_acc: cycle,
          acq_seq: last_acq[r.wave],
          line: r.line,
          mask: r.mask,
          illegal: bad,
          system: r.scope == SCOPE_SYS,
          atomic: r.op == OP_ATOMIC
      };
      load_q[r.wave].push_back(ld);
      if (!bad && r.op == OP_LOAD) begin
        loads_legal++;
        age_loads[r.line].push_back('{seq: seq, t_acc: cycle});
      end
      if (!bad && !line_known.exists(r.line)) begin
        fail($sformatf("load of line %h that the testbench never initialised", r.line));
      end
    end else if (r.op == OP_ACQUIRE) begin
      acq_q[r.wave].push_back('{seq: seq, t_acc: cycle, illegal: bad, scope: r.scope});
      acq_accept[seq] = cycle;
      if (!bad) begin
        last_acq[r.wave] = seq;
        age_acqs.push_back('{seq: seq, t_acc: cycle});
        if (r.scope == SCOPE_SYS) sys_acq_legal++;
      end
    end else if (r.op == OP_RELEASE) begin
      rel_q[r.wave].push_back('{seq: seq, t_acc: cycle, illegal: bad, scope: r.scope});
      if (!bad && r.scope == SCOPE_SYS) begin
        sys_rel_legal++;
        sys_rel_wait.push_back('{seq: seq, wave: r.wave});
      end
    end else if (r.op == OP_STORE && !bad) begin
      accept_store(r);
    end
    if (r.op == OP_ATOMIC && !bad && r.scope == SCOPE_WG) wg_acq[seq] = last_acq[r.wave];
    if (r.op == OP_ATOMIC && !bad) accept_atomic(r);
    if (r.op == OP_ATOMIC && !bad && r.amo_return && r.mask == '0) begin
      empty_atomics[r.line].push_back('{seq: seq, wave: r.wave, scope: scope_e'(r.scope),
                                       amo: amo_e'(r.amo), wide: r.amo_wide});
    end
  endfunction

  // A device or system atomic goes to L2 and returns only after L2 answered its message. A
  // workgroup one that returns unclaimed ran in place.
  function automatic void empty_atomic_returned(load_t ld);
    /* verilator no_inline_task */
    if (empty_claimed.exists(ld.seq)) begin
      empty_claimed.delete(ld.seq);
      return;
    end
    if (!empty_atomics.exists(ld.line)) return;
    foreach (empty_atomics[ld.line][i]) begin
      if (empty_atomics[ld.line][i].seq != ld.seq) continue;
      if (empty_atomics[ld.line][i].scope != SCOPE_WG) begin
        fail($sformatf(
             "atomic seq %0d line %h with an empty mask returned before L2 answered its message",
             ld.seq,
             ld.line
             ));
      end
      empty_atomics[ld.line].delete(i);
      break;
    end
  endfunction

  function automatic void on_response(rsp_t r);
    /* verilator no_inline_task */
    load_t ld;
    load_responses++;
    if (load_q[r.wave].size() == 0) begin
      fail($sformatf("response for wave %0d with no outstanding load", r.wave));
      return;
    end
    ld = load_q[r.wave].pop_front();
    if (r.lanes != lanes_of(ld.mask)) begin
      fail(
          $sformatf(
          "load seq %0d wave %0d: lanes %h, expected %h", ld.seq, r.wave, r.lanes, lanes_of(ld.mask)
          ));
    end
    for (int unsigned lane = 0; lane < LineWords; lane++) begin
      if ((!r.lanes[lane] || r.error) && r.data[32*lane+:32] != '0) begin
        fail($sformatf(
             "load seq %0d wave %0d: lane %0d carries %h, expected zero",
             ld.seq,
             r.wave,
             lane,
             r.data[32*lane+:32]
             ));
        break;
      end
    end
    if (r.error) error_responses++;
    if (ld.atomic && !ld.illegal && ld.mask == '0) empty_atomic_returned(ld);
    if (ld.atomic) atomic_msg_claimed.delete(ld.seq);
    if (ld.atomic && !ld.illegal && r.error && atomic_failed.exists(ld.seq)) begin
      atomic_failed.delete(ld.seq);
      return;
    end
    if (ld.atomic && !ld.illegal && atomic_failed.exists(ld.seq)) begin
      fail($sformatf(
           "atomic seq %0d wave %0d line %h returned without error after L2 answered it with one",
           ld.seq,
           r.wave,
           ld.line
           ));
      atomic_failed.delete(ld.seq);
      return;
    end
    if (ld.illegal) begin
      if (!r.error)
        fail($sformatf("illegal load seq %0d wave %0d returned without error", ld.seq, r.wave));
    end else if (r.error) begin
      if (strict_load_errors && !(error_fill_at.exists(ld.line) &&
                                  error_fill_at[ld.line] + 200 >= ld.t_acc)) begin
        fail($sformatf(
             "load seq %0d wave %0d line %h returned an error with no error fill of its line",
             ld.seq,
             r.wave,
             ld.line
             ));
      end else if (!allow_load_error) begin
        fail($sformatf("load seq %0d wave %0d line %h returned an error", ld.seq, r.wave, ld.line));
      end
    end else if (ld.atomic) begin
      bit ahead[longint];
      atomic_ahead(ld, r, ahead);
      check_atomic_data(ld, r);
      if (ahead.num() != 0) begin
        atomic_checks.push_back('{ld: ld, r: r});
        foreach (ahead[s]) atomic_check_ahead[ld.seq][s] = 1;
        atomic_checks_held++;
      end
    end else begin
      check_line_age(ld, r.wave);
      check_load_data(ld, r);
    end
  endfunction

  function automatic void on_acq_offer(cpl_t c);
    /* verilator no_inline_task */
    sync_t  a;
    longint latency;
    if (acq_q[c.wave].size() == 0) begin
      fail($sformatf("acquire completion for wave %0d with none outstanding", c.wave));
      return;
    end
    a = acq_q[c.wave][0];
    acq_first_valid[a.seq] = cycle;
    latency = cycle - a.t_acc;
    if (acq_ready_low < a.t_acc) begin
      acq_checked++;
      if (latency > acq_max_latency) acq_max_latency = latency;
      if (check_acq_latency && latency > AcqLatency) begin
        fail($sformatf("acquire seq %0d wave %0d took %0d cycles", a.seq, c.wave, latency));
      end
    end
  endfunction

  function automatic void on_acq_done(cpl_t c);
    /* verilator no_inline_task */
    sync_t a;
    if (acq_q[c.wave].size() == 0) return;
    a = acq_q[c.wave].pop_front();
    acq_done[c.wave]++;
    acq_completed++;
    if (c.error != a.illegal) begin
      fail($sformatf(
           "acquire seq %0d wave %0d completed with error %0d, expected %0d",
           a.seq,
           c.wave,
           c.error,
           a.illegal
           ));
    end
  endfunction

  function automatic void on_rel_offer(cpl_t c);
    /* verilator no_inline_task */
    sync_t rl;
    if (rel_q[c.wave].size() == 0) begin
      fail($sformatf("release completion for wave %0d with none outstanding", c.wave));
      return;
    end
    rl = rel_q[c.wave][0];
    rel_offered_at[c.wave] = cycle;
    if (rl.illegal) return;
    foreach (unperformed[c.wave][s]) begin
      if (s >= rl.seq) break;
      if (early_may_fail(s)) begin
        if (!excused.exists(s)) early_excused++;
        excused[s] = cycle;
        continue;
      end
      fail($sformatf(
           "release seq %0d wave %0d completes before store seq %0d reached L2", rl.seq, c.wave, s));
      break;
    end
    foreach (atomic_owner[t]) begin
      if (atomic_owner[t].wave == c.wave && atomic_owner[t].seq < rl.seq) begin
        fail($sformatf(
             "release seq %0d wave %0d completes before the response of returning atomic seq %0d",
             rl.seq,
             c.wave,
             atomic_owner[t].seq
             ));
        break;
      end
    end
    foreach (failed_wave[s]) begin
      if (s >= rl.seq) break;
      if (failed_wave[s] == c.wave) begin
        fail($sformatf(
             "release seq %0d wave %0d completes before the error acknowledgement of store seq %0d",
             rl.seq,
             c.wave,
             s
             ));
        break;
      end
    end
    if (rl.scope == SCOPE_SYS) begin
      if (sys_rel_done >= sys_rel_acks) begin
        fail($sformatf(
             "system release seq %0d wave %0d completes before its SYS_REL ack", rl.seq, c.wave));
      end
      sys_rel_done++;
    end
  endfunction

  // Every failed write is reported once per wave, by the first legal release of the wave
  // offered WriteErrorLatest cycles after its acknowledgement, or by an earlier one offered at
  // least WriteErrorEarliest cycles after it. A release accepted after the write has waited for
  // its acknowledgement, so it reports it unless an earlier release did.
  function automatic void rel_account(logic [5:0] wave, rel_event_t ev);
    /* verilator no_inline_task */
    longint due[$];
    longint may[$];
    bit sys_failed = sys_rel_failed.exists(ev.seq);
    sys_rel_failed.delete(ev.seq);
    foreach (write_error_at[wave][s]) begin
      longint age = ev.offered - write_error_at[wave][s];
      if (age >= WriteErrorLatest || s < ev.seq) due.push_back(s);
      else if (age >= WriteErrorEarliest) may.push_back(s);
    end
    if (sys_failed && !ev.error) begin
      fail($sformatf(
           "system release seq %0d wave %0d completed without error after its SYS_REL was acknowledged with the error flag",
           ev.seq,
           wave
           ));
    end else if (due.size() != 0 && !ev.error) begin
      fail($sformatf(
           "release seq %0d wave %0d completed without error, %0d cycles after the error acknowledgement of store seq %0d",
           ev.seq,
           wave,
           ev.offered - write_error_at[wave][due[0]],
           due[0]
           ));
    end else if (due.size() == 0 && may.size() == 0 && ev.error && !sys_failed &&
                 !allow_rel_error) begin
      fail($sformatf(
           "release seq %0d wave %0d completed with error, and no failed write of the wave is unreported",
           ev.seq,
           wave
           ));
    end
    if (ev.error || due.size() != 0) begin
      foreach (due[i]) write_error_at[wave].delete(due[i]);
      foreach (may[i]) write_error_at[wave].delete(may[i]);
    end
  endfunction

  // deferred releases whose early acknowledgements have all been named, in each wave's order
  function automatic void flush_deferred();
    /* verilator no_inline_task */
    for (int w = 0; w < WaveSlots; w++) begin
      while (rel_deferred[w].size() != 0 && !early_open_by(rel_deferred[w][0].offered)) begin
        rel_account(6'(w), rel_deferred[w].pop_front());
      end
    end
  endfunction

  function automatic void on_rel_done(cpl_t c);
    /* verilator no_inline_task */
    sync_t rl;
    rel_event_t ev;
    if (rel_q[c.wave].size() == 0) return;
    rl = rel_q[c.wave].pop_front();
    rel_done[c.wave]++;
    rel_completed++;
    if (rl.illegal && !c.error) begin
      fail($sformatf("illegal release seq %0d wave %0d completed without error", rl.seq, c.wave));
      return;
    end
    if (rl.illegal) return;
    ev = '{seq: rl.seq, offered: rel_offered_at[c.wave], error: c.error};
    if (rel_deferred[c.wave].size() != 0 || early_open_by(ev.offered)) begin
      rel_deferred[c.wave].push_back(ev);
      rel_deferred_total++;
      return;
    end
    rel_account(c.wave, ev);
  endfunction

  // A returning atomic whose response completes with the error flag counts as a write
  // acknowledged with an error at its last beat, or at the beat that cut it off. The wave of the
  // atomic is owed the error whether or not L2 performed it. One that L2 performed keeps its
  // result in L2, and loads may return it.
  function automatic void assembly_done(bit cut);
    /* verilator no_inline_task */
    bit error = cut || assembly_error;
    link_tag_t tag = assembly_tag;
    assembly_active = 0;
    data_tag_open.delete(tag);
    if (!tag[LinkTagW-1]) begin
      age_fill_done(tag, error);
      return;
    end
    if (failed_on_tag.exists(tag)) begin
      atomic_owner.delete(tag);
      if (error) failed_write_acked(tag);
      else fail($sformatf("returning atomic tag %h failed at L2 and completed without error", tag));
    end else if (atomic_owner.exists(tag)) begin
      owner_t owner = atomic_owner[tag];
      atomic_owner.delete(tag);
      if (error) begin
        write_error_at[owner.wave][owner.seq] = cycle;
        atomic_failed[owner.seq] = 1;
        atomic_errors_owed++;
      end
    end else if (error) begin
      fail($sformatf(
           "returning atomic tag %h completed with the error flag before L2 performed or failed it",
           tag));
    end
  endfunction

  // The credit of a beat is taken from the returns seen before its cycle, because the L2 cannot
  // spend a credit in the cycle it is returned.
  function automatic void assembly_beat();
    /* verilator no_inline_task */
    bit credited = longint'(RspCredits) + rsp_credits_returned > rsp_beats_credited;
    bit data = link_rsp_i.kind == LINK_RSP_DATA;
    bit continuing = assembly_active && data && link_rsp_i.tag == assembly_tag &&
        int'(link_rsp_i.beat) == assembly_next;
    if (credited) rsp_beats_credited++;

    // cut-off
    if (assembly_active && !continuing) begin
      if (!credited) return;
      assembly_done(1);
    end

    if (continuing) begin
      assembly_next++;
      assembly_error |= link_rsp_i.error || !credited;
    end else if (data && link_rsp_i.beat == 0 && data_tag_open.exists(link_rsp_i.tag)) begin
      assembly_active = 1;
      assembly_tag = link_rsp_i.tag;
      assembly_next = 1;
      assembly_error = link_rsp_i.error || !credited;
    end
    if (assembly_active && assembly_next == LinkBeats) assembly_done(0);
  endfunction

  // a message acknowledged with an error was never performed
  function automatic void drop_write_msg(link_tag_t tag);
    /* verilator no_inline_task */
    foreach (write_order[line]) begin
      foreach (write_order[line][i]) begin
        if (write_order[line][i].tag == tag && !write_order[line][i].early) begin
          write_order[line].delete(i);
          return;
        end
      end
    end
  endfunction

  // An error acknowledgement of a write or reduction that the L2 has not reported failed: the
  // message keeps its place in the line's order until the L2 names its bytes.
  function automatic bit mark_early(link_tag_t tag);
    /* verilator no_inline_task */
    foreach (write_order[line]) begin
      foreach (write_order[line][i]) begin
        write_msg_t m = write_order[line][i];
        if (m.tag != tag || m.early) continue;
        if (m.kind != LINK_WRITE && m.kind != LINK_REDUCE) return 0;
        m.early = 1;
        m.acked_at = cycle;
        write_order[line][i] = m;
        early_open++;
        early_acks++;
        return 1;
      end
    end
    return 0;
  endfunction

  // A system message acknowledged with the error flag was not performed. The acknowledgement of a
  // system release is owed to the release that sent it, and neither kind names a write.
  function automatic void sys_msg_acked(link_tag_t tag, bit error);
    /* verilator no_inline_task */
    if (sys_acq_tag.exists(tag)) begin
      sys_acq_tag.delete(tag);
      if (error) sys_acq_errors++;
      return;
    end
    if (!error) begin
      sys_rel_owner.delete(tag);
      return;
    end
    sys_rel_errors++;
    if (!sys_rel_owner.exists(tag)) begin
      fail($sformatf("SYS_REL tag %h acknowledged with the error flag, and no release sent it",
                     tag));
    end else if (sys_rel_owner[tag].seq < 0) begin
      fail($sformatf(
           "SYS_REL tag %h acknowledged with the error flag, and more than one release could have sent it",
           tag));
    end else begin
      sys_rel_failed[sys_rel_owner[tag].seq] = 1;
    end
    sys_rel_owner.delete(tag);
  endfunction

  function automatic void on_link();
    /* verilator no_inline_task */
    bit sys_msg = link_rsp_valid_i && link_rsp_i.kind == LINK_RSP_ACK &&
        (sys_rel_tag.exists(link_rsp_i.tag) || sys_acq_tag.exists(link_rsp_i.tag) ||
         (link_req_valid_i && link_req_i.tag == link_rsp_i.tag &&
          (link_req_i.kind == LINK_SYS_ACQ || link_req_i.kind == LINK_SYS_REL)));
    if (link_req_valid_i && (link_req_i.kind == LINK_WRITE || link_req_i.kind == LINK_REDUCE ||
                             link_req_i.kind == LINK_ATOMIC)) begin
      write_msg_t m;
      m = '{
          kind: link_req_i.kind,
          tag: link_req_i.tag,
          amo: link_req_i.amo,
          wide: link_req_i.amo_wide,
          bound: seq,
          early: 0,
          acked_at: 0
      };
      write_order[link_req_i.line].push_back(m);
    end
    if (link_rsp_valid_i && link_rsp_i.error && link_rsp_i.tag[LinkTagW-1] && !sys_msg) begin
      if (link_rsp_i.kind != LINK_RSP_ACK || !mark_early(link_rsp_i.tag)) begin
        drop_write_msg(link_rsp_i.tag);
      end
    end
    if (link_req_valid_i) begin
      case (link_req_i.kind)
        LINK_WRITE: begin
          if (write_msgs.exists(link_req_i.line)) write_msgs[link_req_i.line]++;
          else write_msgs[link_req_i.line] = 1;
        end
        LINK_REDUCE: begin
          reduce_msgs++;
          if (reduce_msgs_line.exists(link_req_i.line)) reduce_msgs_line[link_req_i.line]++;
          else reduce_msgs_line[link_req_i.line] = 1;
        end
        LINK_ATOMIC: atomic_msgs++;
        LINK_SYS_ACQ: begin
          sys_acq_msgs++;
          sys_acq_tag[link_req_i.tag] = 1;
        end
        LINK_SYS_REL: begin
          sys_rel_msgs++;
          sys_rel_tag[link_req_i.tag] = 1;
          on_sys_rel_msg();
        end
        LINK_READ: begin
          read_tag_line[link_req_i.tag] = link_req_i.line;
          age_read_sent(link_req_i.line, link_req_i.tag);
        end
        default: ;
      endcase
      case (link_req_i.kind)
        LINK_WRITE, LINK_REDUCE, LINK_ATOMIC: line_write_tags[link_req_i.line].push_back(link_req_i.tag);
        default: ;
      endcase
    end
    // a tag is outstanding from the cycle its request is on the channel, so a beat of that cycle
    // can answer it
    if (link_req_valid_i && (link_req_i.kind == LINK_READ || link_req_i.kind == LINK_ATOMIC)) begin
      data_tag_open[link_req_i.tag] = 1;
    end
    if (link_rsp_valid_i) assembly_beat();
    if (link_rsp_credit_i) rsp_credits_returned++;
    if (link_rsp_valid_i) rsp_beats++;
    if (rsp_credits_returned > rsp_beats)
      fail("more response credits returned than beats received");
    if (link_rsp_valid_i) begin
      if (sys_msg) sys_msg_acked(link_rsp_i.tag, link_rsp_i.error);
      if (link_rsp_i.kind == LINK_RSP_ACK) begin
        write_acked(link_rsp_i.tag, link_rsp_i.error && !sys_msg);
      end
      if (link_rsp_i.error && link_rsp_i.kind == LINK_RSP_ACK && !sys_msg) begin
        failed_write_acked(link_rsp_i.tag);
      end
      if (link_rsp_i.kind == LINK_RSP_DATA && link_rsp_i.error &&
          read_tag_line.exists(link_rsp_i.tag)) begin
        error_fill_at[read_tag_line[link_rsp_i.tag]] = cycle;
      end
      if (link_rsp_i.kind == LINK_RSP_DATA) rsp_data_beats++;
      else if (sys_rel_tag.exists(link_rsp_i.tag)) begin
        sys_rel_tag.delete(link_rsp_i.tag);
        sys_rel_acks++;
      end
    end
  endfunction

  // ports that hold valid until ready must keep their payload
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hold_q <= 1'b0;
      acq_hold_q <= 1'b0;
      rel_hold_q <= 1'b0;
    end else begin
      if (rsp_hold_q && (!rsp_valid_i || rsp_i != rsp_held_q))
        fail("response changed before ready");
      if (acq_hold_q && (!acq_cpl_valid_i || acq_cpl_i != acq_held_q)) begin
        fail("acquire completion changed before ready");
      end
      if (rel_hold_q && (!rel_cpl_valid_i || rel_cpl_i != rel_held_q)) begin
        fail("release completion changed before ready");
      end
      rsp_hold_q <= rsp_valid_i && !rsp_ready_i;
      rsp_held_q <= rsp_i;
      acq_hold_q <= acq_cpl_valid_i && !acq_cpl_ready_i;
      acq_held_q <= acq_cpl_i;
      rel_hold_q <= rel_cpl_valid_i && !rel_cpl_ready_i;
      rel_held_q <= rel_cpl_i;
    end
  end

  // An L2 write reported at the last edge before a reset is taken at the reset, because the
  // reset clears the report before the next edge. The operations in flight are dropped here as
  // well as at every edge in reset, because a pulse between two edges resets the block and no
  // edge sees it.
  bit running = 1'b0;

  always @(negedge rst_ni) begin
    if (running && wr_valid_i && wr_failed_i) l2_write_failed(wr_line_i, wr_mask_i, wr_data_i);
    else if (running && wr_valid_i) l2_write(wr_line_i, wr_mask_i, wr_data_i, wr_remote_i);
    if (running) begin
      reset_sys_rel_check();
      forget_in_flight();
    end
  end

  // end of test: every lane operation applied exactly once, or lost to a failed write or a reset
  function automatic void check_lane_ops();
    /* verilator no_inline_task */
    $display("lane operations: %0d issued, %0d applied, %0d failed or lost in reset; remote: %0d operations posted, %0d applied, %0d lane operations posted, %0d applied",
             atomic_lane_ops, lane_ops_applied, lane_ops_dead, remote_ops_issued,
             remote_ops_applied, remote_lane_ops_issued, remote_lane_ops_applied);
    if (longint'(atomic_lane_ops) != lane_ops_applied + lane_ops_dead) begin
      fail($sformatf(
           "%0d lane operations issued, %0d applied and %0d failed",
           atomic_lane_ops,
           lane_ops_applied,
           lane_ops_dead
           ));
    end
    if (remote_expect.size() != 0 || remote_ops_applied != remote_ops_issued ||
        remote_lane_ops_applied != remote_lane_ops_issued) begin
      fail($sformatf(
           "remote units posted %0d operations (%0d lane operations), L2 applied %0d (%0d)",
           remote_ops_issued,
           remote_lane_ops_issued,
           remote_ops_applied,
           remote_lane_ops_applied
           ));
    end
  endfunction

  // event order within a cycle: L2 effects, front side, then the outputs
  always @(posedge clk_i) begin
    running <= rst_ni;
    if (!rst_ni) begin
      reset_sys_rel_check();
      forget_in_flight();
      if (req_ready_i || rsp_valid_i || acq_cpl_valid_i || rel_cpl_valid_i || link_req_valid_i ||
          link_rsp_credit_i) begin
        fail("a port is active during reset");
      end
    end else begin
      cycle++;
      if (wr_valid_i && wr_failed_i) l2_write_failed(wr_line_i, wr_mask_i, wr_data_i);
      else if (wr_valid_i) l2_write(wr_line_i, wr_mask_i, wr_data_i, wr_remote_i);
      if (rd_valid_i) read_at[rd_line_i].push_back(cycle);
      on_link();
      if (!acq_cpl_ready_i) acq_ready_low = cycle;
      if (req_valid_i && req_ready_i) on_request(req_i);
      if (acq_cpl_valid_i && !acq_hold_q) on_acq_offer(acq_cpl_i);
      if (rel_cpl_valid_i && !rel_hold_q) on_rel_offer(rel_cpl_i);
      if (rsp_valid_i && rsp_ready_i) on_response(rsp_i);
      if (acq_cpl_valid_i && acq_cpl_ready_i) on_acq_done(acq_cpl_i);
      if (rel_cpl_valid_i && rel_cpl_ready_i) on_rel_done(rel_cpl_i);
      if (atomic_checks.size() != 0) drop_settled_checks();
      if ((req_valid_i && req_ready_i) || (rsp_valid_i && rsp_ready_i) ||
          (acq_cpl_valid_i && acq_cpl_ready_i) || (rel_cpl_valid_i && rel_cpl_ready_i) ||
          link_req_valid_i || link_rsp_valid_i || wr_valid_i) begin
        last_progress = cycle;
      end
      if (l2_errors_i != l2_errors_seen) begin
        l2_errors_seen = l2_errors_i;
        fail($sformatf("L2 model counts %0d link protocol violations", l2_errors_i));
      end
    end
  end

endmodule
