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

  localparam int unsigned PairBytes = 8;
  localparam int unsigned PairBits = PairBytes * 8;
  localparam int unsigned HalfBits = PairBits / 2;
  localparam int unsigned Pairs = Bytes / PairBytes;

  // opcode decode
  logic signed_op;
  logic min_op;
  logic low_signed;

  assign signed_op  = amo_i inside {AMO_SMIN, AMO_SMAX};
  assign min_op     = amo_i inside {AMO_SMIN, AMO_UMIN};
  assign low_signed = signed_op && !wide_i;

  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    logic [PairBits-1:0] old_pair;
    logic [PairBits-1:0] operand_pair;
    // the spliced bit of the sum carries no result
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PairBits:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HalfBits-1:0] low_old_key;
    logic [HalfBits-1:0] low_operand_key;
    logic [HalfBits-1:0] high_old_key;
    logic [HalfBits-1:0] high_operand_key;
    logic                low_less;
    logic                high_less;
    logic                high_equal;
    logic                pair_less;
    logic                low_take_old;
    logic                high_take_old;
    logic [PairBits-1:0] extreme;
    logic [PairBits-1:0] pick;
    logic [PairBits-1:0] merged;

    assign old_pair = old_i[PairBits*p+:PairBits];
    assign operand_pair = operand_i[PairBits*p+:PairBits];

    // One adder serves both widths. The bit spliced in at the half boundary is wide_i on one side
    // and zero on the other, so the low half carries into the high half only for 64-bit lanes.
    assign sum = {old_pair[PairBits-1:HalfBits], wide_i, old_pair[HalfBits-1:0]} +
        {operand_pair[PairBits-1:HalfBits], 1'b0, operand_pair[HalfBits-1:0]};

    // half compares, signed by flipping the sign bit
    assign low_old_key = {old_pair[HalfBits-1] ^ low_signed, old_pair[HalfBits-2:0]};
    assign low_operand_key = {operand_pair[HalfBits-1] ^ low_signed, operand_pair[HalfBits-2:0]};
    assign high_old_key = {old_pair[PairBits-1] ^ signed_op, old_pair[PairBits-2:HalfBits]};
    assign high_operand_key = {
      operand_pair[PairBits-1] ^ signed_op, operand_pair[PairBits-2:HalfBits]
    };

    assign low_less = low_old_key < low_operand_key;
    assign high_less = high_old_key < high_operand_key;
    assign high_equal = old_pair[PairBits-1:HalfBits] == operand_pair[PairBits-1:HalfBits];
    assign pair_less = high_less || (high_equal && low_less);

    // min and max
    assign low_take_old = (wide_i ? pair_less : low_less) == min_op;
    assign high_take_old = (wide_i ? pair_less : high_less) == min_op;
    assign extreme[HalfBits-1:0] =
        low_take_old ? old_pair[HalfBits-1:0] : operand_pair[HalfBits-1:0];
    assign extreme[PairBits-1:HalfBits] =
        high_take_old ? old_pair[PairBits-1:HalfBits] : operand_pair[PairBits-1:HalfBits];

    always_comb begin
      case (amo_i)
        AMO_ADD:  pick = {sum[PairBits:HalfBits+1], sum[HalfBits-1:0]};
        AMO_SMIN: pick = extreme;
        AMO_SMAX: pick = extreme;
        AMO_UMIN: pick = extreme;
        AMO_UMAX: pick = extreme;
        AMO_AND:  pick = old_pair & operand_pair;
        AMO_OR:   pick = old_pair | operand_pair;
        AMO_XOR:  pick = old_pair ^ operand_pair;
        default:  pick = old_pair;
      endcase
    end

    // byte merge
    always_comb begin
      for (int unsigned b = 0; b < PairBytes; b++) begin
        if (!mask_i[PairBytes*p+b]) merged[8*b+:8] = old_pair[8*b+:8];
        else if (!prior_i[PairBytes*p+b]) merged[8*b+:8] = operand_pair[8*b+:8];
        else merged[8*b+:8] = pick[8*b+:8];
      end
    end

    assign result_o[PairBits*p+:PairBits] = merged;
  end

  `AL1_ASSERT_INIT(WholePairs, Bytes % 8 == 0)

endmodule
