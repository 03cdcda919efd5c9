[tasks]
bmc
ci
bmc_walk walk
reach_read reach
reach_handover reach
reach_walk walk
pdr_single_writer pdr
pdr_inclusion pdr

[options]
bmc: mode bmc
bmc: depth 36
ci: mode bmc
ci: depth 20
bmc_walk: mode bmc
bmc_walk: depth 24
reach: mode bmc
reach: depth 48
reach: expect fail
reach_handover: vcd off
reach_walk: mode bmc
reach_walk: depth 24
reach_walk: expect fail
reach_walk: vcd off
pdr: mode prove
multiclock off
bmc: timeout 5400
ci: timeout 1200
walk: timeout 2700
reach_read: timeout 5400
reach_handover: timeout 1800
pdr: timeout 900

[engines]
bmc: abc dc2; scleanup; &get; &scorr; &put; dc2; bmc3 -c
ci: abc dc2; scleanup; &get; &scorr; &put; dc2; bmc3 -c
walk: abc dc2; scleanup; &get; &scorr; &put; dc2; bmc3 -c
reach_read: abc dc2; scleanup; bmc3 -c
reach_handover: abc dc2; scleanup; &get; &scorr; &put; dc2; bmc3 -c
pdr: abc dc2; scleanup; &get; &scorr; &put; dc2; pdr

[script]
reach_read: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top -G REACH=1
reach_handover: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top -G REACH=2
reach_walk: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top -G REACH=1
bmc: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top
ci: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top
bmc_walk: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top
pdr: read_slang -F dv/formal/fl2_fv.f --top fl2_fv_top
prep -top fl2_fv_top
walk: flatten
memory_nordff
memory_map
setundef -init -zero
walk: async2sync
walk: sim -r ../../walk_state.yw -w -assert -q
techmap
opt -fast
setundef -anyseq
bmc: chformal -assert -remove t:$check n:*sva_progress %i
ci: chformal -assert -remove t:$check n:*sva_progress %i
bmc_walk: chformal -assert -remove t:$assert n:*sva_progress %i
reach_walk: chformal -assert -remove t:$assert n:reach_* %d
reach: chformal -assert -remove t:$check n:reach_* %d
pdr_single_writer: chformal -assert -remove t:$check n:*single_writer %d
pdr_inclusion: chformal -assert -remove t:$check n:*inclusion %d

[files]
rtl ../../rtl
dv/formal/fl2_fv.f fl2_fv.f
dv/formal/fl2_fv_sram.sv fl2_fv_sram.sv
dv/formal/fl2_fv_l1.sv fl2_fv_l1.sv
dv/formal/fl2_fv_mem.sv fl2_fv_mem.sv
dv/formal/fl2_fv_top.sv fl2_fv_top.sv
