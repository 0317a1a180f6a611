module tb_epoch_monitor #(
    parameter int unsigned EpochW = 12,
    parameter int unsigned Waves = 32,
    parameter int unsigned Mshrs = 64,
    parameter int unsigned Ways = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [EpochW-1:0]            epoch_i,
    input logic [ Waves-1:0][EpochW-1:0] wave_epoch_i,
    input logic [ Mshrs-1:0]            mshr_open_i,
    input logic [ Mshrs-1:0][EpochW-1:0] mshr_epoch_i,
    input logic                         c_lookup_i,
    input logic [  Ways-1:0]            c_way_valid_i,
    input logic [  Ways-1:0][EpochW-1:0] c_way_epoch_i
);

  localparam logic [EpochW-1:0] HalfRange = 1 << (EpochW - 1);

  logic [EpochW-1:0] last_epoch;
  bit                started = 0;
  longint unsigned   lines_checked = 0;

  function automatic bit young(logic [EpochW-1:0] epoch);
    return EpochW'(epoch_i - epoch) < HalfRange;
  endfunction

  task automatic violation(string what);
    $error("epoch window: %s at epoch %0d", what, epoch_i);
  endtask

  // a reset pulse between two edges clears the counter, so the monitor restarts on it too
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started <= 0;
    end else begin
      if ($isunknown(epoch_i)) violation("counter unknown");
      else if (started && epoch_i != last_epoch && epoch_i != EpochW'(last_epoch + 1'b1)) begin
        violation($sformatf("counter moved from %0d", last_epoch));
      end
      for (int unsigned w = 0; w < Waves; w++) begin
        if (!young(wave_epoch_i[w])) violation($sformatf("wave %0d at %0d", w, wave_epoch_i[w]));
      end
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (mshr_open_i[m] && !young(mshr_epoch_i[m])) begin
          violation($sformatf("open MSHR %0d at %0d", m, mshr_epoch_i[m]));
        end
      end
      if (c_lookup_i) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (c_way_valid_i[w]) begin
            lines_checked++;
            if (!young(c_way_epoch_i[w])) begin
              violation($sformatf("way %0d read at C at %0d", w, c_way_epoch_i[w]));
            end
          end
        end
      end
      last_epoch <= epoch_i;
      started <= 1;
    end
  end

endmodule
