package tb_al1_atomic_pkg;
  import al1_pkg::*;

  // one 32-bit or 64-bit lane of an atomic, written from the operation table
  function automatic logic [63:0] amo_lane(amo_e amo, logic wide, logic [63:0] old,
                                           logic [63:0] operand);
    logic [63:0] a;
    logic [63:0] b;
    logic        signed_less;
    logic        unsigned_less;
    a = wide ? old : {32'h0, old[31:0]};
    b = wide ? operand : {32'h0, operand[31:0]};
    unsigned_less = a < b;
    signed_less = wide ? $signed(a) < $signed(b) : $signed(a[31:0]) < $signed(b[31:0]);
    case (amo)
      AMO_ADD:  return wide ? a + b : {32'h0, a[31:0] + b[31:0]};
      AMO_SMIN: return signed_less ? a : b;
      AMO_SMAX: return signed_less ? b : a;
      AMO_UMIN: return unsigned_less ? a : b;
      AMO_UMAX: return unsigned_less ? b : a;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      default:  return a ^ b;
    endcase
  endfunction

  function automatic int unsigned lane_bytes_of(logic wide);
    return wide ? 8 : 4;
  endfunction

  // Merge of one operation into accumulated data: a lane without a prior value takes the
  // operand, a lane with one is combined with it, and a lane outside the mask keeps its value.
  function automatic line_data_t amo_merge(amo_e amo, logic wide, byte_mask_t mask,
                                           byte_mask_t prior, line_data_t old, line_data_t operand);
    line_data_t  result = old;
    int unsigned size = lane_bytes_of(wide);
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      logic [63:0] value;
      logic [63:0] a;
      logic [63:0] b;
      if (!mask[size*e]) continue;
      a = wide ? old[64*e+:64] : {32'h0, old[32*e+:32]};
      b = wide ? operand[64*e+:64] : {32'h0, operand[32*e+:32]};
      value = prior[size*e] ? amo_lane(amo, wide, a, b) : b;
      if (wide) result[64*e+:64] = value;
      else result[32*e+:32] = value[31:0];
    end
    return result;
  endfunction

  // edge values of both widths
  function automatic logic [63:0] edge_value(logic wide, int unsigned index);
    logic [63:0] narrow[7] = '{
        64'h0,
        64'h1,
        64'h7fff_ffff,
        64'h8000_0000,
        64'hffff_ffff,
        64'h8000_0001,
        64'hffff_fffe
    };
    logic [63:0] broad[9] = '{
        64'h0,
        64'h1,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'hffff_ffff_ffff_ffff,
        64'h0000_0000_ffff_ffff,
        64'h0000_0001_0000_0000,
        64'h8000_0000_0000_0001,
        64'hffff_ffff_8000_0000
    };
    if (wide) return broad[index%9];
    return narrow[index%7];
  endfunction

  function automatic int unsigned edge_count(logic wide);
    return wide ? 9 : 7;
  endfunction

  // half the lanes edge values, half random bits
  function automatic line_data_t random_operands(logic wide);
    line_data_t  data;
    int unsigned size = lane_bytes_of(wide);
    for (int unsigned e = 0; e < LineBytes / size; e++) begin
      logic [63:0] value;
      if ($urandom_range(1, 0) == 0) value = edge_value(wide, $urandom_range(8, 0));
      else value = {$urandom(), $urandom()};
      if (wide) data[64*e+:64] = value;
      else data[32*e+:32] = value[31:0];
    end
    return data;
  endfunction

  // whole lanes: a few of them, a single one, or all
  function automatic byte_mask_t random_lane_mask(logic wide);
    byte_mask_t  mask = '0;
    int unsigned size = lane_bytes_of(wide);
    int unsigned lanes = LineBytes / size;
    int unsigned pick = $urandom_range(15, 0);
    if (pick == 0) return '1;
    if (pick < 5) begin
      int unsigned e = $urandom_range(lanes - 1, 0);
      for (int unsigned b = 0; b < size; b++) mask[size*e+b] = 1'b1;
      return mask;
    end
    for (int unsigned e = 0; e < lanes; e++) begin
      if ($urandom_range(5, 0) == 0) begin
        for (int unsigned b = 0; b < size; b++) mask[size*e+b] = 1'b1;
      end
    end
    return mask;
  endfunction

endpackage
