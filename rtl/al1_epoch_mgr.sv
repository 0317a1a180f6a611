`include "al1_assert.svh"

module al1_epoch_mgr
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 64,
    parameter int unsigned Waves = 32,
    parameter int unsigned EpochW = 12,
    parameter int unsigned AcqDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // acquire completion reservation at A
    output logic acq_avail_o,
    input  logic a_acq_take_i,

    // op at T
    input pipe_op_t t_op_i,

    // op at C
    input logic     c_valid_i,
    input pipe_op_t c_op_i,
    input logic     c_miss_tagged_i,

    // epochs
    output epoch_t cur_epoch_o,
    output epoch_t c_wave_epoch_o,
    output logic   advance_o,

    // sweeper
    output logic     sweep_valid_o,
    output logic     sweep_urgent_o,
    input  logic     sweep_ready_i,
    output int_req_t sweep_o,
    input  ctrl_t    ctrl_i,

    // acquire completion lane
    output logic acq_cpl_valid_o,
    input  logic acq_cpl_ready_i,
    output cpl_t acq_cpl_o,

    output perf_event_t perf_o
);

  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned RetireAge = 1 << (EpochW - 2);
  localparam int unsigned CountW = $clog2(AcqDepth + 1);
  localparam int unsigned CplW = $bits(cpl_t);

  // Each advance owes Sets units of sweep debt, and a visit pays VisitCredit units. The credit
  // leaves room for an advance that finds the debt just below the urgent level and for one more
  // advance tagged by loads already past A, so every set is visited within RetireAge advances.
  localparam int unsigned IdleDebt = Sets / 4;
  localparam int unsigned VisitBound = ((RetireAge - 1) * Sets + 1 - IdleDebt) / (Sets + 1);
  localparam int unsigned VisitCredit = VisitBound == 0 ? 1 : VisitBound;
  localparam int unsigned UrgentDebt = VisitCredit + IdleDebt;
  localparam int unsigned DebtW = $clog2(UrgentDebt + 4 * Sets + 1);

  typedef logic [EpochW-1:0] epoch_w_t;
  typedef logic [DebtW-1:0] debt_t;

  // epoch state
  epoch_w_t             epoch_q;
  epoch_w_t [Waves-1:0] wave_epoch_q;
  logic                 tagged_q;

  logic                 c_acquire;
  logic                 c_legal;
  logic                 c_in_range;
  logic                 advance;
  epoch_w_t             epoch_next;
  epoch_w_t             clamp_epoch;
  epoch_w_t             t_wave_epoch;
  epoch_w_t             t_wave_epoch_next;
  logic                 t_in_range;
  epoch_w_t             c_wave_epoch_q;

  assign c_acquire = c_valid_i && c_op_i.src == SRC_FRONT && c_op_i.op == OP_ACQUIRE;
  assign c_legal = c_acquire && !c_op_i.illegal;
  assign advance = c_legal && tagged_q;
  assign epoch_next = epoch_q + epoch_w_t'(advance);
  assign clamp_epoch = epoch_next - epoch_w_t'(RetireAge);
  assign c_in_range = int'(c_op_i.wave) < int'(Waves);

  assign t_in_range = int'(t_op_i.wave) < int'(Waves);

  // The T op's acquire epoch is read a cycle early and carried to C, because a read at C lies
  // on the path from the C op register through the hit and merge decisions. The forward takes
  // the acquire or clamp that C writes to the same wave in the cycle between.
  always_comb begin
    t_wave_epoch = '0;
    for (int unsigned w = 0; w < Waves; w++) begin
      t_wave_epoch = t_wave_epoch | (t_op_i.wave == wave_t'(w) ? wave_epoch_q[w] : '0);
    end
  end

  always_comb begin
    if (c_legal && c_op_i.wave == t_op_i.wave) begin
      t_wave_epoch_next = epoch_next;
    end else if (advance && t_in_range && t_wave_epoch == clamp_epoch) begin
      t_wave_epoch_next = clamp_epoch + 1'b1;
    end else begin
      t_wave_epoch_next = t_wave_epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q        <= '0;
      wave_epoch_q   <= '0;
      tagged_q       <= 1'b0;
      c_wave_epoch_q <= '0;
    end else begin
      epoch_q        <= epoch_next;
      c_wave_epoch_q <= t_wave_epoch_next;
      if (advance) tagged_q <= 1'b0;
      else if (c_miss_tagged_i) tagged_q <= 1'b1;
      for (int unsigned w = 0; w < Waves; w++) begin
        if (c_legal && c_op_i.wave == wave_t'(w)) begin
          wave_epoch_q[w] <= epoch_next;
        end else if (advance && wave_epoch_q[w] == clamp_epoch) begin
          wave_epoch_q[w] <= clamp_epoch + 1'b1;
        end
      end
    end
  end

  assign cur_epoch_o = epoch_t'(epoch_q);
  assign c_wave_epoch_o = epoch_t'(c_wave_epoch_q);
  assign advance_o = advance;

  // acquire completions
  logic              acq_push;
  logic              acq_pop;
  logic              acq_full;
  logic              acq_empty;
  logic [CountW-1:0] acq_count;
  logic [CountW-1:0] acq_reserved_q;
  cpl_t              acq_push_cpl;
  logic [  CplW-1:0] acq_head;

  assign acq_push = c_acquire;
  assign acq_pop = acq_cpl_valid_o && acq_cpl_ready_i;
  assign acq_push_cpl = '{wave: c_op_i.wave, error: c_op_i.illegal};
  assign acq_avail_o = 32'(acq_count) + 32'(acq_reserved_q) < AcqDepth;

  al1_fifo #(
      .Depth(AcqDepth),
      .Width(CplW)
  ) u_acq_fifo (
      .clk_i,
      .rst_ni,
      .push_i (acq_push),
      .data_i (acq_push_cpl),
      .full_o (acq_full),
      .pop_i  (acq_pop),
      .data_o (acq_head),
      .empty_o(acq_empty),
      .count_o(acq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_reserved_q <= '0;
    end else begin
      acq_reserved_q <= acq_reserved_q + CountW'(a_acq_take_i) - CountW'(acq_push);
    end
  end

  assign acq_cpl_valid_o = !acq_empty;
  assign acq_cpl_o = cpl_t'(acq_head);

  // sweeper
  debt_t               debt_q;
  debt_t               debt_added;
  logic  [SetBits-1:0] sweep_set_q;
  logic  [        7:0] pace_count_q;
  logic                pace_due_q;
  logic                sweep_take;

  assign sweep_take = sweep_valid_o && sweep_ready_i;
  assign debt_added = debt_q + (advance ? debt_t'(Sets) : '0);
  assign sweep_valid_o = debt_q >= debt_t'(VisitCredit) || pace_due_q;
  assign sweep_urgent_o = debt_q >= debt_t'(UrgentDebt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debt_q       <= '0;
      sweep_set_q  <= '0;
      pace_count_q <= '0;
      pace_due_q   <= 1'b0;
    end else begin
      if (sweep_take) begin
        debt_q      <= debt_added > debt_t'(VisitCredit) ? debt_added - debt_t'(VisitCredit) : '0;
        sweep_set_q <= sweep_set_q + 1'b1;
      end else begin
        debt_q <= debt_added;
      end

      // fixed pace on top of the debt
      if (ctrl_i.sweep_pace == '0 || pace_count_q >= ctrl_i.sweep_pace - 1'b1) begin
        pace_count_q <= '0;
      end else begin
        pace_count_q <= pace_count_q + 1'b1;
      end
      if (ctrl_i.sweep_pace != '0 && pace_count_q >= ctrl_i.sweep_pace - 1'b1) begin
        pace_due_q <= 1'b1;
      end else if (sweep_take) begin
        pace_due_q <= 1'b0;
      end
    end
  end

  always_comb begin
    sweep_o     = '0;
    sweep_o.src = SRC_SWEEP;
    sweep_o.set = SetW'(sweep_set_q);
  end

  always_comb begin
    perf_o              = '0;
    perf_o.advance      = advance;
    perf_o.acquire_done = acq_pop;
    perf_o.sweep        = sweep_take;
  end

  logic unused_inputs;

  assign unused_inputs = ^{t_op_i, c_op_i, ctrl_i};

  // assertions
  `AL1_ASSERT_INIT(EpochWidthLegal, EpochW >= 4 && EpochW <= MaxEpochW)
  `AL1_ASSERT_INIT(WavesLegal, Waves >= 2 && Waves <= MaxWaves)
  `AL1_ASSERT_INIT(SetsLegal, Sets >= 2 && (Sets & (Sets - 1)) == 0 && Sets <= MaxSets)

  `AL1_ASSERT_KNOWN(AcqValidKnown, acq_cpl_valid_o)
  `AL1_ASSERT_KNOWN(AdvanceKnown, advance_o)
  `AL1_ASSERT(AcqTakeHasRoom, a_acq_take_i |-> acq_avail_o)
  `AL1_ASSERT(AcqPushReserved, acq_push |-> acq_reserved_q != '0 && !acq_full)
  `AL1_ASSERT(AcqReservedNoWrap, !(acq_reserved_q == '0 && acq_push && !a_acq_take_i))
  `AL1_ASSERT(AcqValidStable, acq_cpl_valid_o && !acq_cpl_ready_i |=> acq_cpl_valid_o && $stable
                              (acq_cpl_o))
  `AL1_ASSERT(LegalAcquireWave, c_legal |-> c_in_range)
  `AL1_ASSERT(AdvanceCommits, advance_o |=> epoch_q == $past(epoch_q) + 1'b1)
  `AL1_ASSERT(DebtNoOverflow, debt_added >= debt_q)
  `AL1_ASSERT(SweepUrgentIsValid, sweep_urgent_o |-> sweep_valid_o)

  // Loads are held once the debt is urgent, and loads already past A can tag one more advance,
  // so the debt never passes this bound. It stands for the ages of the lines not yet visited.
  `AL1_ASSERT(DebtBounded, 32'(debt_q) <= UrgentDebt - 1 + 2 * Sets)

`ifndef SYNTHESIS
  // the carried acquire epoch is the one a read at C gives
  epoch_w_t c_wave_read;

  always_comb begin
    c_wave_read = '0;
    for (int unsigned w = 0; w < Waves; w++) begin
      c_wave_read = c_wave_read | (c_op_i.wave == wave_t'(w) ? wave_epoch_q[w] : '0);
    end
  end

  `AL1_ASSERT(CarriedWaveEpoch, c_wave_epoch_q == c_wave_read)
`endif

  // an acquire that finds the lane drained is on it in the next cycle
  `AL1_ASSERT(AcqNextCycle,
              acq_push && acq_count == CountW'(acq_pop) |=> acq_cpl_valid_o && acq_cpl_o == $past
              (acq_push_cpl))

  // every acquire epoch stays younger than the retire threshold
  for (genvar w = 0; w < Waves; w++) begin : g_window
    `AL1_ASSERT(WaveEpochInWindow, epoch_w_t'(epoch_q - wave_epoch_q[w]) < epoch_w_t'(RetireAge))
  end

endmodule
