[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ret_path_harness al1_pkg.sv al1_ram_1r1w.sv al1_ret_path.sv ret_env.sv ret_path_harness.sv
prep -top ret_path_harness

[files]
rtl/al1_assert.svh
rtl/al1_pkg.sv
rtl/ram/al1_ram_1r1w.sv
rtl/al1_ret_path.sv
dv/formal/ret_env.sv
dv/formal/ret_path_harness.sv
