module tb_coalescer
  import al1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,

    output logic rsp_ready_o,
    output logic acq_cpl_ready_o,
    output logic rel_cpl_ready_o
);

  req_t pending[$];
  longint unsigned pushed;
  longint unsigned accepted;

  // per-mille rates, set by the test
  int unsigned gap_permille;
  int unsigned rsp_stall_permille;
  int unsigned acq_stall_permille;
  int unsigned rel_stall_permille;

  initial begin
    gap_permille = 0;
    rsp_stall_permille = 0;
    acq_stall_permille = 0;
    rel_stall_permille = 0;
    pushed = 0;
    accepted = 0;
  end

  function automatic longint unsigned push(req_t request);
    pending.push_back(request);
    pushed++;
    return pushed;
  endfunction

  // Offers a request between two edges, for a test that holds the coalescer out of a reset pulse
  // so that the request is offered at the first edge after it.
  task automatic offer_now(req_t request);
    req_o <= request;
    req_valid_o <= 1'b1;
    pushed++;
  endtask

  function automatic bit idle();
    return pending.size() == 0 && !req_valid_o;
  endfunction

  function automatic int unsigned queued();
    return pending.size() + (req_valid_o ? 1 : 0);
  endfunction

  function automatic void set_backpressure(int unsigned gap, int unsigned rsp_stall,
                                           int unsigned acq_stall, int unsigned rel_stall);
    gap_permille = gap;
    rsp_stall_permille = rsp_stall;
    acq_stall_permille = acq_stall;
    rel_stall_permille = rel_stall;
  endfunction

  function automatic bit chance(int unsigned permille);
    return permille != 0 && ($urandom_range(999, 0) < permille);
  endfunction

  // request driver; a presented request holds until accepted
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      req_o <= '0;
    end else begin
      logic busy;
      busy = req_valid_o;
      if (req_valid_o && req_ready_i) begin
        accepted++;
        busy = 1'b0;
      end
      if (!busy) begin
        if (pending.size() != 0 && !chance(gap_permille)) begin
          req_o <= pending.pop_front();
          req_valid_o <= 1'b1;
        end else begin
          req_valid_o <= 1'b0;
        end
      end
    end
  end

  // response and completion backpressure
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_o <= 1'b0;
      acq_cpl_ready_o <= 1'b0;
      rel_cpl_ready_o <= 1'b0;
    end else begin
      rsp_ready_o <= !chance(rsp_stall_permille);
      acq_cpl_ready_o <= !chance(acq_stall_permille);
      rel_cpl_ready_o <= !chance(rel_stall_permille);
    end
  end

endmodule
