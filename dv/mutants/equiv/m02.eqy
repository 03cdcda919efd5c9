# m02 flips the padding bit that lands in unused_padding, so rdata must not change
[gold]
read_verilog -sv -lib gold/dv/models/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
read_slang gold/rtl/mem/fl2_sram_1p.sv --top fl2_sram_1p -G DEPTH=200 -G WIDTH=100
prep -top fl2_sram_1p

[gate]
read_verilog -sv -lib gate/dv/models/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
read_slang gate/rtl/mem/fl2_sram_1p.sv --top fl2_sram_1p -G DEPTH=200 -G WIDTH=100
prep -top fl2_sram_1p

[match fl2_sram_1p]
gold-nomatch *unused_padding*
gate-nomatch *unused_padding*

[strategy sat]
use sat
depth 5
