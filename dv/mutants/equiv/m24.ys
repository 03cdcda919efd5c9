# m24 sets p1_override in reset instead of clearing it. The two designs then differ only in
# that register, and only in a cycle after a reset edge, when fl2_bank_lookup has cleared
# p1_valid. eqy cannot match the register, so we cut every register of the resolve stage
# into a shared input and output (matched state), tie p1_override to 0 in the gold copy and
# to 1 in the gate copy, and ask SAT whether any output or next state differs with p1_valid
# low. data_row only reaches the data RAM address, which the RAM ignores while data_en is
# low, so it is compared only with data_en high.

# Read one copy, cut its registers and tie p1_override
design -reset
read_slang gold/rtl/fl2_pkg.sv gold/rtl/bank/fl2_bank_pkg.sv gold/rtl/bank/fl2_dir.sv gold/rtl/bank/fl2_plru.sv gold/rtl/bank/fl2_bank_match.sv gold/rtl/bank/fl2_bank_decide.sv gold/rtl/bank/fl2_bank_update.sv gold/rtl/bank/fl2_bank_resolve.sv --top fl2_bank_resolve
prep -top fl2_bank_resolve
flatten
memory -nomap
memory_map
opt_clean
dffunmap
select -set override w:u_update.p1_override %ci1 t:$dff %i
select -assert-count 1 @override
delete @override
connect -set u_update.p1_override 1'0
select -set state_q t:$dff %co1:+[Q] w:* %i
select -set state_d t:$dff %ci1:+[D] w:* %i
expose @state_d
expose -input @state_q
delete t:$dff
opt_clean
rename fl2_bank_resolve gold_m
design -stash gold

read_slang gate/rtl/fl2_pkg.sv gate/rtl/bank/fl2_bank_pkg.sv gate/rtl/bank/fl2_dir.sv gate/rtl/bank/fl2_plru.sv gate/rtl/bank/fl2_bank_match.sv gate/rtl/bank/fl2_bank_decide.sv gate/rtl/bank/fl2_bank_update.sv gate/rtl/bank/fl2_bank_resolve.sv --top fl2_bank_resolve
prep -top fl2_bank_resolve
flatten
memory -nomap
memory_map
opt_clean
dffunmap
select -set override w:u_update.p1_override %ci1 t:$dff %i
select -assert-count 1 @override
delete @override
connect -set u_update.p1_override 1'1
select -set state_q t:$dff %co1:+[Q] w:* %i
select -set state_d t:$dff %ci1:+[D] w:* %i
expose @state_d
expose -input @state_q
delete t:$dff
opt_clean
rename fl2_bank_resolve gate_m
design -stash gate

# Every output and next state, data_row with data_en high
design -copy-from gold -as gold_m gold_m
design -copy-from gate -as gate_m gate_m
miter -equiv -flatten -make_outputs -ignore_gold_x gold_m gate_m miter
hierarchy -top miter
select -assert-none t:$dff
sat -verify -prove trigger 0 -set in_p1_valid 0 -set gold_data_en 1 miter

# Everything but data_row with data_en low
delete miter
design -copy-from gold -as gold_m gold_m
design -copy-from gate -as gate_m gate_m
delete -port gold_m/data_row gate_m/data_row
miter -equiv -flatten -make_outputs -ignore_gold_x gold_m gate_m miter
hierarchy -top miter
sat -verify -prove trigger 0 -set in_p1_valid 0 -set gold_data_en 0 miter
