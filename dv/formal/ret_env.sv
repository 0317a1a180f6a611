module ret_env
  import al1_pkg::*;
#(
    parameter int unsigned RetSlots   = 4,
    parameter int unsigned RetEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices
    input logic             take_i,
    input wave_t            wave_i,
    input lane_mask_t       lanes_i,
    input logic       [1:0] kind_i,
    input ret_idx_t         target_i,
    input logic             close_i,
    input ret_idx_t         close_slot_i,
    input logic             write_i,
    input ret_idx_t         write_slot_i,
    input logic             write_error_i,
    input logic             ready_i,

    // unit side
    input  logic       avail_i,
    input  ret_idx_t   entry_i,
    input  ret_idx_t   slot_i,
    output logic       a_take_o,
    output wave_t      a_wave_o,
    output lane_mask_t a_lanes_o,
    output logic       c_valid_o,
    output pipe_op_t   c_op_o,
    output logic       c_merge_o,
    output ret_idx_t   c_merge_slot_o,
    output logic       e_slot_valid_o,
    output ret_idx_t   e_slot_o,
    output logic       e_slot_error_o,
    output logic       rsp_ready_o
);

  typedef enum logic [2:0] {
    SlotIdle     = 3'd0,
    SlotReserved = 3'd1,
    SlotOpen     = 3'd2,
    SlotClosed   = 3'd3,
    SlotWritten  = 3'd4
  } slot_state_e;

  localparam int unsigned SlotW = $clog2(RetSlots);

  localparam logic [1:0] KindHit = 2'd0;
  localparam logic [1:0] KindMiss = 2'd1;
  localparam logic [1:0] KindMerge = 2'd2;

  slot_state_e slot_state_q[RetSlots];

  // pipeline from A to C
  logic        t_take_q;
  ret_idx_t    t_entry_q;
  ret_idx_t    t_slot_q;
  logic        c_take_q;
  ret_idx_t    c_entry_q;
  ret_idx_t    c_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_take_q <= 1'b0;
      c_take_q <= 1'b0;
    end else begin
      t_take_q <= a_take_o;
      c_take_q <= t_take_q;
    end
  end

  always_ff @(posedge clk_i) begin
    t_entry_q <= entry_i;
    t_slot_q  <= slot_i;
    c_entry_q <= t_entry_q;
    c_slot_q  <= t_slot_q;
  end

  assign a_take_o  = take_i;
  assign a_wave_o  = wave_i;
  assign a_lanes_o = lanes_i;

  always_comb begin
    c_op_o           = '0;
    c_op_o.src       = SRC_FRONT;
    c_op_o.op        = OP_LOAD;
    c_op_o.ret_entry = c_entry_q;
    c_op_o.ret_slot  = c_slot_q;
  end

  assign c_valid_o      = c_take_q;
  assign c_merge_o      = c_take_q && kind_i == KindMerge;
  assign c_merge_slot_o = target_i;
  assign e_slot_valid_o = write_i;
  assign e_slot_o       = write_slot_i;
  assign e_slot_error_o = write_error_i;
  assign rsp_ready_o    = ready_i;

  // slot life as the pipeline sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < RetSlots; s++) slot_state_q[s] <= SlotIdle;
    end else begin
      for (int unsigned s = 0; s < RetSlots; s++) begin
        if (write_i && write_slot_i == ret_idx_t'(s)) slot_state_q[s] <= SlotWritten;
        if (close_i && close_slot_i == ret_idx_t'(s)) slot_state_q[s] <= SlotClosed;
        if (c_take_q && c_slot_q == ret_idx_t'(s)) begin
          case (kind_i)
            KindHit:  slot_state_q[s] <= SlotClosed;
            KindMiss: slot_state_q[s] <= SlotOpen;
            default:  slot_state_q[s] <= SlotIdle;
          endcase
        end
        if (a_take_o && slot_i == ret_idx_t'(s)) slot_state_q[s] <= SlotReserved;
      end
    end
  end

  // reset for the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // reset at the start and never again
    assume (rst_ni == !init_q);

    // a request is taken only when the unit offers an entry and a slot
    if (take_i) assume (avail_i && rst_ni);

    // a merge joins a different slot whose miss is still open
    assume (kind_i != 2'd3);
    if (c_merge_o) begin
      assume (target_i < ret_idx_t'(RetSlots));
      assume (target_i != c_slot_q);
      assume (slot_state_q[target_i[SlotW-1:0]] == SlotOpen);
    end

    // a fill passes C only in a cycle without a front op there
    if (close_i) begin
      assume (!c_take_q);
      assume (close_slot_i < ret_idx_t'(RetSlots));
      assume (slot_state_q[close_slot_i[SlotW-1:0]] == SlotOpen);
    end

    // a slot is written once, in a later cycle than its op or fill passed C
    if (write_i) begin
      assume (write_slot_i < ret_idx_t'(RetSlots));
      assume (slot_state_q[write_slot_i[SlotW-1:0]] == SlotClosed);
    end
  end

endmodule
