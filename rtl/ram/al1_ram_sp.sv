`include "al1_assert.svh"

module al1_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroWidth = 256;

  if (Depth * Width <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

`ifndef SYNTHESIS
    // random contents at power-up
    initial begin
      logic [31:0] chunk;
      chunk = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        for (int unsigned b = 0; b < Width; b++) begin
          if (b % 32 == 0) chunk = $urandom();
          mem_q[i][b] = chunk[b%32];
        end
      end
    end
`endif

    // plain always, because the power-up fill also writes mem_q
    always @(posedge clk_i) begin
      if (ce_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = Depth <= 64 ? 64 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [      Rows-1:0] row_ce;
    logic [  PadWidth-1:0] wdata_pad;
    logic [  PadWidth-1:0] row_rdata    [Rows];
    logic [  PadWidth-1:0] macro_rdata;
    logic                  macro_read_q;
    logic [     Width-1:0] hold_q;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[Width-1:0] = wdata_i;
    end

    // row select
    if (Rows == 1) begin : g_one_row
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrW-1:0] = addr_i;
      end
      assign row_ce = ce_i;
      assign macro_rdata = row_rdata[0];
    end else begin : g_rows
      localparam int unsigned RowW = AddrW - MacroAddrW;

      logic [RowW-1:0] row;
      logic [RowW-1:0] read_row_q;

      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = addr_i[AddrW-1:MacroAddrW];

      for (genvar r = 0; r < Rows; r++) begin : g_row_enable
        assign row_ce[r] = ce_i && (row == RowW'(r));
      end

      always_ff @(posedge clk_i) begin
        if (ce_i && !we_i) read_row_q <= row;
      end

      assign macro_rdata = row_rdata[read_row_q];
    end

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // hold_q keeps the last result, because the macro output is valid only in the cycle after
    // a read
    always_ff @(posedge clk_i) begin
      macro_read_q <= ce_i && !we_i;
      if (macro_read_q) hold_q <= macro_rdata[Width-1:0];
    end

    assign rdata_o = macro_read_q ? macro_rdata[Width-1:0] : hold_q;

    if (PadWidth > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[PadWidth-1:Width];
    end
  end

  // address range
  if (Depth != (1 << AddrW)) begin : g_addr_check
    `AL1_ASSERT(AddrInRange, ce_i |-> addr_i < AddrW'(Depth), clk_i, 1'b1)
  end

  `AL1_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `AL1_ASSERT_INIT(WidthAtLeastOne, Width >= 1)

endmodule
