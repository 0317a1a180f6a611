`include "al1_assert.svh"

module al1_data_banks
  import al1_pkg::*;
#(
    parameter int unsigned Sets  = 64,
    parameter int unsigned Ways  = 8,
    parameter int unsigned Banks = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // data op from C
    input data_op_t   c_dop_i,
    input line_data_t c_data_i,

    // response buffer read at D
    output rsp_idx_t   d_rsp_line_o,
    input  line_data_t d_rsp_data_i,
    output logic       d_rsp_free_o,

    // return slot write at E
    output logic       e_slot_valid_o,
    output ret_idx_t   e_slot_o,
    output line_data_t e_slot_data_o,
    output logic       e_slot_error_o,

    // in-place atomic result at W, written through by the store path
    output logic       w_amo_valid_o,
    output logic       w_amo_last_o,
    output byte_mask_t w_amo_mask_o,
    output line_data_t w_amo_data_o
);

  localparam int unsigned LineBeats = LineSlices / Banks;
  localparam int unsigned BeatBytes = Banks * SliceBytes;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned Depth = Sets * Ways * LineBeats;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned WayIdxW = $clog2(Ways);
  localparam int unsigned BeatW = LineBeats > 1 ? $clog2(LineBeats) : 1;

  typedef logic [AddrW-1:0] bank_addr_t;
  typedef logic [BeatBits-1:0] beat_data_t;
  typedef logic [BeatBytes-1:0] beat_mask_t;
  typedef logic [BeatW-1:0] beat_t;

  logic c_dop_valid;
  logic c_dop_banked;
  bank_addr_t c_line_addr;

  // D stage
  logic d_valid_q;
  dop_kind_e d_kind_q;
  beat_t d_beat_q;
  bank_addr_t d_line_addr_q;
  logic d_install_q;
  ret_idx_t d_slot_q;
  rsp_idx_t d_rsp_line_q;
  logic d_error_q;
  byte_mask_t d_mask_q;
  amo_e d_amo_q;
  logic d_wide_q;
  logic d_return_q;
  line_data_t d_store_q;
  logic d_last;
  bank_addr_t d_addr;
  logic d_read;
  logic d_fill_write;
  beat_data_t d_fill_beat;
  beat_data_t d_store_beat;
  beat_mask_t d_mask_beat;

  // E stage
  logic e_valid_q;
  dop_kind_e e_kind_q;
  beat_t e_beat_q;
  bank_addr_t e_addr_q;
  ret_idx_t e_slot_q;
  logic e_error_q;
  beat_data_t e_data_q;
  beat_mask_t e_mask_q;
  amo_e e_amo_q;
  logic e_wide_q;
  logic e_return_q;
  beat_data_t e_amo_result;
  logic e_last;
  beat_data_t e_beat_data;
  beat_data_t e_merged;

  // W stage
  logic w_valid_q;
  logic w_amo_q;
  logic w_last_q;
  beat_t w_beat_q;
  beat_mask_t w_mask_q;
  bank_addr_t w_addr_q;
  beat_data_t w_data_q;

  // bank port
  logic bank_ce;
  logic bank_we;
  bank_addr_t bank_addr;
  beat_data_t bank_wdata;
  beat_data_t bank_rdata;

  assign c_dop_valid = c_dop_i.kind != DOP_NONE;
  assign c_dop_banked = c_dop_i.kind inside {DOP_READ, DOP_RMW, DOP_AMO} || c_dop_i.install;

  // first bank row of the line
  assign c_line_addr = bank_addr_t'((AddrW'(c_dop_i.set[SetIdxW-1:0]) * AddrW'(Ways) +
                                     AddrW'(c_dop_i.way[WayIdxW-1:0])) * AddrW'(LineBeats));

  // C to D
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_kind_q  <= DOP_NONE;
      d_beat_q  <= '0;
    end else if (c_dop_valid) begin
      d_valid_q <= 1'b1;
      d_kind_q  <= c_dop_i.kind;
      d_beat_q  <= '0;
    end else if (d_valid_q && !d_last) begin
      d_beat_q <= d_beat_q + 1'b1;
    end else begin
      d_valid_q <= 1'b0;
      d_kind_q  <= DOP_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_dop_valid) begin
      d_line_addr_q <= c_line_addr;
      d_install_q   <= c_dop_i.install;
      d_slot_q      <= c_dop_i.slot;
      d_rsp_line_q  <= c_dop_i.rsp_line;
      d_error_q     <= c_dop_i.error;
      d_mask_q      <= c_dop_i.mask;
      d_amo_q       <= c_dop_i.amo;
      d_wide_q      <= c_dop_i.amo_wide;
      d_return_q    <= c_dop_i.amo_return;
    end
    if (c_dop_i.kind inside {DOP_RMW, DOP_AMO}) begin
      d_store_q <= c_data_i;
    end
  end

  // D: bank read or fill write
  assign d_last = d_beat_q == BeatW'(LineBeats - 1);
  assign d_addr = d_line_addr_q | bank_addr_t'(d_beat_q);
  assign d_read = d_valid_q && d_kind_q inside {DOP_READ, DOP_RMW, DOP_AMO};
  assign d_fill_write = d_valid_q && d_kind_q == DOP_FILL && d_install_q;
  assign d_fill_beat = d_rsp_data_i[d_beat_q*BeatBits+:BeatBits];
  assign d_store_beat = d_store_q[d_beat_q*BeatBits+:BeatBits];
  assign d_mask_beat = d_mask_q[d_beat_q*BeatBytes+:BeatBytes];

  assign d_rsp_line_o = d_rsp_line_q;
  assign d_rsp_free_o = d_valid_q && d_kind_q == DOP_FILL && d_last;

  // D to E
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
      e_kind_q  <= DOP_NONE;
      e_beat_q  <= '0;
    end else begin
      e_valid_q <= d_valid_q;
      e_kind_q  <= d_valid_q ? d_kind_q : DOP_NONE;
      e_beat_q  <= d_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      e_addr_q <= d_addr;
      e_slot_q <= d_slot_q;
      e_error_q <= d_error_q;
      e_data_q <= d_kind_q == DOP_FILL ? d_fill_beat : d_store_beat;
      e_mask_q <= d_mask_beat;
      e_amo_q <= d_amo_q;
      e_wide_q <= d_wide_q;
      e_return_q <= d_return_q;
    end
  end

  // E: merge store bytes
  assign e_last = e_beat_q == BeatW'(LineBeats - 1);

  always_comb begin
    case (e_kind_q)
      DOP_READ: e_beat_data = bank_rdata;
      DOP_AMO:  e_beat_data = bank_rdata;
      DOP_FILL: e_beat_data = e_data_q;
      default:  e_beat_data = '0;
    endcase
  end

  // in-place ALU
  al1_amo_alu #(
      .Bytes(BeatBytes)
  ) u_alu (
      .amo_i    (e_amo_q),
      .wide_i   (e_wide_q),
      .mask_i   (e_mask_q),
      .prior_i  ('1),
      .old_i    (bank_rdata),
      .operand_i(e_data_q),
      .result_o (e_amo_result)
  );

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      e_merged[8*b+:8] = e_mask_q[b] ? e_data_q[8*b+:8] : bank_rdata[8*b+:8];
    end
    if (e_kind_q == DOP_AMO) e_merged = e_amo_result;
  end

  assign e_slot_valid_o = e_valid_q && e_last &&
      (e_kind_q inside {DOP_READ, DOP_FILL, DOP_ERROR} || (e_kind_q == DOP_AMO && e_return_q));
  assign e_slot_o = e_slot_q;
  assign e_slot_error_o = e_kind_q == DOP_ERROR || (e_kind_q == DOP_FILL && e_error_q);

  // whole line for the slot
  if (LineBeats == 1) begin : g_one_beat
    assign e_slot_data_o = e_beat_data;
  end else begin : g_beats
    logic [(LineBeats-1)*BeatBits-1:0] e_line_q;

    always_ff @(posedge clk_i) begin
      if (e_valid_q && !e_last) begin
        e_line_q[e_beat_q*BeatBits+:BeatBits] <= e_beat_data;
      end
    end

    assign e_slot_data_o = {e_beat_data, e_line_q};
  end

  // E to W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_amo_q   <= 1'b0;
    end else begin
      w_valid_q <= e_valid_q && e_kind_q inside {DOP_RMW, DOP_AMO};
      w_amo_q   <= e_valid_q && e_kind_q == DOP_AMO;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q && e_kind_q inside {DOP_RMW, DOP_AMO}) begin
      w_addr_q <= e_addr_q;
      w_data_q <= e_merged;
      w_last_q <= e_last;
      w_beat_q <= e_beat_q;
      w_mask_q <= e_mask_q;
    end
  end

  // The in-place result leaves from the W registers, because the ALU behind the bank read
  // leaves no time for the wires to the store path in the E cycle.
  assign w_amo_valid_o = w_amo_q;
  assign w_amo_last_o = w_last_q;
  assign w_amo_mask_o = byte_mask_t'(w_mask_q) << (w_beat_q * BeatBytes);
  assign w_amo_data_o = line_data_t'(w_data_q) << (w_beat_q * BeatBits);

  // bank slices
  assign bank_ce = d_read || d_fill_write || w_valid_q;
  assign bank_we = d_fill_write || w_valid_q;
  assign bank_addr = w_valid_q ? w_addr_q : d_addr;
  assign bank_wdata = w_valid_q ? w_data_q : d_fill_beat;

  for (genvar s = 0; s < Banks; s++) begin : g_slice
    al1_ram_sp #(
        .Depth(Depth),
        .Width(SliceBits)
    ) u_slice (
        .clk_i,
        .ce_i   (bank_ce),
        .we_i   (bank_we),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata[s*SliceBits+:SliceBits]),
        .rdata_o(bank_rdata[s*SliceBits+:SliceBits])
    );
  end

  logic unused_dop;
  assign unused_dop = ^{c_dop_i.set, c_dop_i.way};

  // schedule kept by the tag pipe
  `AL1_ASSERT_KNOWN(DopKindKnown, c_dop_i.kind)
  `AL1_ASSERT(DopKindLegal, c_dop_i.kind <= DOP_AMO)
  `AL1_ASSERT_NEVER(DopWhileBeatsLeft, c_dop_valid && d_valid_q && !d_last)
  `AL1_ASSERT_NEVER(BankPortConflict, w_valid_q && (d_read || d_fill_write))
  `AL1_ASSERT(DopSetInRange, c_dop_banked |-> 32'(c_dop_i.set) < Sets)
  `AL1_ASSERT(DopWayInRange, c_dop_banked |-> 32'(c_dop_i.way) < Ways)
  `AL1_ASSERT(InstallOnlyClean, c_dop_i.kind == DOP_FILL && c_dop_i.install |-> !c_dop_i.error)
  `AL1_ASSERT(InstallOnlyFill, c_dop_valid && c_dop_i.install |-> c_dop_i.kind == DOP_FILL)

  `AL1_ASSERT_INIT(BanksLegal, Banks == 2 || Banks == 4)
  `AL1_ASSERT_INIT(SetsPowerOfTwo, Sets >= 2 && (Sets & (Sets - 1)) == 0)
  `AL1_ASSERT_INIT(WaysPowerOfTwo, Ways >= 2 && (Ways & (Ways - 1)) == 0)

endmodule
