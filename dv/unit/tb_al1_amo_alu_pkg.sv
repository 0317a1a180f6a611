package tb_al1_amo_alu_pkg;
  import al1_pkg::*;

  localparam int unsigned Ops = 8;
  localparam int unsigned Widths = 2;
  localparam int unsigned Edges = 20;

  typedef logic [31:0] word_t;

  typedef struct packed {
    word_t high;
    word_t low;
  } pair_t;

  // both halves of every value also serve as the 32-bit edge values
  localparam pair_t EdgeValues[Edges] = '{
      64'h0000_0000_0000_0000,
      64'hffff_ffff_ffff_ffff,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0000_0000_0001,
      64'hffff_ffff_0000_0000,
      64'h0000_0001_0000_0000,
      64'h7fff_ffff_8000_0000,
      64'h8000_0000_7fff_ffff,
      64'h8000_0000_8000_0000,
      64'hffff_ffff_7fff_ffff,
      64'h5555_5555_8000_0000,
      64'h5555_5555_0000_0001,
      64'h8000_0000_5555_5555,
      64'h0000_0000_5555_5555,
      64'hffff_ffff_8000_0000,
      64'h8000_0000_ffff_ffff
  };

  // index 0 holds the 32-bit operations, index 1 the 64-bit ones
  function automatic int unsigned width_index(logic wide);
    return wide ? 1 : 0;
  endfunction

  function automatic string width_name(logic wide);
    return wide ? "64-bit" : "32-bit";
  endfunction

  // Signed order is taken as the unsigned order with the sign bits inverted, so the model shares
  // no signed arithmetic with the design.
  function automatic logic word_less(word_t a, word_t b, logic signed_order);
    word_t flip;
    flip = signed_order ? 32'h8000_0000 : 32'h0000_0000;
    return (a ^ flip) < (b ^ flip);
  endfunction

  // the low word of a pair is unsigned in either order
  function automatic logic pair_less(pair_t a, pair_t b, logic signed_order);
    if (a.high != b.high) return word_less(a.high, b.high, signed_order);
    return word_less(a.low, b.low, 1'b0);
  endfunction

  function automatic logic is_signed(amo_e amo);
    return amo == AMO_SMIN || amo == AMO_SMAX;
  endfunction

  function automatic logic is_min(amo_e amo);
    return amo == AMO_SMIN || amo == AMO_UMIN;
  endfunction

  function automatic word_t word_op(amo_e amo, word_t old, word_t operand);
    case (amo)
      AMO_ADD: return old + operand;
      AMO_SMIN, AMO_UMIN: return word_less(operand, old, is_signed(amo)) ? operand : old;
      AMO_SMAX, AMO_UMAX: return word_less(old, operand, is_signed(amo)) ? operand : old;
      AMO_AND: return old & operand;
      AMO_OR: return old | operand;
      AMO_XOR: return old ^ operand;
      default: return old;
    endcase
  endfunction

  function automatic pair_t pair_op(amo_e amo, pair_t old, pair_t operand);
    pair_t        result;
    logic  [32:0] low_sum;
    logic         take_operand;
    case (amo)
      AMO_ADD: begin
        low_sum = {1'b0, old.low} + {1'b0, operand.low};
        result.low = low_sum[31:0];
        result.high = old.high + operand.high + {31'b0, low_sum[32]};
      end

      AMO_SMIN, AMO_UMIN, AMO_SMAX, AMO_UMAX: begin
        if (is_min(amo)) take_operand = pair_less(operand, old, is_signed(amo));
        else take_operand = pair_less(old, operand, is_signed(amo));
        result = take_operand ? operand : old;
      end

      default: begin
        result.low  = word_op(amo, old.low, operand.low);
        result.high = word_op(amo, old.high, operand.high);
      end
    endcase
    return result;
  endfunction

  // operand words near a reference, to reach equal halves and carries in random vectors
  function automatic word_t random_word(word_t reference);
    case ($urandom_range(
        9, 0
    ))
      0: return reference;
      1: return reference + 32'd1;
      2: return reference - 32'd1;
      3: return reference ^ 32'h8000_0000;
      4: return EdgeValues[$urandom_range(Edges-1, 0)].low;
      5: return EdgeValues[$urandom_range(Edges-1, 0)].high;
      6: return word_t'($urandom_range(15, 0));
      default: return $urandom();
    endcase
  endfunction

endpackage
