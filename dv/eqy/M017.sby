[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/al1_pkg.sv gold/rtl/ram/al1_ram_1r1w.sv gold/rtl/al1_ret_path.sv gate/rtl/al1_ret_path.sv dv/formal/ret_env.sv dv/formal/ret_path_harness.sv dv/eqy/ret_path_miter.sv --top ret_path_miter
prep -top ret_path_miter

[files]
gold/rtl/al1_assert.svh gold/rtl/al1_assert.svh
gold/rtl/al1_pkg.sv gold/rtl/al1_pkg.sv
gold/rtl/ram/al1_ram_1r1w.sv gold/rtl/ram/al1_ram_1r1w.sv
gold/rtl/al1_ret_path.sv gold/rtl/al1_ret_path.sv
gate/rtl/al1_ret_path.sv gate/rtl/al1_ret_path.sv
dv/formal/ret_env.sv dv/formal/ret_env.sv
dv/formal/ret_path_harness.sv dv/formal/ret_path_harness.sv
dv/eqy/ret_path_miter.sv dv/eqy/ret_path_miter.sv
