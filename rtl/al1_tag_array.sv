`include "al1_assert.svh"

module al1_tag_array #(
    parameter int unsigned Sets = 64,
    parameter int unsigned Ways = 8,
    parameter int unsigned TagW = 35,
    parameter int unsigned EpochW = 12,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned WayBits = $clog2(Ways)
) (
    input logic clk_i,
    input logic rst_ni,

    // tag and epoch read, issued at A and seen at T
    input  logic                           a_read_i,
    input  logic [SetBits-1:0]             a_set_i,
    output logic [   Ways-1:0][  TagW-1:0] t_tag_o,
    output logic [   Ways-1:0][EpochW-1:0] t_epoch_o,

    // valid and written bits, read at T
    input  logic [SetBits-1:0] t_set_i,
    output logic [   Ways-1:0] t_valid_o,
    output logic [   Ways-1:0] t_written_o,

    // install, valid and written update at C
    input logic               c_install_i,
    input logic [SetBits-1:0] c_set_i,
    input logic [WayBits-1:0] c_way_i,
    input logic [   TagW-1:0] c_tag_i,
    input logic [ EpochW-1:0] c_epoch_i,
    input logic               c_valid_write_i,
    input logic [   Ways-1:0] c_valid_i,
    input logic [   Ways-1:0] c_written_i
);

  localparam int unsigned EntryW = TagW + EpochW;

  logic [Ways-1:0] valid_q  [Sets];
  logic [Ways-1:0] written_q[Sets];

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [EntryW-1:0] rdata;

    al1_ram_1r1w #(
        .Depth(Sets),
        .Width(EntryW)
    ) u_ram (
        .clk_i,
        .re_i   (a_read_i),
        .raddr_i(a_set_i),
        .rdata_o(rdata),
        .we_i   (c_install_i && c_way_i == WayBits'(w)),
        .waddr_i(c_set_i),
        .wdata_i({c_tag_i, c_epoch_i})
    );

    assign t_tag_o[w]   = rdata[EntryW-1:EpochW];
    assign t_epoch_o[w] = rdata[EpochW-1:0];
  end

  assign t_valid_o   = valid_q[t_set_i];
  assign t_written_o = written_q[t_set_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_q[s]   <= '0;
        written_q[s] <= '0;
      end
    end else if (c_valid_write_i) begin
      valid_q[c_set_i]   <= c_valid_i;
      written_q[c_set_i] <= c_written_i;
    end
  end

  `AL1_ASSERT_KNOWN(InstallKnown, c_install_i)
  `AL1_ASSERT_KNOWN(ValidWriteKnown, c_valid_write_i)
  `AL1_ASSERT(InstallSetsValid, c_install_i |-> c_valid_write_i && c_valid_i[c_way_i])
  `AL1_ASSERT(InstallClearsWritten, c_install_i |-> !c_written_i[c_way_i])

endmodule
