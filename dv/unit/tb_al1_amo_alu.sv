module tb_al1_amo_alu;

  import al1_pkg::*;
  import tb_al1_amo_alu_pkg::*;

  localparam int unsigned Cases = 3;
  localparam int unsigned RandomVectors = 6400;
  localparam int unsigned MinRandomChecks = RandomVectors / (Ops * Widths) / 2;
  localparam int unsigned CycleLimit = Ops * Widths * Edges * Edges + RandomVectors + 1000;
  localparam int unsigned CaseBytes[Cases] = '{8, 32, 128};

  logic                    clk;
  int unsigned             cycles;
  logic        [Cases-1:0] done;
  int unsigned             errors       [Cases];
  int unsigned             edge_checks  [Cases] [Ops*Widths];
  int unsigned             random_checks[Cases] [Ops*Widths];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) $fatal(1, "TEST FAILED: not done after %0d cycles", CycleLimit);
  end

  tb_al1_amo_alu_case #(
      .Bytes        (8),
      .RandomVectors(RandomVectors)
  ) u_case_pair (
      .clk_i          (clk),
      .done_o         (done[0]),
      .errors_o       (errors[0]),
      .edge_checks_o  (edge_checks[0]),
      .random_checks_o(random_checks[0])
  );

  tb_al1_amo_alu_case #(
      .Bytes        (32),
      .RandomVectors(RandomVectors)
  ) u_case_beat (
      .clk_i          (clk),
      .done_o         (done[1]),
      .errors_o       (errors[1]),
      .edge_checks_o  (edge_checks[1]),
      .random_checks_o(random_checks[1])
  );

  tb_al1_amo_alu_case #(
      .Bytes        (128),
      .RandomVectors(RandomVectors)
  ) u_case_line (
      .clk_i          (clk),
      .done_o         (done[2]),
      .errors_o       (errors[2]),
      .edge_checks_o  (edge_checks[2]),
      .random_checks_o(random_checks[2])
  );

  initial begin
    int unsigned seed;
    int unsigned failures;
    int unsigned index;
    amo_e        amo;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_al1_amo_alu seed %0d", seed);

    wait (&done);
    failures = 0;
    for (int unsigned i = 0; i < Cases; i++) begin
      $display("Bytes %0d: %0d errors", CaseBytes[i], errors[i]);
      if (errors[i] != 0) failures++;
      for (int unsigned op = 0; op < Ops; op++) begin
        for (int unsigned w = 0; w < Widths; w++) begin
          index = Ops * w + op;
          amo   = amo_e'(op);
          $display("  %-8s %s: %0d edge checks, %0d random checks", amo.name(), width_name(w == 1),
                   edge_checks[i][index], random_checks[i][index]);

          // every operation and width must have seen the whole sweep and its share of vectors
          if (edge_checks[i][index] != Edges * Edges || random_checks[i][index] < MinRandomChecks)
            failures++;
        end
      end
    end
    if (failures != 0) $fatal(1, "TEST FAILED: %0d failed cases or counts", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
