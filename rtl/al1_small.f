+incdir+rtl

// packages
rtl/cfg/small/al1_cfg_pkg.sv
rtl/al1_pkg.sv

// ram wrappers
rtl/ram/al1_ram_1r1w.sv
rtl/ram/al1_ram_sp.sv
rtl/ram/al1_cmb_data.sv

// units
rtl/al1_fifo.sv
rtl/al1_tag_array.sv
rtl/al1_plru.sv
rtl/al1_tag_pipe.sv
rtl/al1_epoch_mgr.sv
rtl/al1_mshr.sv
rtl/al1_data_banks.sv
rtl/al1_ret_path.sv
rtl/al1_store_path.sv
rtl/al1_wr_track.sv
rtl/al1_outq.sv
rtl/al1_rsp_buf.sv
rtl/al1_regs.sv
rtl/al1_link.sv
rtl/al1_amo_alu.sv
rtl/al1_cmb_ctrl.sv
rtl/al1_cmb_accum.sv
rtl/al1_atomic.sv

// top
rtl/al1_top.sv
