[gold]
read_slang -I gold/rtl gold/rtl/cfg/small/al1_cfg_pkg.sv gold/rtl/al1_pkg.sv gold/rtl/al1_fifo.sv gold/rtl/al1_epoch_mgr.sv --top al1_epoch_mgr -G Sets=32 -G Waves=8 -G EpochW=6
prep -top al1_epoch_mgr

[gate]
read_slang -I gate/rtl gate/rtl/cfg/small/al1_cfg_pkg.sv gate/rtl/al1_pkg.sv gate/rtl/al1_fifo.sv gate/rtl/al1_epoch_mgr.sv --top al1_epoch_mgr -G Sets=32 -G Waves=8 -G EpochW=6
prep -top al1_epoch_mgr

[strategy sat]
use sat
depth 1
