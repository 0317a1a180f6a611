module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Depth = 128;
  localparam int unsigned Width = 64;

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
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // the output is defined only after a read, and a read of the word written in the same
  // cycle is undefined (both clocks are one clock in this design), so those cases scramble it
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= scramble();
  end

endmodule
