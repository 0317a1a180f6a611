`include "al1_assert.svh"

module al1_amo_alu
  import al1_pkg::*;
#(
    parameter  int unsigned Bytes = LineBytes,
    localparam int unsigned Bits  = Bytes * 8
) (
    input  amo_e             amo_i,
    input  logic             wide_i,
    input  logic [Bytes-1:0] mask_i,
    // lanes without a prior value take the operand as it is
    input  logic [Bytes-1:0] prior_i,
    input  logic [ Bits-1:0] old_i,
    input  logic [ Bits-1:0] operand_i,
    output logic [ Bits-1:0] result_o
);

  localparam int unsigned Pairs = Bytes / 8;

  function automatic logic [63:0] lane_op(amo_e amo, logic wide, logic [63:0] a, logic [63:0] b);
    logic [63:0] r;
    logic a_less_u;
    logic a_less_s;
    if (wide) begin
      a_less_u = a < b;
      a_less_s = $signed(a) < $signed(b);
    end else begin
      a_less_u = a[31:0] < b[31:0];
      a_less_s = $signed(a[31:0]) < $signed(b[31:0]);
    end
    case (amo)
      AMO_ADD:  r = wide ? a + b : {32'b0, a[31:0] + b[31:0]};
      AMO_SMIN: r = a_less_s ? a : b;
      AMO_SMAX: r = a_less_s ? b : a;
      AMO_UMIN: r = a_less_u ? a : b;
      AMO_UMAX: r = a_less_u ? b : a;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_XOR:  r = a ^ b;
      default:  r = a;
    endcase
    return r;
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      logic [63:0] old_pair;
      logic [63:0] opd_pair;
      logic [63:0] wide_r;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [63:0] low_r;
      logic [63:0] high_r;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [63:0] pick;
      old_pair = old_i[64*p+:64];
      opd_pair = operand_i[64*p+:64];
      wide_r = lane_op(amo_i, 1'b1, old_pair, opd_pair);
      low_r = lane_op(amo_i, 1'b0, {32'b0, old_pair[31:0]}, {32'b0, opd_pair[31:0]});
      high_r = lane_op(amo_i, 1'b0, {32'b0, old_pair[63:32]}, {32'b0, opd_pair[63:32]});
      pick = wide_i ? wide_r : {high_r[31:0], low_r[31:0]};
      for (int unsigned b = 0; b < 8; b++) begin
        if (!mask_i[8*p+b]) result_o[64*p+8*b+:8] = old_pair[8*b+:8];
        else if (!prior_i[8*p+b]) result_o[64*p+8*b+:8] = opd_pair[8*b+:8];
        else result_o[64*p+8*b+:8] = pick[8*b+:8];
      end
    end
  end

  `AL1_ASSERT_INIT(WholePairs, Bytes % 8 == 0)

endmodule
