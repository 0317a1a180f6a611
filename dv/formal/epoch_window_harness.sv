module epoch_window_harness
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 4,
    parameter int unsigned Waves = 2,
    parameter int unsigned EpochW = 4,
    parameter bit CheckLine = 1'b0,
    localparam int unsigned SetBits = $clog2(Sets)
) (
    input logic clk_i,

    // what stage A admits this cycle
    input logic [2:0] a_kind_i,
    input wave_t      a_wave_i,
    input logic       a_illegal_i,
    input logic       c_load_misses_i,
    input logic       acq_cpl_ready_i,
    input ctrl_t      ctrl_i,

    // the tracked line, installed by a fill at C
    input logic               install_i,
    input logic [EpochW-1:0]  install_epoch_i,
    input logic [SetBits-1:0] line_set_i
);

  localparam logic [2:0] KindNone = 3'd0;
  localparam logic [2:0] KindSweep = 3'd1;
  localparam logic [2:0] KindAcquire = 3'd2;
  localparam logic [2:0] KindLoad = 3'd3;
  localparam logic [2:0] KindFill = 3'd4;
  localparam int unsigned RetireAge = 1 << (EpochW - 2);
  localparam int unsigned HalfRange = 1 << (EpochW - 1);
  localparam int unsigned IdleDebt = Sets / 4;
  localparam int unsigned VisitBound = ((RetireAge - 1) * Sets + 1 - IdleDebt) / (Sets + 1);
  localparam int unsigned VisitCredit = VisitBound == 0 ? 1 : VisitBound;
  localparam int unsigned DebtBound = VisitCredit + IdleDebt - 1 + 2 * Sets;

  typedef logic [EpochW-1:0] epoch_w_t;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // stages T and C of the pipe
  logic     [        2:0] t_kind_q;
  logic     [        2:0] c_kind_q;
  pipe_op_t             t_op_q;
  pipe_op_t             c_op_q;
  pipe_op_t             a_op;
  int_req_t             sweep;

  logic                 acq_avail;
  epoch_t               cur_epoch;
  epoch_t               c_wave_epoch;
  logic                 advance;
  logic                 sweep_valid;
  logic                 sweep_urgent;
  logic                 acq_cpl_valid;
  cpl_t                 acq_cpl;
  perf_event_t          perf;

  always_comb begin
    a_op = '0;
    a_op.src = a_kind_i == KindSweep ? SRC_SWEEP : a_kind_i == KindFill ? SRC_FILL : SRC_FRONT;
    a_op.op = a_kind_i == KindAcquire ? OP_ACQUIRE : OP_LOAD;
    a_op.wave = a_wave_i;
    a_op.illegal = a_illegal_i;
    a_op.line = line_addr_t'(sweep.set);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t_kind_q <= KindNone;
      c_kind_q <= KindNone;
    end else begin
      t_kind_q <= a_kind_i;
      c_kind_q <= t_kind_q;
    end
    t_op_q <= a_op;
    c_op_q <= t_op_q;
  end

  al1_epoch_mgr #(
      .Sets  (Sets),
      .Waves (Waves),
      .EpochW(EpochW)
  ) u_epoch (
      .clk_i,
      .rst_ni(rst_n),
      .acq_avail_o(acq_avail),
      .a_acq_take_i(a_kind_i == KindAcquire),
      .t_op_i(t_op_q),
      .c_valid_i(c_kind_q != KindNone),
      .c_op_i(c_op_q),
      .c_miss_tagged_i(c_kind_q == KindLoad && c_load_misses_i),
      .cur_epoch_o(cur_epoch),
      .c_wave_epoch_o(c_wave_epoch),
      .advance_o(advance),
      .sweep_valid_o(sweep_valid),
      .sweep_urgent_o(sweep_urgent),
      .sweep_ready_i(a_kind_i == KindSweep),
      .sweep_o(sweep),
      .ctrl_i,
      .acq_cpl_valid_o(acq_cpl_valid),
      .acq_cpl_ready_i,
      .acq_cpl_o(acq_cpl),
      .perf_o(perf)
  );

  // legal stage A
  always_comb begin
    if (rst_n) begin
      assume (a_kind_i <= KindFill);
      // the sweeper is admitted only when it asks
      assume (a_kind_i != KindSweep || sweep_valid);
      // an acquire needs a completion place
      assume (a_kind_i != KindAcquire || acq_avail);
      // an urgent sweeper goes ahead of loads
      assume (a_kind_i != KindLoad || !sweep_urgent);
      // wave slots of the build only
      assume (32'(a_wave_i) < Waves);
    end
  end

  // the tracked line: installed by a fill with the epoch of its open MSHR, retired by a sweeper
  // visit of its set once its age has reached the retire threshold
  logic                 line_valid_q;
  epoch_w_t             line_epoch_q;
  logic [SetBits-1:0]   line_set_q;
  epoch_w_t             epoch_now;
  epoch_w_t             line_age;
  logic                 c_sweep_hit;

  assign epoch_now = cur_epoch[EpochW-1:0];
  assign line_age = epoch_now - line_epoch_q;
  assign c_sweep_hit = c_kind_q == KindSweep && c_op_q.line[SetBits-1:0] == line_set_q;

  always_comb begin
    if (rst_n) begin
      // an open MSHR is younger than the retire threshold
      assume (!install_i || (c_kind_q == KindFill && !line_valid_q
              && epoch_w_t'(epoch_now - install_epoch_i) < epoch_w_t'(RetireAge)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
      line_epoch_q <= '0;
      line_set_q   <= '0;
    end else if (install_i) begin
      line_valid_q <= 1'b1;
      line_epoch_q <= install_epoch_i;
      line_set_q   <= line_set_i;
    end else if (c_sweep_hit && line_age >= epoch_w_t'(RetireAge)) begin
      line_valid_q <= 1'b0;
    end
  end

  // acquire epoch of the wave at C, read directly
  epoch_w_t c_wave_read;

  always_comb begin
    c_wave_read = '0;
    for (int unsigned w = 0; w < Waves; w++) begin
      if (c_op_q.wave == wave_t'(w)) c_wave_read = u_epoch.wave_epoch_q[w];
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      assert (c_wave_epoch == epoch_t'(c_wave_read));
      if (CheckLine) begin
        assert (!line_valid_q || line_age < epoch_w_t'(HalfRange));
      end else begin
        assert (32'(u_epoch.debt_q) <= DebtBound);
        for (int unsigned w = 0; w < Waves; w++) begin
          assert (epoch_w_t'(epoch_now - u_epoch.wave_epoch_q[w]) < epoch_w_t'(RetireAge));
        end
      end
    end
  end

  logic unused;
  assign unused = ^{advance, acq_cpl_valid, acq_cpl, perf, sweep_urgent};

endmodule
