module tb_al1_fifo;

  localparam int unsigned Cases = 6;
  localparam int unsigned Cycles = 20000;

  logic                    clk;
  logic        [Cases-1:0] done;
  int unsigned             errors[Cases];
  int unsigned             pops  [Cases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_al1_fifo_case #(
      .Depth (1),
      .Width (1),
      .Cycles(Cycles)
  ) u_case_1x1 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .pops_o  (pops[0])
  );

  tb_al1_fifo_case #(
      .Depth (2),
      .Width (8),
      .Cycles(Cycles)
  ) u_case_2x8 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .pops_o  (pops[1])
  );

  tb_al1_fifo_case #(
      .Depth (3),
      .Width (5),
      .Cycles(Cycles)
  ) u_case_3x5 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .pops_o  (pops[2])
  );

  tb_al1_fifo_case #(
      .Depth (4),
      .Width (32),
      .Cycles(Cycles)
  ) u_case_4x32 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .pops_o  (pops[3])
  );

  tb_al1_fifo_case #(
      .Depth (5),
      .Width (33),
      .Cycles(Cycles)
  ) u_case_5x33 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .pops_o  (pops[4])
  );

  tb_al1_fifo_case #(
      .Depth (16),
      .Width (70),
      .Cycles(Cycles)
  ) u_case_16x70 (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .pops_o  (pops[5])
  );

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_al1_fifo seed %0d", seed);

    wait (&done);
    failures = 0;
    for (int unsigned i = 0; i < Cases; i++) begin
      $display("case %0d: %0d pops, %0d errors", i, pops[i], errors[i]);
      // a case that moved too little data cannot pass
      if (errors[i] != 0 || pops[i] < Cycles / 10) failures++;
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d cases", failures, Cases);
    $finish;
  end

endmodule
