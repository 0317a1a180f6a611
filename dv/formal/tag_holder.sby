[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top tag_holder_harness al1_pkg.sv al1_ram_1r1w.sv al1_tag_array.sv al1_plru.sv al1_tag_pipe.sv tag_holder_harness.sv
prep -top tag_holder_harness

[files]
rtl/al1_assert.svh
rtl/al1_pkg.sv
rtl/ram/al1_ram_1r1w.sv
rtl/al1_tag_array.sv
rtl/al1_plru.sv
rtl/al1_tag_pipe.sv
dv/formal/tag_holder_harness.sv
