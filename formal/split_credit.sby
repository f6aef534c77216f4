[tasks]
credit
order
grant
slots
cover

[options]
credit: mode bmc
credit: depth 9
order: mode bmc
order: depth 11
grant: mode bmc
grant: depth 15
slots: mode bmc
slots: depth 16
cover: mode cover
# Replay cover traces in simulation, which checks them against the assumptions
cover: vcd_sim on
cover: depth 16

[engines]
grant: abc bmc3 -c
credit: abc bmc3
order: abc bmc3
slots: abc bmc3
# Map the memories for btormc, because its traces of memory words could not be read back
cover: btor --nomem btormc

[script]
read_slang -D FORMAL --top cur_split_credit_formal cur_pkg.sv cur_fifo.sv cur_ram_1r1w.sv cur_split_grant.sv cur_split.sv split_credit_props.sv
prep -top cur_split_credit_formal
credit: chformal -assert -remove t:$check c:u_props.a_window_cap %d c:u_props.a_blocks_cap %d c:u_props.a_win_index %d
order: chformal -assert -remove t:$check c:u_props.a_end_owed %d c:u_props.a_entry_open %d c:u_props.a_adm_order %d
grant: chformal -assert -remove t:$check c:u_props.a_grant_once %d c:u_props.a_skip_once %d
slots: chformal -assert -remove t:$check c:u_props.a_slot_owner %d c:u_props.a_slot_place %d
cover: chformal -assert -remove

[files]
../rtl/cur_pkg.sv
../rtl/common/cur_fifo.sv
../rtl/common/cur_ram_1r1w.sv
../rtl/split/cur_split_grant.sv
../rtl/split/cur_split.sv
split_credit_props.sv
