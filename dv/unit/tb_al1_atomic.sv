module tb_al1_atomic;

  localparam int unsigned Cases = 2;

  logic                    clk;
  logic                    alu_done;
  int unsigned             alu_errors;
  int unsigned             alu_checks;
  logic        [Cases-1:0] done;
  int unsigned             errors     [Cases];
  int unsigned             messages   [Cases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_al1_atomic_alu u_alu (
      .clk_i   (clk),
      .done_o  (alu_done),
      .errors_o(alu_errors),
      .checks_o(alu_checks)
  );

  tb_al1_atomic_case #(
      .Waves     (32),
      .CmbEntries(16),
      .WriteTags (64),
      .LinkBytes (64)
  ) u_case_large (
      .clk_i     (clk),
      .done_o    (done[0]),
      .errors_o  (errors[0]),
      .messages_o(messages[0])
  );

  tb_al1_atomic_case #(
      .Waves     (8),
      .CmbEntries(4),
      .WriteTags (32),
      .LinkBytes (32)
  ) u_case_small (
      .clk_i     (clk),
      .done_o    (done[1]),
      .errors_o  (errors[1]),
      .messages_o(messages[1])
  );

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_al1_atomic seed %0d", seed);

    wait (alu_done && &done);
    failures = 0;
    $display("alu: %0d vectors, %0d errors", alu_checks, alu_errors);
    if (alu_errors != 0 || alu_checks == 0) failures++;
    for (int unsigned i = 0; i < Cases; i++) begin
      $display("case %0d: %0d messages, %0d errors", i, messages[i], errors[i]);
      // a case that sent too few messages cannot pass
      if (errors[i] != 0 || messages[i] < 200) failures++;
    end
    if (failures != 0) $fatal(1, "TEST FAILED: %0d of %0d checks", failures, Cases + 1);
    $display("TEST PASSED");
    $finish;
  end

endmodule
