[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -I rtl rtl/cfg/small/al1_cfg_pkg.sv rtl/al1_pkg.sv rtl/al1_fifo.sv rtl/ram/al1_ram_1r1w.sv rtl/al1_wr_track.sv dv/formal/epoch_release_harness.sv -G RelQueueDepth=4 --top epoch_release_harness
prep -flatten -top epoch_release_harness

[files]
rtl/al1_assert.svh rtl/al1_assert.svh
rtl/cfg/small/al1_cfg_pkg.sv rtl/cfg/small/al1_cfg_pkg.sv
rtl/al1_pkg.sv rtl/al1_pkg.sv
rtl/al1_fifo.sv rtl/al1_fifo.sv
rtl/ram/al1_ram_1r1w.sv rtl/ram/al1_ram_1r1w.sv
rtl/al1_wr_track.sv rtl/al1_wr_track.sv
dv/formal/epoch_release_harness.sv dv/formal/epoch_release_harness.sv
