module tb_top
  import al1_pkg::*;
#(
    // swept values, overridden with -G at build time
    parameter int unsigned CacheBytes = al1_cfg_pkg::CacheBytes,
    parameter int unsigned Ways = al1_cfg_pkg::Ways,
    parameter int unsigned Mshrs = al1_cfg_pkg::Mshrs,
    parameter int unsigned Waves = al1_cfg_pkg::Waves,
    parameter int unsigned EpochW = al1_cfg_pkg::EpochW
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned LinkBytes = al1_cfg_pkg::LinkBytes;
  localparam int unsigned RspLines = al1_cfg_pkg::RspLines;
  localparam int unsigned ReqCredits = al1_cfg_pkg::ReqCredits;
  localparam int unsigned WdCredits = al1_cfg_pkg::WdCredits;
  localparam int unsigned Sets = CacheBytes / LineBytes / Ways;
  localparam int unsigned LinkBeats = LineBytes / LinkBytes;
  localparam int unsigned RspCredits = RspLines * LinkBeats;
  localparam int unsigned LinkBits = LinkBytes * 8;
  localparam bit Large = CacheBytes >= 65536;

  // throughput targets of the requirements
  localparam int unsigned StreamLatency = Large ? 120 : 60;
  localparam real StreamTarget = 0.80;
  localparam real HitTarget = Large ? 0.95 : 0.47;
  localparam int unsigned HitRequests = 20000;

  logic clk;
  logic rst_n;

  logic req_valid;
  logic req_ready;
  req_t req;
  logic rsp_valid;
  logic rsp_ready;
  rsp_t rsp;
  logic acq_cpl_valid;
  logic acq_cpl_ready;
  cpl_t acq_cpl;
  logic rel_cpl_valid;
  logic rel_cpl_ready;
  cpl_t rel_cpl;

  logic link_req_valid;
  link_req_t link_req;
  logic link_req_credit;
  logic link_wd_valid;
  logic [LinkBits-1:0] link_wd_data;
  logic [LinkBytes-1:0] link_wd_mask;
  logic link_wd_last;
  logic link_wd_credit;
  logic link_rsp_valid;
  link_rsp_t link_rsp;
  logic [LinkBits-1:0] link_rsp_data;
  logic link_rsp_credit;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ApbAddrW-1:0] apb_paddr;
  logic [ApbDataW-1:0] apb_pwdata;
  logic [ApbDataW-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic l2_wr_valid;
  line_addr_t l2_wr_line;
  byte_mask_t l2_wr_mask;
  line_data_t l2_wr_data;
  logic l2_wr_remote;
  logic l2_wr_failed;
  logic l2_rd_valid;
  line_addr_t l2_rd_line;
  line_data_t l2_rd_data;
  int unsigned l2_errors;

  // clock and reset
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // return buffers follow the MSHR count as in the build packages
  al1_top #(
      .CacheBytes(CacheBytes),
      .Ways(Ways),
      .Mshrs(Mshrs),
      .Waves(Waves),
      .EpochW(EpochW),
      .RetSlots(Mshrs + al1_cfg_pkg::RetSlots - al1_cfg_pkg::Mshrs),
      .RetEntries(Mshrs + al1_cfg_pkg::RetEntries - al1_cfg_pkg::Mshrs)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i(req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o(rsp),
      .acq_cpl_valid_o(acq_cpl_valid),
      .acq_cpl_ready_i(acq_cpl_ready),
      .acq_cpl_o(acq_cpl),
      .rel_cpl_valid_o(rel_cpl_valid),
      .rel_cpl_ready_i(rel_cpl_ready),
      .rel_cpl_o(rel_cpl),
      .link_req_valid_o(link_req_valid),
      .link_req_o(link_req),
      .link_req_credit_i(link_req_credit),
      .link_wd_valid_o(link_wd_valid),
      .link_wd_data_o(link_wd_data),
      .link_wd_mask_o(link_wd_mask),
      .link_wd_last_o(link_wd_last),
      .link_wd_credit_i(link_wd_credit),
      .link_rsp_valid_i(link_rsp_valid),
      .link_rsp_i(link_rsp),
      .link_rsp_data_i(link_rsp_data),
      .link_rsp_credit_o(link_rsp_credit),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_prdata_o(apb_prdata),
      .apb_pready_o(apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o(irq)
  );

  // a test may keep the coalescer out of reset to offer requests while the block is in reset
  bit coal_hold = 1'b0;
  logic coal_rst_n;
  assign coal_rst_n = rst_n | coal_hold;

  tb_coalescer u_coal (
      .clk_i(clk),
      .rst_ni(coal_rst_n),
      .req_valid_o(req_valid),
      .req_ready_i(req_ready),
      .req_o(req),
      .rsp_ready_o(rsp_ready),
      .acq_cpl_ready_o(acq_cpl_ready),
      .rel_cpl_ready_o(rel_cpl_ready)
  );

  tb_l2_model #(
      .LinkBytes (LinkBytes),
      .ReqCredits(ReqCredits),
      .WdCredits (WdCredits),
      .RspCredits(RspCredits)
  ) u_l2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .link_req_valid_i(link_req_valid),
      .link_req_i(link_req),
      .link_req_credit_o(link_req_credit),
      .link_wd_valid_i(link_wd_valid),
      .link_wd_data_i(link_wd_data),
      .link_wd_mask_i(link_wd_mask),
      .link_wd_last_i(link_wd_last),
      .link_wd_credit_o(link_wd_credit),
      .link_rsp_valid_o(link_rsp_valid),
      .link_rsp_o(link_rsp),
      .link_rsp_data_o(link_rsp_data),
      .link_rsp_credit_i(link_rsp_credit),
      .wr_valid_o(l2_wr_valid),
      .wr_line_o(l2_wr_line),
      .wr_mask_o(l2_wr_mask),
      .wr_data_o(l2_wr_data),
      .wr_remote_o(l2_wr_remote),
      .wr_failed_o(l2_wr_failed),
      .rd_valid_o(l2_rd_valid),
      .rd_line_o(l2_rd_line),
      .rd_data_o(l2_rd_data),
      .errors_o(l2_errors)
  );

  tb_ref_model #(
      .Waves (Waves),
      .EpochW(EpochW)
  ) u_ref (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_ready_i(req_ready),
      .req_i(req),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_i(rsp),
      .acq_cpl_valid_i(acq_cpl_valid),
      .acq_cpl_ready_i(acq_cpl_ready),
      .acq_cpl_i(acq_cpl),
      .rel_cpl_valid_i(rel_cpl_valid),
      .rel_cpl_ready_i(rel_cpl_ready),
      .rel_cpl_i(rel_cpl),
      .link_req_valid_i(link_req_valid),
      .link_req_i(link_req),
      .link_rsp_valid_i(link_rsp_valid),
      .link_rsp_i(link_rsp),
      .link_rsp_credit_i(link_rsp_credit),
      .wr_valid_i(l2_wr_valid),
      .wr_line_i(l2_wr_line),
      .wr_mask_i(l2_wr_mask),
      .wr_data_i(l2_wr_data),
      .wr_remote_i(l2_wr_remote),
      .wr_failed_i(l2_wr_failed),
      .rd_valid_i(l2_rd_valid),
      .rd_line_i(l2_rd_line),
      .l2_errors_i(l2_errors)
  );

`ifdef AL1_GATES
  // The monitor and the cover points read signals inside the units, which a synthesized netlist
  // does not keep, so the gate-level run holds the monitor in reset and leaves the cover points
  // out.
  tb_epoch_monitor #(
      .EpochW(EpochW),
      .Waves (Waves),
      .Mshrs (Mshrs),
      .Ways  (Ways)
  ) u_epoch_monitor (
      .clk_i(clk),
      .rst_ni(1'b0),
      .epoch_i('0),
      .wave_epoch_i('0),
      .mshr_open_i('0),
      .mshr_epoch_i('0),
      .c_lookup_i(1'b0),
      .c_way_valid_i('0),
      .c_way_epoch_i('0)
  );
`else
  tb_epoch_monitor #(
      .EpochW(EpochW),
      .Waves (Waves),
      .Mshrs (Mshrs),
      .Ways  (Ways)
  ) u_epoch_monitor (
      .clk_i(clk),
      .rst_ni(rst_n),
      .epoch_i(u_dut.u_epoch_mgr.epoch_q),
      .wave_epoch_i(u_dut.u_epoch_mgr.wave_epoch_q),
      .mshr_open_i(u_dut.u_mshr.open_q),
      .mshr_epoch_i(u_dut.u_mshr.epoch_q),
      .c_lookup_i(u_dut.u_tag_pipe.c_lookup),
      .c_way_valid_i(u_dut.u_tag_pipe.c_valid),
      .c_way_epoch_i(u_dut.u_tag_pipe.c_epoch)
  );

  tb_cover #(
      .Waves (Waves),
      .Mshrs (Mshrs),
      .EpochW(EpochW)
  ) u_cover (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
`endif

  // register port idle
  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
  end

  // cycle watchdog: no handshake or link activity for this many cycles while work is left
  int unsigned watchdog_limit = 3000;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (!u_coal.idle() || u_ref.outstanding() != 0) &&
        u_ref.cycle - u_ref.last_progress > watchdog_limit) begin
      u_ref.dump();
      u_ref.fail($sformatf(
                 "watchdog: no progress for %0d cycles, %0d operations outstanding",
                 watchdog_limit,
                 u_ref.outstanding()
                 ));
      $fatal(1, "TEST FAILED");
    end
  end

  `include "tb_tests.svh"

endmodule
