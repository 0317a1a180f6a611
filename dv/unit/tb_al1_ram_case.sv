module tb_al1_ram_case #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    parameter int unsigned Cycles = 20000,
    // write mask bits and flop limit of the two-port ram
    parameter int unsigned MaskWidth = 1,
    parameter int unsigned FlopMaxBits = 4096
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned HotAddrs = 4;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned MaskBits = Width / MaskWidth;

  typedef logic [Width-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [MaskWidth-1:0] mask_t;

  // two-port ram
  logic  rf_re;
  addr_t rf_raddr;
  word_t rf_rdata;
  logic  rf_we;
  addr_t rf_waddr;
  word_t rf_wdata;
  mask_t rf_wmask;

  // single-port ram
  logic  sp_ce;
  logic  sp_we;
  addr_t sp_addr;
  word_t sp_wdata;
  word_t sp_rdata;

  // reference state
  word_t rf_model[Depth];
  bit    rf_known[Depth];
  mask_t rf_parts[Depth];
  word_t rf_expect;
  bit    rf_expect_known;
  word_t sp_model[Depth];
  bit    sp_known[Depth];
  word_t sp_expect;
  bit    sp_expect_known;
  addr_t hot[HotAddrs];

  al1_ram_1r1w #(
      .Depth(Depth),
      .Width(Width),
      .MaskWidth(MaskWidth),
      .FlopMaxBits(FlopMaxBits)
  ) u_ram_1r1w (
      .clk_i  (clk_i),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .wmask_i(rf_wmask)
  );

  al1_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram_sp (
      .clk_i  (clk_i),
      .ce_i   (sp_ce),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  function automatic word_t random_word();
    word_t value;
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned b = 0; b < Width; b++) begin
      if (b % 32 == 0) chunk = $urandom();
      value[b] = chunk[b%32];
    end
    return value;
  endfunction

  // a quarter of the addresses come from a few hot ones, so words are rewritten and reread
  function automatic addr_t random_addr();
    if ($urandom_range(3) == 0) return hot[$urandom_range(HotAddrs-1)];
    return addr_t'($urandom_range(Depth - 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // whole words, single parts, and random parts in equal shares
  function automatic mask_t random_mask();
    mask_t mask;
    int unsigned kind;
    kind = $urandom_range(2);
    case (kind)
      0: mask = '1;
      1: begin
        mask = '0;
        mask[$urandom_range(MaskWidth-1)] = 1'b1;
      end
      default: begin
        for (int unsigned m = 0; m < MaskWidth; m++) mask[m] = chance(50);
      end
    endcase
    return mask;
  endfunction

  // masked write into the model; a word is known once every part has been written
  task automatic model_write(addr_t addr, word_t data, mask_t mask);
    for (int unsigned m = 0; m < MaskWidth; m++) begin
      if (mask[m]) begin
        rf_model[addr][m*MaskBits+:MaskBits] = data[m*MaskBits+:MaskBits];
        rf_parts[addr][m] = 1'b1;
      end
    end
    rf_known[addr] = rf_parts[addr] == '1;
  endtask

  task automatic report(string name, word_t got, word_t expected);
    errors_o++;
    if (errors_o <= MaxReports) begin
      $display("ERROR %m %s Depth=%0d Width=%0d at %0t: got %h, expected %h", name, Depth, Width,
               $time, got, expected);
    end
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    rf_re = 1'b0;
    rf_we = 1'b0;
    rf_raddr = '0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_wmask = '1;
    sp_ce = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    rf_expect = '0;
    sp_expect = '0;
    rf_expect_known = 1'b0;
    sp_expect_known = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      rf_known[i] = 1'b0;
      rf_parts[i] = '0;
      sp_known[i] = 1'b0;
    end
    hot[0] = '0;
    hot[1] = addr_t'(Depth - 1);
    for (int unsigned h = 2; h < HotAddrs; h++) hot[h] = addr_t'($urandom_range(Depth - 1));

    @(negedge clk_i);
    repeat (Cycles) begin
      // stimulus
      rf_re = chance(60);
      rf_we = chance(60);
      rf_raddr = random_addr();
      rf_waddr = chance(25) ? rf_raddr : random_addr();
      rf_wdata = random_word();
      // a read of the row being written takes a whole-word write only
      rf_wmask = rf_re && rf_waddr == rf_raddr ? '1 : random_mask();
      sp_ce = chance(75);
      sp_we = chance(45);
      sp_addr = random_addr();
      sp_wdata = random_word();

      // reference, on the values sampled at this edge
      @(posedge clk_i);
      if (rf_re) begin
        if (rf_we && rf_waddr == rf_raddr) begin
          rf_expect = rf_wdata;
          rf_expect_known = 1'b1;
        end else begin
          rf_expect = rf_model[rf_raddr];
          rf_expect_known = rf_known[rf_raddr];
        end
      end
      if (rf_we) model_write(rf_waddr, rf_wdata, rf_wmask);
      if (sp_ce && !sp_we) begin
        sp_expect = sp_model[sp_addr];
        sp_expect_known = sp_known[sp_addr];
      end
      if (sp_ce && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end

      // compare, also in cycles without a read
      @(negedge clk_i);
      if (rf_expect_known) begin
        checks_o++;
        if (rf_rdata !== rf_expect) report("al1_ram_1r1w", rf_rdata, rf_expect);
      end
      if (sp_expect_known) begin
        checks_o++;
        if (sp_rdata !== sp_expect) report("al1_ram_sp", sp_rdata, sp_expect);
      end
    end

    rf_re  = 1'b0;
    rf_we  = 1'b0;
    sp_ce  = 1'b0;
    done_o = 1'b1;
  end

endmodule
