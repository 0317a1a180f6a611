`include "al1_assert.svh"

module al1_cmb_data
  import al1_pkg::*;
#(
    parameter int unsigned CmbEntries = 16,
    parameter int unsigned LinkBytes = 64,
    localparam int unsigned EntryW = CmbEntries > 1 ? $clog2(CmbEntries) : 1,
    localparam int unsigned LinkBits = LinkBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // accumulate read at D
    input  logic       [EntryW-1:0] acc_index_i,
    output line_data_t              acc_data_o,

    // accumulate write at E
    input logic                    write_valid_i,
    input logic       [EntryW-1:0] write_index_i,
    input line_data_t              write_data_i,

    // write data read by the link
    input  logic [   EntryW-1:0] wd_entry_i,
    input  logic [LinkBeatW-1:0] wd_beat_i,
    input  logic                 wd_take_i,
    output logic [ LinkBits-1:0] wd_data_o
);

  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned BeatW = LinkBeats > 1 ? $clog2(LinkBeats) : 1;

  // packed, so synthesis keeps the entries as flops and does not infer a memory past the flow's
  // 4,096-bit limit
  line_data_t [CmbEntries-1:0] data_q;
  line_data_t                  stage_data_q;
  logic       [    EntryW-1:0] wd_slot;
  logic                        wd_first;

  assign wd_slot = wd_entry_i;
  assign wd_first = wd_take_i && wd_beat_i == '0;

  // accumulate port
  assign acc_data_o = data_q[acc_index_i];

  always_ff @(posedge clk_i) begin
    if (write_valid_i) data_q[write_index_i] <= write_data_i;
  end

  // write data by link beat
  // The first beat comes from the entry, which is then copied into the staging register, so the
  // entry is reused while the rest of the line is sent.
  always_comb begin
    logic [LinkBeats-1:0][LinkBits-1:0] beats;
    beats = wd_beat_i == '0 ? data_q[wd_slot] : stage_data_q;
    wd_data_o = beats[wd_beat_i[BeatW-1:0]];
  end

  always_ff @(posedge clk_i) begin
    if (wd_first) stage_data_q <= data_q[wd_slot];
  end

  `AL1_ASSERT(WriteInRange, write_valid_i |-> 32'(write_index_i) < CmbEntries)
  `AL1_ASSERT(SendInRange, wd_first |-> 32'(wd_entry_i) < CmbEntries)
  // the link waits while an entry is data-pending, so it never copies a line being written
  `AL1_ASSERT_NEVER(SendOfWritten, wd_first && write_valid_i && write_index_i == wd_slot)
  `AL1_ASSERT_INIT(EntriesInRange, CmbEntries >= 2 && CmbEntries <= 32)
  `AL1_ASSERT_INIT(LinkBeatsLegal, LinkBeats * LinkBytes == LineBytes && LinkBeats <= MaxLinkBeats)

endmodule
