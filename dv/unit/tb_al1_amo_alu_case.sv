module tb_al1_amo_alu_case
  import al1_pkg::*;
  import tb_al1_amo_alu_pkg::*;
#(
    parameter int unsigned Bytes = 8,
    parameter int unsigned RandomVectors = 6400
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned edge_checks_o  [Ops*Widths],
    output int unsigned random_checks_o[Ops*Widths]
);

  localparam int unsigned Bits = Bytes * 8;
  localparam int unsigned Pairs = Bytes / 8;
  localparam int unsigned MaxReports = 8;

  typedef logic [Bytes-1:0] mask_t;
  typedef logic [Bits-1:0] data_t;

  amo_e  amo;
  logic  wide;
  mask_t mask;
  mask_t prior;
  data_t old;
  data_t operand;
  data_t result;

  al1_amo_alu #(
      .Bytes(Bytes)
  ) u_alu (
      .amo_i    (amo),
      .wide_i   (wide),
      .mask_i   (mask),
      .prior_i  (prior),
      .old_i    (old),
      .operand_i(operand),
      .result_o (result)
  );

  // reference result, built from 32-bit words
  function automatic data_t expected_result();
    data_t lanes;
    data_t merged;
    pair_t old_pair;
    pair_t operand_pair;
    pair_t lane_pair;
    for (int unsigned p = 0; p < Pairs; p++) begin
      old_pair = {old[64*p+32+:32], old[64*p+:32]};
      operand_pair = {operand[64*p+32+:32], operand[64*p+:32]};
      if (wide) begin
        lane_pair = pair_op(amo, old_pair, operand_pair);
      end else begin
        lane_pair.low  = word_op(amo, old_pair.low, operand_pair.low);
        lane_pair.high = word_op(amo, old_pair.high, operand_pair.high);
      end
      lanes[64*p+:32] = lane_pair.low;
      lanes[64*p+32+:32] = lane_pair.high;
    end

    for (int unsigned b = 0; b < Bytes; b++) begin
      if (!mask[b]) merged[8*b+:8] = old[8*b+:8];
      else if (!prior[b]) merged[8*b+:8] = operand[8*b+:8];
      else merged[8*b+:8] = lanes[8*b+:8];
    end
    return merged;
  endfunction

  function automatic mask_t random_mask();
    mask_t value;
    int unsigned kind;
    kind = $urandom_range(3, 0);
    for (int unsigned b = 0; b < Bytes; b += 4) begin
      value[b+:4] = 4'($urandom());
    end

    case (kind)
      0: value = '1;
      1: begin
        for (int unsigned b = 0; b < Bytes; b += 4) value[b+:4] = {4{value[b]}};
      end
      2: begin
        for (int unsigned b = 0; b < Bytes; b += 8) value[b+:8] = {8{value[b]}};
      end
      default: ;
    endcase
    return value;
  endfunction

  task automatic apply(string phase, int unsigned vector);
    data_t       expected;
    int unsigned index;
    int unsigned first;
    @(posedge clk_i);
    #1;
    expected = expected_result();
    index = Ops * width_index(wide) + int'(amo);
    if (phase == "edge") edge_checks_o[index]++;
    else random_checks_o[index]++;
    if (result === expected) return;

    errors_o++;
    if (errors_o > MaxReports) return;
    first = 0;
    for (int unsigned p = Pairs; p > 0; p--) begin
      if (result[64*(p-1)+:64] !== expected[64*(p-1)+:64]) first = p - 1;
    end
    $display(
        "error: Bytes %0d %s vector %0d %s %s pair %0d: old 0x%016h operand 0x%016h mask %08b prior %08b expected 0x%016h seen 0x%016h",
        Bytes, phase, vector, amo.name(), width_name(wide), first, old[64*first+:64],
        operand[64*first+:64], mask[8*first+:8], prior[8*first+:8], expected[64*first+:64],
        result[64*first+:64]);
  endtask

  initial begin
    int unsigned seed;
    int unsigned combination;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + Bytes));
    done_o   = 1'b0;
    errors_o = 0;
    for (int unsigned i = 0; i < Ops * Widths; i++) begin
      edge_checks_o[i]   = 0;
      random_checks_o[i] = 0;
    end
    amo = AMO_ADD;
    wide = 1'b0;
    mask = '1;
    prior = '1;
    old = '0;
    operand = '0;

    // every pair of edge values on every pair of the line
    for (int unsigned op = 0; op < Ops; op++) begin
      for (int unsigned w = 0; w < Widths; w++) begin
        for (int unsigned c = 0; c < Edges * Edges; c++) begin
          @(negedge clk_i);
          amo   = amo_e'(op);
          wide  = w == 1;
          mask  = '1;
          prior = '1;
          for (int unsigned p = 0; p < Pairs; p++) begin
            combination = (c + p) % (Edges * Edges);
            old[64*p+:64] = EdgeValues[combination/Edges];
            operand[64*p+:64] = EdgeValues[combination%Edges];
          end
          apply("edge", c);
        end
      end
    end

    // random operations, operands and masks
    for (int unsigned n = 0; n < RandomVectors; n++) begin
      @(negedge clk_i);
      amo   = amo_e'($urandom_range(Ops - 1, 0));
      wide  = 1'($urandom());
      mask  = random_mask();
      prior = $urandom_range(3, 0) == 0 ? '1 : random_mask();
      for (int unsigned k = 0; k < Bytes / 4; k++) begin
        old[32*k+:32] = random_word($urandom());
        operand[32*k+:32] = random_word(old[32*k+:32]);
      end
      apply("random", n);
    end

    done_o = 1'b1;
  end

endmodule
