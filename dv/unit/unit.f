+incdir+rtl
rtl/al1_pkg.sv
rtl/ram/al1_ram_1r1w.sv
rtl/ram/al1_ram_sp.sv
rtl/al1_fifo.sv
rtl/al1_rsp_buf.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/tb_al1_ram_case.sv
dv/unit/tb_al1_ram.sv
dv/unit/tb_al1_fifo_case.sv
dv/unit/tb_al1_fifo.sv
rtl/al1_amo_alu.sv
rtl/ram/al1_cmb_data.sv
rtl/al1_cmb_ctrl.sv
rtl/al1_cmb_accum.sv
rtl/al1_atomic.sv
dv/unit/tb_al1_atomic_pkg.sv
dv/unit/tb_al1_atomic_alu.sv
dv/unit/tb_al1_atomic_case.sv
dv/unit/tb_al1_atomic.sv
dv/unit/tb_al1_rsp_buf_case.sv
dv/unit/tb_al1_rsp_buf.sv
rtl/al1_regs.sv
dv/unit/tb_al1_regs.sv
dv/unit/tb_al1_amo_alu_pkg.sv
dv/unit/tb_al1_amo_alu_case.sv
dv/unit/tb_al1_amo_alu.sv
