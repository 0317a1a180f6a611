module tb_al1_fifo_case #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Width  = 8,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned pops_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned MaxReports = 10;

  typedef logic [Width-1:0] word_t;

  logic                     rst_n;
  logic                     push;
  word_t                    push_data;
  logic                     full;
  logic                     pop;
  word_t                    pop_data;
  logic                     empty;
  logic        [CountW-1:0] count;

  word_t                    model       [$];
  int unsigned              full_cycles;
  int unsigned              both_cycles;

  al1_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (pop),
      .data_o (pop_data),
      .empty_o(empty),
      .count_o(count)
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

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  task automatic report(string what);
    errors_o++;
    if (errors_o <= MaxReports) begin
      $display("ERROR %m Depth=%0d Width=%0d at %0t: %s", Depth, Width, $time, what);
    end
  endtask

  task automatic compare();
    if (count != CountW'(model.size())) begin
      report($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (empty != (model.size() == 0)) report($sformatf("empty %0b", empty));
    if (full != (model.size() == Depth)) report($sformatf("full %0b", full));
    if (model.size() != 0 && pop_data !== model[0]) begin
      report($sformatf("data %h, expected %h", pop_data, model[0]));
    end
  endtask

  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    bit          reset_now;

    done_o = 1'b0;
    errors_o = 0;
    pops_o = 0;
    full_cycles = 0;
    both_cycles = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    push_rate = 500;
    pop_rate = 500;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // rates change in phases so that the fifo runs full and runs dry
      if (cycle % PhaseCycles == 0) begin
        push_rate = 200 + 300 * $urandom_range(2);
        pop_rate  = 200 + 300 * $urandom_range(2);
      end

      compare();
      push = !full && chance(push_rate);
      pop = !empty && chance(pop_rate);
      push_data = random_word();
      reset_now = chance(2);

      if (full) full_cycles++;
      if (push && pop) both_cycles++;

      @(posedge clk_i);
      if (pop) begin
        void'(model.pop_front());
        pops_o++;
      end
      if (push) model.push_back(push_data);

      // reset in mid-traffic, then check the empty state
      @(negedge clk_i);
      if (reset_now) begin
        push  = 1'b0;
        pop   = 1'b0;
        rst_n = 1'b0;
        model.delete();
        #1;
        compare();
        @(negedge clk_i);
        rst_n = 1'b1;
      end
    end

    if (full_cycles == 0) report("never full");
    // a one-entry fifo is never pushed and popped in one cycle
    if (Depth > 1 && both_cycles == 0) report("never a push and a pop together");
    push = 1'b0;
    pop = 1'b0;
    done_o = 1'b1;
  end

endmodule
