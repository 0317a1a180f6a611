-f rtl/al1_small.f

// macro models
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv

// testbench
+incdir+dv/tb
// dv/tb files go here, packages first
dv/tb/tb_waivers.vlt
dv/tb/tb_l2_model.sv
dv/tb/tb_coalescer.sv
dv/tb/tb_ref_model.sv
dv/tb/tb_epoch_monitor.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
