[tasks]
prove
deep
cover

[options]
prove: mode bmc
prove: depth 28
deep: mode bmc
deep: depth 60
cover: mode cover
cover: depth 30
multiclock off
timeout 6000

[engines]
prove: smtbmc yices
cover: smtbmc yices
deep: abc bmc3

[script]
read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top
prep -top fl2_fv_top
memory_nordff
memory_map
setundef -init -zero
deep: techmap
deep: opt -fast
setundef -anyseq
prove: chformal -assert -remove t:$check n:*sva_progress %i
deep: chformal -assert -remove t:$check n:*sva_progress %i

[files]
rtl ../../rtl
dv/formal/fl2_fv.f fl2_fv.f
dv/formal/fl2_fv_sram.sv fl2_fv_sram.sv
dv/formal/fl2_fv_l1.sv fl2_fv_l1.sv
dv/formal/fl2_fv_mem.sv fl2_fv_mem.sv
dv/formal/fl2_fv_top.sv fl2_fv_top.sv
