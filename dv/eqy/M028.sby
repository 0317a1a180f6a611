[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/al1_pkg.sv gold/rtl/ram/al1_ram_1r1w.sv gold/rtl/al1_fifo.sv gold/rtl/al1_plru.sv gold/rtl/al1_tag_array.sv gold/rtl/al1_tag_pipe.sv gold/rtl/al1_wr_track.sv gate/rtl/al1_wr_track.sv dv/eqy/wr_track_miter.sv --top wr_track_miter
prep -top wr_track_miter

[files]
gold/rtl/al1_assert.svh gold/rtl/al1_assert.svh
gold/rtl/al1_pkg.sv gold/rtl/al1_pkg.sv
gold/rtl/ram/al1_ram_1r1w.sv gold/rtl/ram/al1_ram_1r1w.sv
gold/rtl/al1_fifo.sv gold/rtl/al1_fifo.sv
gold/rtl/al1_plru.sv gold/rtl/al1_plru.sv
gold/rtl/al1_tag_array.sv gold/rtl/al1_tag_array.sv
gold/rtl/al1_tag_pipe.sv gold/rtl/al1_tag_pipe.sv
gold/rtl/al1_wr_track.sv gold/rtl/al1_wr_track.sv
gate/rtl/al1_wr_track.sv gate/rtl/al1_wr_track.sv
dv/eqy/wr_track_miter.sv dv/eqy/wr_track_miter.sv
