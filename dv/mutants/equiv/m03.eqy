# m03 flips the padding bit that lands in unused_padding, so rd_data must not change
[gold]
read_verilog -sv -lib gold/dv/models/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
read_slang gold/rtl/mem/fl2_sram_2p.sv --top fl2_sram_2p -G DEPTH=128 -G WIDTH=240
prep -top fl2_sram_2p

[gate]
read_verilog -sv -lib gate/dv/models/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
read_slang gate/rtl/mem/fl2_sram_2p.sv --top fl2_sram_2p -G DEPTH=128 -G WIDTH=240
prep -top fl2_sram_2p

[match fl2_sram_2p]
gold-nomatch *unused_padding*
gate-nomatch *unused_padding*

[strategy sat]
use sat
depth 5
