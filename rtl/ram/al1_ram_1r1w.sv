`include "al1_assert.svh"

module al1_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskWidth = 1,
    parameter int unsigned FlopMaxBits = 4096
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    // whole words where no mask is connected
    input  logic [    MaskWidth-1:0] wmask_i = '1
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned MaskBits = Width / MaskWidth;
  localparam int unsigned MacroMinRows = 32;
  localparam int unsigned MacroMinBits = 1024;

  // tag arrays are below the flow's memory limit but map far smaller onto a register-file macro
  localparam bit UseFlops = Depth * Width <= FlopMaxBits &&
      (Depth < MacroMinRows || Depth * Width <= MacroMinBits);
  localparam int unsigned MacroWidth = 64;

  logic collide;

  assign collide = re_i && we_i && (raddr_i == waddr_i);

  if (UseFlops) begin : g_flops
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
      for (int unsigned m = 0; m < MaskWidth; m++) begin
        if (we_i && wmask_i[m])
          mem_q[waddr_i][m*MaskBits+:MaskBits] <= wdata_i[m*MaskBits+:MaskBits];
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= collide ? wdata_i : mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = Depth <= 64 ? 64 : 128;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_raddr;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [      Rows-1:0] row_re;
    logic [      Rows-1:0] row_we;
    logic [  PadWidth-1:0] wdata_pad;
    logic [     Width-1:0] wmask_bits;
    logic [  PadWidth-1:0] wmask_pad;
    logic [  PadWidth-1:0] row_rdata    [Rows];
    logic [  PadWidth-1:0] macro_rdata;
    logic                  macro_read_q;
    logic [     Width-1:0] hold_q;

    for (genvar m = 0; m < MaskWidth; m++) begin : g_mask
      assign wmask_bits[m*MaskBits+:MaskBits] = {MaskBits{wmask_i[m]}};
    end

    always_comb begin
      wdata_pad = '0;
      wmask_pad = '0;
      wdata_pad[Width-1:0] = wdata_i;
      wmask_pad[Width-1:0] = wmask_bits;
    end

    // row select
    if (Rows == 1) begin : g_one_row
      always_comb begin
        macro_raddr = '0;
        macro_waddr = '0;
        macro_raddr[AddrW-1:0] = raddr_i;
        macro_waddr[AddrW-1:0] = waddr_i;
      end
      assign row_re = re_i && !collide;
      assign row_we = we_i;
      assign macro_rdata = row_rdata[0];
    end else begin : g_rows
      localparam int unsigned RowW = AddrW - MacroAddrW;

      logic [RowW-1:0] read_row;
      logic [RowW-1:0] write_row;
      logic [RowW-1:0] read_row_q;

      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign read_row = raddr_i[AddrW-1:MacroAddrW];
      assign write_row = waddr_i[AddrW-1:MacroAddrW];

      for (genvar r = 0; r < Rows; r++) begin : g_row_enable
        assign row_re[r] = re_i && !collide && (read_row == RowW'(r));
        assign row_we[r] = we_i && (write_row == RowW'(r));
      end

      always_ff @(posedge clk_i) begin
        if (re_i) read_row_q <= read_row;
      end

      assign macro_rdata = row_rdata[read_row_q];
    end

    // macro tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re[r]),
              .wen_in   (row_we[r]),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re[r]),
              .wen_in   (row_we[r]),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // A read of the word being written takes the write data, because the macro leaves that
    // read undefined, so such a write must cover the whole word. hold_q keeps the last result,
    // because the macro output is valid only in the cycle after a read.
    always_ff @(posedge clk_i) begin
      macro_read_q <= re_i && !collide;
      if (re_i && collide) hold_q <= wdata_i;
      else if (macro_read_q) hold_q <= macro_rdata[Width-1:0];
    end

    assign rdata_o = macro_read_q ? macro_rdata[Width-1:0] : hold_q;

    if (PadWidth > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[PadWidth-1:Width];
    end
  end

  // address range
  if (Depth != (1 << AddrW)) begin : g_addr_check
    `AL1_ASSERT(ReadAddrInRange, re_i |-> raddr_i < AddrW'(Depth), clk_i, 1'b1)
    `AL1_ASSERT(WriteAddrInRange, we_i |-> waddr_i < AddrW'(Depth), clk_i, 1'b1)
  end

  // a read of the row being written sees no old bits
  `AL1_ASSERT_NEVER(PartialWriteRead, collide && wmask_i != '1, clk_i, 1'b1)

  `AL1_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `AL1_ASSERT_INIT(WidthAtLeastOne, Width >= 1)
  `AL1_ASSERT_INIT(MaskDividesWidth, MaskWidth >= 1 && Width % MaskWidth == 0)

endmodule
