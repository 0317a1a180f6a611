`include "al1_assert.svh"

module al1_plru #(
    parameter int unsigned Sets = 64,
    parameter int unsigned Ways = 8,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned WayBits = $clog2(Ways),
    localparam int unsigned TreeBits = Ways - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // tree read for the op at T
    input  logic [ SetBits-1:0] t_set_i,
    output logic [TreeBits-1:0] t_tree_o,

    // victim and touch at C, on the corrected tree of the set
    input  logic [TreeBits-1:0] c_tree_i,
    output logic [ WayBits-1:0] c_victim_o,
    input  logic                c_touch_i,
    input  logic [ SetBits-1:0] c_set_i,
    input  logic [ WayBits-1:0] c_way_i,
    output logic [TreeBits-1:0] c_tree_o
);

  logic [TreeBits-1:0] tree_q[Sets];

  assign t_tree_o = tree_q[t_set_i];

  // a node bit of one points the victim search at the upper half
  always_comb begin
    int unsigned node;
    node = 0;
    for (int unsigned level = 0; level < WayBits; level++) begin
      node = 2 * node + 1 + int'(c_tree_i[node]);
    end
    c_victim_o = WayBits'(node - TreeBits);
  end

  // point every node on the path away from the touched way
  always_comb begin
    int unsigned node;
    logic        upper;
    node     = 0;
    c_tree_o = c_tree_i;
    for (int unsigned level = 0; level < WayBits; level++) begin
      upper          = c_way_i[WayBits-1-level];
      c_tree_o[node] = !upper;
      node           = 2 * node + 1 + int'(upper);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        tree_q[s] <= '0;
      end
    end else if (c_touch_i) begin
      tree_q[c_set_i] <= c_tree_o;
    end
  end

  `AL1_ASSERT_INIT(WaysPowerOfTwo, Ways >= 2 && (Ways & (Ways - 1)) == 0)
  `AL1_ASSERT_KNOWN(TouchKnown, c_touch_i)

endmodule
