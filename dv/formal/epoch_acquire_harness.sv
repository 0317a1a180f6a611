module epoch_acquire_harness
  import al1_pkg::*;
#(
    parameter int unsigned Sets = 4,
    parameter int unsigned Waves = 2,
    parameter int unsigned EpochW = 4,
    parameter int unsigned AcqDepth = 4
) (
    input logic clk_i,

    // what stage A admits this cycle
    input logic  a_acquire_i,
    input logic  a_sweep_i,
    input wave_t a_wave_i,
    input logic  a_illegal_i,
    input logic  c_miss_tagged_i,
    input logic  acq_cpl_ready_i,
    input ctrl_t ctrl_i
);

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // stages T and C of the pipe
  logic        t_valid_q;
  logic        c_valid_q;
  pipe_op_t    t_op_q;
  pipe_op_t    c_op_q;
  pipe_op_t    a_op;
  logic        c_acquire;

  logic        acq_avail;
  epoch_t      cur_epoch;
  epoch_t      c_wave_epoch;
  logic        advance;
  logic        sweep_valid;
  logic        sweep_urgent;
  int_req_t    sweep;
  logic        acq_cpl_valid;
  cpl_t        acq_cpl;
  perf_event_t perf;

  always_comb begin
    a_op = '0;
    a_op.src = a_acquire_i ? SRC_FRONT : SRC_SWEEP;
    a_op.op = OP_ACQUIRE;
    a_op.wave = a_wave_i;
    a_op.illegal = a_illegal_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      t_valid_q <= a_acquire_i || a_sweep_i;
      c_valid_q <= t_valid_q;
    end
    t_op_q <= a_op;
    c_op_q <= t_op_q;
  end

  assign c_acquire = c_valid_q && c_op_q.src == SRC_FRONT;

  al1_epoch_mgr #(
      .Sets    (Sets),
      .Waves   (Waves),
      .EpochW  (EpochW),
      .AcqDepth(AcqDepth)
  ) u_epoch (
      .clk_i,
      .rst_ni(rst_n),
      .acq_avail_o(acq_avail),
      .a_acq_take_i(a_acquire_i),
      .t_op_i(t_op_q),
      .c_valid_i(c_valid_q),
      .c_op_i(c_op_q),
      .c_miss_tagged_i(c_miss_tagged_i && !c_acquire),
      .cur_epoch_o(cur_epoch),
      .c_wave_epoch_o(c_wave_epoch),
      .advance_o(advance),
      .sweep_valid_o(sweep_valid),
      .sweep_urgent_o(sweep_urgent),
      .sweep_ready_i(a_sweep_i),
      .sweep_o(sweep),
      .ctrl_i,
      .acq_cpl_valid_o(acq_cpl_valid),
      .acq_cpl_ready_i,
      .acq_cpl_o(acq_cpl),
      .perf_o(perf)
  );

  // legal stage A: one admission per cycle, an acquire only with a completion place
  always_comb begin
    if (rst_n) begin
      assume (!(a_acquire_i && a_sweep_i));
      assume (!a_acquire_i || acq_avail);
      assume (!a_sweep_i || sweep_valid);
    end
  end

  // shadow completion queue in acquire order
  cpl_t                      queue_q       [AcqDepth];
  logic [$clog2(AcqDepth+1)-1:0] count_q;
  logic                      ready_always_q;
  logic                      acquired_q;
  cpl_t                      acquired_cpl_q;
  logic                      lane_fire;

  assign lane_fire = acq_cpl_valid && acq_cpl_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < AcqDepth; e++) queue_q[e] <= '0;
      count_q        <= '0;
      ready_always_q <= 1'b1;
      acquired_q     <= 1'b0;
      acquired_cpl_q <= '0;
    end else begin
      cpl_t queue[AcqDepth];
      logic [$clog2(AcqDepth+1)-1:0] count;
      for (int unsigned e = 0; e < AcqDepth; e++) queue[e] = queue_q[e];
      count = count_q;
      if (lane_fire) begin
        for (int unsigned e = 0; e + 1 < AcqDepth; e++) queue[e] = queue[e+1];
        count = count - 1'b1;
      end
      if (c_acquire) begin
        queue[int'(count)] = '{wave: c_op_q.wave, error: c_op_q.illegal};
        count = count + 1'b1;
      end
      for (int unsigned e = 0; e < AcqDepth; e++) queue_q[e] <= queue[e];
      count_q        <= count;
      ready_always_q <= ready_always_q && acq_cpl_ready_i;
      acquired_q     <= c_acquire;
      acquired_cpl_q <= '{wave: c_op_q.wave, error: c_op_q.illegal};
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // completions leave in acquire order, none lost or repeated
      assert (acq_cpl_valid == (count_q != '0));
      assert (!acq_cpl_valid || acq_cpl == queue_q[0]);
      assert (32'(count_q) <= AcqDepth);

      // with the lane ready, an acquire taken at C is on the lane in the next cycle
      assert (!(acquired_q && ready_always_q) || (acq_cpl_valid && acq_cpl == acquired_cpl_q));
    end
  end

  logic unused;
  assign unused = ^{cur_epoch, c_wave_epoch, advance, sweep_urgent, sweep, perf};

endmodule
