module tb_al1_ram;

  localparam int unsigned Cases = 20;
  localparam int unsigned Cycles = 20000;

  logic                    clk;
  logic        [Cases-1:0] done;
  int unsigned             errors[Cases];
  int unsigned             checks[Cases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // shapes for flops, every macro, and several rows and columns of macros
  tb_al1_ram_case #(
      .Depth (2),
      .Width (1),
      .Cycles(Cycles)
  ) u_case_2x1 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_al1_ram_case #(
      .Depth (5),
      .Width (3),
      .Cycles(Cycles)
  ) u_case_5x3 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  tb_al1_ram_case #(
      .Depth (16),
      .Width (8),
      .Cycles(Cycles)
  ) u_case_16x8 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_al1_ram_case #(
      .Depth (64),
      .Width (64),
      .Cycles(Cycles)
  ) u_case_64x64 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  tb_al1_ram_case #(
      .Depth (2),
      .Width (3000),
      .Cycles(Cycles)
  ) u_case_2x3000 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_al1_ram_case #(
      .Depth (20),
      .Width (250),
      .Cycles(Cycles)
  ) u_case_20x250 (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  tb_al1_ram_case #(
      .Depth (40),
      .Width (150),
      .Cycles(Cycles)
  ) u_case_40x150 (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  tb_al1_ram_case #(
      .Depth (64),
      .Width (65),
      .Cycles(Cycles)
  ) u_case_64x65 (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  tb_al1_ram_case #(
      .Depth (100),
      .Width (64),
      .Cycles(Cycles)
  ) u_case_100x64 (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );

  tb_al1_ram_case #(
      .Depth (300),
      .Width (20),
      .Cycles(Cycles)
  ) u_case_300x20 (
      .clk_i   (clk),
      .done_o  (done[9]),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );

  tb_al1_ram_case #(
      .Depth (512),
      .Width (47),
      .Cycles(Cycles)
  ) u_case_512x47 (
      .clk_i   (clk),
      .done_o  (done[10]),
      .errors_o(errors[10]),
      .checks_o(checks[10])
  );

  tb_al1_ram_case #(
      .Depth (48),
      .Width (100),
      .Cycles(Cycles)
  ) u_case_48x100 (
      .clk_i   (clk),
      .done_o  (done[11]),
      .errors_o(errors[11]),
      .checks_o(checks[11])
  );

  tb_al1_ram_case #(
      .Depth (17),
      .Width (257),
      .Cycles(Cycles)
  ) u_case_17x257 (
      .clk_i   (clk),
      .done_o  (done[12]),
      .errors_o(errors[12]),
      .checks_o(checks[12])
  );

  tb_al1_ram_case #(
      .Depth (512),
      .Width (256),
      .Cycles(Cycles)
  ) u_case_512x256 (
      .clk_i   (clk),
      .done_o  (done[13]),
      .errors_o(errors[13]),
      .checks_o(checks[13])
  );

  tb_al1_ram_case #(
      .Depth (600),
      .Width (300),
      .Cycles(Cycles)
  ) u_case_600x300 (
      .clk_i   (clk),
      .done_o  (done[14]),
      .errors_o(errors[14]),
      .checks_o(checks[14])
  );

  // masked writes: the write-combining shapes in macros and in flops, bit and odd-part masks
  tb_al1_ram_case #(
      .Depth(8),
      .Width(512),
      .Cycles(Cycles),
      .MaskWidth(64),
      .FlopMaxBits(0)
  ) u_case_8x512_macro (
      .clk_i   (clk),
      .done_o  (done[15]),
      .errors_o(errors[15]),
      .checks_o(checks[15])
  );

  tb_al1_ram_case #(
      .Depth(4),
      .Width(256),
      .Cycles(Cycles),
      .MaskWidth(32),
      .FlopMaxBits(0)
  ) u_case_4x256_macro (
      .clk_i   (clk),
      .done_o  (done[16]),
      .errors_o(errors[16]),
      .checks_o(checks[16])
  );

  tb_al1_ram_case #(
      .Depth(8),
      .Width(512),
      .Cycles(Cycles),
      .MaskWidth(64)
  ) u_case_8x512_flops (
      .clk_i   (clk),
      .done_o  (done[17]),
      .errors_o(errors[17]),
      .checks_o(checks[17])
  );

  tb_al1_ram_case #(
      .Depth(16),
      .Width(8),
      .Cycles(Cycles),
      .MaskWidth(8)
  ) u_case_16x8_bits (
      .clk_i   (clk),
      .done_o  (done[18]),
      .errors_o(errors[18]),
      .checks_o(checks[18])
  );

  tb_al1_ram_case #(
      .Depth(200),
      .Width(150),
      .Cycles(Cycles),
      .MaskWidth(3)
  ) u_case_200x150_parts (
      .clk_i   (clk),
      .done_o  (done[19]),
      .errors_o(errors[19]),
      .checks_o(checks[19])
  );

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_al1_ram seed %0d", seed);

    wait (&done);
    failures = 0;
    for (int unsigned i = 0; i < Cases; i++) begin
      $display("case %0d: %0d checks, %0d errors", i, checks[i], errors[i]);
      // a case that checked too little cannot pass
      if (errors[i] != 0 || checks[i] < Cycles) failures++;
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d cases", failures, Cases);
    $finish;
  end

endmodule
