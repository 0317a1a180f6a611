module tb_al1_atomic_alu
  import al1_pkg::*;
  import tb_al1_atomic_pkg::*;
(
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned Vectors = 300;
  localparam int unsigned MaxReports = 10;

  amo_e       amo;
  logic       wide;
  byte_mask_t mask;
  byte_mask_t prior;
  line_data_t old;
  line_data_t operand;
  line_data_t result;

  al1_amo_alu #(
      .Bytes(LineBytes)
  ) u_alu (
      .amo_i    (amo),
      .wide_i   (wide),
      .mask_i   (mask),
      .prior_i  (prior),
      .old_i    (old),
      .operand_i(operand),
      .result_o (result)
  );

  task automatic check(string what);
    line_data_t expected;
    #1;
    expected = amo_merge(amo, wide, mask, prior, old, operand);
    checks_o++;
    if (result !== expected) begin
      errors_o++;
      if (errors_o <= MaxReports) begin
        for (int unsigned k = 0; k < LineWords; k++) begin
          if (result[32*k+:32] !== expected[32*k+:32]) begin
            $display(
                "ERROR alu %s amo %0d wide %0b word %0d: old %h operand %h, result %h, expected %h",
                what, amo, wide, k, old[32*k+:32], operand[32*k+:32], result[32*k+:32],
                expected[32*k+:32]);
            break;
          end
        end
      end
    end
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    checks_o = 0;
    @(negedge clk_i);
    for (int unsigned op = 0; op < 8; op++) begin
      for (int unsigned width = 0; width < 2; width++) begin
        automatic int unsigned size = width ? 8 : 4;
        automatic int unsigned lanes = LineBytes / size;
        automatic int unsigned edges = edge_count(width[0]);
        amo   = amo_e'(op);
        wide  = width[0];

        // every pair of edge values, lane by lane
        mask  = '1;
        prior = '1;
        for (int unsigned base = 0; base < edges * edges; base += lanes) begin
          for (int unsigned e = 0; e < lanes; e++) begin
            automatic int unsigned pair = (base + e) % (edges * edges);
            automatic logic [63:0] a = edge_value(wide, pair / edges);
            automatic logic [63:0] b = edge_value(wide, pair % edges);
            if (wide) begin
              old[64*e+:64] = a;
              operand[64*e+:64] = b;
            end else begin
              old[32*e+:32] = a[31:0];
              operand[32*e+:32] = b[31:0];
            end
          end
          check("edge pairs");
        end

        // random lanes, masks and prior values
        for (int unsigned n = 0; n < Vectors; n++) begin
          old = random_operands(wide);
          operand = random_operands(wide);
          mask = random_lane_mask(wide);
          prior = $urandom_range(3, 0) == 0 ? '1 : random_lane_mask(wide);
          check("random");
        end
      end
    end
    done_o = 1'b1;
  end

endmodule
