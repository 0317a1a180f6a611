[gold]
read_slang -I gold/rtl gold/rtl/cfg/small/al1_cfg_pkg.sv gold/rtl/al1_pkg.sv gold/rtl/al1_fifo.sv gold/rtl/al1_rsp_buf.sv --top al1_rsp_buf -G Mshrs=4 -G WriteTags=4 -G LinkBytes=64 -G RspLines=2

[gate]
read_slang -I gate/rtl gate/rtl/cfg/small/al1_cfg_pkg.sv gate/rtl/al1_pkg.sv gate/rtl/al1_fifo.sv gate/rtl/al1_rsp_buf.sv --top al1_rsp_buf -G Mshrs=4 -G WriteTags=4 -G LinkBytes=64 -G RspLines=2

# both sides start from their reset state, and the assembly registers stay unmatched so that
# the differing reset value is compared sequentially inside one partition
[script]
prep -top al1_rsp_buf
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch assembly_*
gold-nomatch continues

[strategy pdr]
use sby
engine abc pdr
