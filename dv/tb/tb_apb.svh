`ifndef TB_APB_SVH
`define TB_APB_SVH

// register offsets
localparam logic [ApbAddrW-1:0] ApbId = 12'h000;
localparam logic [ApbAddrW-1:0] ApbConfig0 = 12'h004;
localparam logic [ApbAddrW-1:0] ApbConfig1 = 12'h008;
localparam logic [ApbAddrW-1:0] ApbCtrl = 12'h010;
localparam logic [ApbAddrW-1:0] ApbTimeout = 12'h014;
localparam logic [ApbAddrW-1:0] ApbErrStatus = 12'h020;
localparam logic [ApbAddrW-1:0] ApbErrInfo = 12'h024;
localparam logic [ApbAddrW-1:0] ApbErrLineLo = 12'h028;
localparam logic [ApbAddrW-1:0] ApbErrLineHi = 12'h02C;
localparam logic [ApbAddrW-1:0] ApbCntHit = 12'h040;
localparam logic [ApbAddrW-1:0] ApbCntMiss = 12'h044;
localparam logic [ApbAddrW-1:0] ApbCntMerge = 12'h048;
localparam logic [ApbAddrW-1:0] ApbCntAdvance = 12'h04C;
localparam logic [ApbAddrW-1:0] ApbCntSweep = 12'h050;
localparam logic [ApbAddrW-1:0] ApbCntAcquire = 12'h054;
localparam logic [ApbAddrW-1:0] ApbCntRelease = 12'h058;
localparam logic [ApbAddrW-1:0] ApbCntLanes = 12'h05C;
localparam logic [ApbAddrW-1:0] ApbCntReduce = 12'h060;

// ID fields of release 1.0
localparam logic [23:0] ApbIdBlock = 24'h414C31;
localparam logic [3:0] ApbIdMajor = 4'd1;
localparam logic [3:0] ApbIdMinor = 4'd0;
localparam logic [ApbDataW-1:0] ApbIdValue = {ApbIdBlock, ApbIdMajor, ApbIdMinor};

localparam logic [ApbDataW-1:0] ApbCtrlMask = 32'h0000_FF01;
localparam logic [ApbDataW-1:0] ApbTimeoutReset = 32'h0040_0040;
localparam logic [ApbDataW-1:0] ApbErrStatusMask = 32'h0000_1FFE;

// One APB transfer. Signals change at the falling edge; the completer's answer is taken at the
// rising edge that ends the access phase, which is where the task returns.
task automatic apb_access(logic write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                          output logic [ApbDataW-1:0] rdata, output logic slverr);
  int unsigned waits = 0;
  @(negedge clk);
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = write;
  apb_paddr = addr;
  apb_pwdata = wdata;
  @(negedge clk);
  apb_penable = 1'b1;
  forever begin
    @(posedge clk);
    if (apb_pready) break;
    if (++waits > 16) begin
      u_ref.fail($sformatf("APB access to 0x%03h not ready after %0d cycles", addr, waits));
      break;
    end
  end
  rdata  = apb_prdata;
  slverr = apb_pslverr;
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
endtask

task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
  logic [ApbDataW-1:0] unused;
  logic slverr;
  apb_access(1'b1, addr, data, unused, slverr);
  if (slverr) u_ref.fail($sformatf("APB write to 0x%03h answered with pslverr", addr));
endtask

task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
  logic slverr;
  apb_access(1'b0, addr, '0, data, slverr);
  if (slverr) u_ref.fail($sformatf("APB read of 0x%03h answered with pslverr", addr));
endtask

task automatic apb_expect(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected,
                          string what = "");
  logic [ApbDataW-1:0] data;
  apb_read(addr, data);
  if (data !== expected) begin
    u_ref.fail($sformatf("register 0x%03h%s reads %h, expected %h", addr, what, data, expected));
  end
endtask

`endif
