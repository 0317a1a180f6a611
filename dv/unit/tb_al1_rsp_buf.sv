module tb_al1_rsp_buf;

  localparam int unsigned Cases = 2;
  localparam int unsigned Cycles = 40000;

  logic                    clk;
  logic        [Cases-1:0] done;
  int unsigned             errors[Cases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // large link: two 64-byte beats per line
  tb_al1_rsp_buf_case #(
      .Mshrs     (64),
      .WriteTags (64),
      .LinkBytes (64),
      .RspLines  (6),
      .Cycles    (Cycles),
      .SeedOffset(0)
  ) u_case_large (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  // small link: four 32-byte beats per line
  tb_al1_rsp_buf_case #(
      .Mshrs     (16),
      .WriteTags (32),
      .LinkBytes (32),
      .RspLines  (4),
      .Cycles    (Cycles),
      .SeedOffset(1)
  ) u_case_small (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_al1_rsp_buf seed %0d", seed);

    wait (&done);
    failures = 0;
    for (int unsigned i = 0; i < Cases; i++) begin
      if (errors[i] != 0) failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d of %0d cases", failures, Cases);
      $fatal(1);
    end
  end

endmodule
