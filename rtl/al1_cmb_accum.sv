`include "al1_assert.svh"

module al1_cmb_accum
  import al1_pkg::*;
#(
    parameter int unsigned CmbEntries = 16,
    localparam int unsigned EntryW = CmbEntries > 1 ? $clog2(CmbEntries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // merge or open decided at C
    input logic                    start_i,
    input logic       [EntryW-1:0] entry_i,
    input amo_e                    amo_i,
    input logic                    wide_i,
    input byte_mask_t              mask_i,
    input byte_mask_t              prior_i,
    input line_data_t              operand_i,

    // entry read at D
    output logic       [EntryW-1:0] read_index_o,
    input  line_data_t              read_data_i,

    // lane ALU at E
    output amo_e       e_amo_o,
    output logic       e_wide_o,
    output byte_mask_t e_mask_o,
    output byte_mask_t e_prior_o,
    output line_data_t e_old_o,
    output line_data_t e_operand_o,
    input  line_data_t e_result_i,

    // entry write at E
    output logic              write_valid_o,
    output logic [EntryW-1:0] write_index_o,

    // entries with an operation at D or E
    output logic [CmbEntries-1:0] pending_o
);

  logic                        d_valid_q;
  logic       [    EntryW-1:0] d_entry_q;
  amo_e                        d_amo_q;
  logic                        d_wide_q;
  byte_mask_t                  d_mask_q;
  byte_mask_t                  d_prior_q;
  line_data_t                  d_operand_q;
  logic                        e_valid_q;
  logic       [    EntryW-1:0] e_entry_q;
  amo_e                        e_amo_q;
  logic                        e_wide_q;
  byte_mask_t                  e_mask_q;
  byte_mask_t                  e_prior_q;
  line_data_t                  e_operand_q;
  line_data_t                  e_acc_q;
  logic                        e_bypass_q;
  line_data_t                  result_q;
  logic       [CmbEntries-1:0] d_pending_q;
  logic       [CmbEntries-1:0] e_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      e_valid_q   <= 1'b0;
      e_bypass_q  <= 1'b0;
      d_pending_q <= '0;
      e_pending_q <= '0;
    end else begin
      d_valid_q  <= start_i;
      e_valid_q  <= d_valid_q;
      e_bypass_q <= d_valid_q && e_valid_q && e_entry_q == d_entry_q;
      for (int unsigned i = 0; i < CmbEntries; i++) begin
        d_pending_q[i] <= start_i && entry_i == EntryW'(i);
      end
      e_pending_q <= d_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      d_entry_q   <= entry_i;
      d_amo_q     <= amo_i;
      d_wide_q    <= wide_i;
      d_mask_q    <= mask_i;
      d_prior_q   <= prior_i;
      d_operand_q <= operand_i;
    end
    if (d_valid_q) begin
      e_entry_q   <= d_entry_q;
      e_amo_q     <= d_amo_q;
      e_wide_q    <= d_wide_q;
      e_mask_q    <= d_mask_q;
      e_prior_q   <= d_prior_q;
      e_operand_q <= d_operand_q;
      e_acc_q     <= read_data_i;
    end
    if (e_valid_q) result_q <= e_result_i;
  end

  assign read_index_o  = d_entry_q;

  // the op ahead wrote the same entry one cycle after this one read it
  assign e_old_o       = e_bypass_q ? result_q : e_acc_q;

  assign e_amo_o       = e_amo_q;
  assign e_wide_o      = e_wide_q;
  assign e_mask_o      = e_mask_q;
  assign e_prior_o     = e_prior_q;
  assign e_operand_o   = e_operand_q;
  assign write_valid_o = e_valid_q;
  assign write_index_o = e_entry_q;

  // kept one-hot in flops, so the write-data channel sees no compare in front of its wait
  assign pending_o     = d_pending_q | e_pending_q;

  `AL1_ASSERT(StartInRange, start_i |-> 32'(entry_i) < CmbEntries)
  `AL1_ASSERT_KNOWN(WriteValidKnown, write_valid_o)
  `AL1_ASSERT_NEVER(BypassWithoutWrite, e_bypass_q && !e_valid_q)
  `AL1_ASSERT(DPendingOneHot,
              d_pending_q == (d_valid_q ? CmbEntries'(1) << d_entry_q : CmbEntries'(0)))
  `AL1_ASSERT(EPendingOneHot,
              e_pending_q == (e_valid_q ? CmbEntries'(1) << e_entry_q : CmbEntries'(0)))
  `AL1_ASSERT_INIT(EntriesInRange, CmbEntries >= 2 && CmbEntries <= 32)

endmodule
