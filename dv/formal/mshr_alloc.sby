[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top mshr_alloc_harness al1_pkg.sv al1_mshr.sv mshr_alloc_harness.sv
prep -top mshr_alloc_harness

[files]
rtl/al1_assert.svh
rtl/al1_pkg.sv
rtl/al1_mshr.sv
dv/formal/mshr_alloc_harness.sv
