module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Depth = 256;
  localparam int unsigned Width = 256;

  logic [Width-1:0] mem[Depth];
  logic [     63:0] noise;
  logic [Width-1:0] fill;

  // the fill has a generator per instance, started from the run's seed and the instance name,
  // because drawing from $urandom would shift the testbench's stimulus whenever a RAM is added
  function automatic logic [63:0] start_state(int unsigned seed, string name);
    logic [63:0] value;
    value = 64'hcbf29ce484222325;
    for (int i = 0; i < name.len(); i++) value = (value ^ 64'(name[i])) * 64'h00000100000001b3;
    value += 64'(seed) * 64'h9e3779b97f4a7c15;
    value = (value ^ (value >> 30)) * 64'hbf58476d1ce4e5b9;
    value = (value ^ (value >> 27)) * 64'h94d049bb133111eb;
    value ^= value >> 31;
    // xorshift never leaves zero
    return value == '0 ? 64'h9e3779b97f4a7c15 : value;
  endfunction

  function automatic logic [63:0] xorshift(logic [63:0] value);
    value ^= value << 13;
    value ^= value >> 7;
    value ^= value << 17;
    return value;
  endfunction

  // the top 64 bits of a fill are also the next state
  function automatic logic [Width-1:0] scramble(logic [63:0] state);
    logic [Width-1:0] value;
    for (int unsigned c = 0; c < Width / 64; c++) begin
      state = xorshift(state);
      value[c*64+:64] = state;
    end
    return value;
  endfunction

  // random contents at power-up
  initial begin : power_up
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    noise = start_state(seed, $sformatf("%m"));
    for (int unsigned i = 0; i < Depth; i++) begin
      mem[i] = scramble(noise);
      noise  = mem[i][Width-1-:64];
    end
  end

  assign fill = scramble(noise);

  // plain always blocks, because the power-up fill also writes mem and noise
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // the output is defined only after a read, so a write or an idle cycle scrambles it
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= fill;
      noise  <= fill[Width-1-:64];
    end
  end

endmodule
