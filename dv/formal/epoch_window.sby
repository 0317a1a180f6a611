[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl rtl/cfg/small/al1_cfg_pkg.sv rtl/al1_pkg.sv rtl/al1_fifo.sv rtl/al1_epoch_mgr.sv dv/formal/epoch_window_harness.sv --top epoch_window_harness -G Sets=4
prep -flatten -top epoch_window_harness

[files]
rtl/al1_assert.svh rtl/al1_assert.svh
rtl/cfg/small/al1_cfg_pkg.sv rtl/cfg/small/al1_cfg_pkg.sv
rtl/al1_pkg.sv rtl/al1_pkg.sv
rtl/al1_fifo.sv rtl/al1_fifo.sv
rtl/al1_epoch_mgr.sv rtl/al1_epoch_mgr.sv
dv/formal/epoch_window_harness.sv dv/formal/epoch_window_harness.sv
