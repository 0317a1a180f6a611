module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Depth = 64;
  localparam int unsigned Width = 256;

  logic [Width-1:0] mem[Depth];

  // random contents at power-up
  initial begin
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      for (int unsigned b = 0; b < Width; b++) begin
        if (b % 32 == 0) chunk = $urandom();
        mem[i][b] = chunk[b%32];
      end
    end
  end

  function automatic logic [Width-1:0] scramble();
    logic [Width-1:0] value;
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned b = 0; b < Width; b++) begin
      if (b % 32 == 0) chunk = $urandom();
      value[b] = chunk[b%32];
    end
    return value;
  endfunction

  // plain always, because the power-up fill also writes mem
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // the output is defined only after a read, so a write or an idle cycle scrambles it
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= scramble();
  end

endmodule
