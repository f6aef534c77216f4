[tasks]
order
bags
good
token
credit
cover

[options]
order: mode bmc
order: depth 17
bags: mode bmc
bags: depth 15
good: mode bmc
good: depth 12
token: mode bmc
token: depth 14
credit: mode bmc
credit: depth 16
cover: mode cover
# Replay cover traces in simulation, which checks them against the assumptions
cover: vcd_sim on
cover: depth 18

[engines]
# Use CaDiCaL (-c) where it ends sooner than abc's own solver, which token keeps
order: abc bmc3 -c
credit: abc bmc3 -c
bags: abc bmc3 -c
good: abc bmc3 -c
token: abc bmc3
# Map the memories for btormc, because its traces of memory words could not be read back
cover: btor --nomem btormc

[script]
read_slang -D FORMAL --top cur_merge_order_formal cur_pkg.sv cur_fifo.sv cur_ram_1p.sv cur_ram_1r1w.sv cur_rr_arb.sv cur_fp_add.sv cur_fp_max.sv cur_fp_lanes.sv cur_merge_store.sv cur_merge_proc.sv cur_merge.sv merge_order_props.sv
hierarchy -top cur_merge_order_formal
proc
cutpoint w:u_merge.u_proc.u_lanes.y_o w:u_merge.u_proc.bank_rdata_i
prep -top cur_merge_order_formal
order: chformal -assert -remove t:$check c:u_props.a_out_job %d c:u_props.a_bag_order %d c:u_props.a_line_order %d c:u_props.a_line_last %d c:u_props.a_room %d c:u_props.a_drain_wait %d
bags: chformal -assert -remove t:$check c:u_props.a_bag_whole %d c:u_props.a_token_bags %d
good: chformal -assert -remove t:$check c:u_props.a_bag_good %d
token: chformal -assert -remove t:$check c:u_props.a_token_status %d c:u_props.a_token_error %d
credit: chformal -assert -remove t:$check c:u_props.a_token_blocks %d c:u_props.a_token_window %d c:u_props.a_blocks_bound %d c:u_props.a_window_bound %d
cover: chformal -assert -remove
cover: chformal -cover -remove c:c_combine_two_levels c:c_window_wrap

[files]
../rtl/cur_pkg.sv
../rtl/common/cur_fifo.sv
../rtl/common/cur_ram_1p.sv
../rtl/common/cur_ram_1r1w.sv
../rtl/common/cur_rr_arb.sv
../rtl/arith/cur_fp_add.sv
../rtl/arith/cur_fp_max.sv
../rtl/arith/cur_fp_lanes.sv
../rtl/merge/cur_merge_store.sv
../rtl/merge/cur_merge_proc.sv
../rtl/merge/cur_merge.sv
merge_order_props.sv
