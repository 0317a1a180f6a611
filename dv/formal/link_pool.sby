[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl rtl/cfg/small/al1_cfg_pkg.sv rtl/al1_pkg.sv rtl/al1_fifo.sv rtl/al1_outq.sv rtl/al1_rsp_buf.sv rtl/al1_link.sv dv/formal/link_pool_harness.sv --top link_pool_harness
prep -flatten -top link_pool_harness

[files]
rtl/al1_assert.svh rtl/al1_assert.svh
rtl/cfg/small/al1_cfg_pkg.sv rtl/cfg/small/al1_cfg_pkg.sv
rtl/al1_pkg.sv rtl/al1_pkg.sv
rtl/al1_fifo.sv rtl/al1_fifo.sv
rtl/al1_outq.sv rtl/al1_outq.sv
rtl/al1_rsp_buf.sv rtl/al1_rsp_buf.sv
rtl/al1_link.sv rtl/al1_link.sv
dv/formal/link_pool_harness.sv dv/formal/link_pool_harness.sv
