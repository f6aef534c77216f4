[tasks]
deep
cover

[options]
deep: mode bmc
deep: depth 20
cover: mode cover
# Replay cover traces in simulation, which checks them against the assumptions
cover: vcd_sim on
cover: depth 20

[engines]
deep: abc bmc3 -c
# Map the memories for btormc, because its traces of memory words could not be read back
cover: btor --nomem btormc

[script]
read_slang -D FORMAL -D CUR_FORMAL_WINW=2 -G FormalWindow=4 -G Wrap=1 -G FormalDim=8 -G Narrow=1 -G Drainers=1 --top cur_merge_order_formal cur_pkg.sv cur_fifo.sv cur_ram_1p.sv cur_ram_1r1w.sv cur_rr_arb.sv cur_fp_add.sv cur_fp_max.sv cur_fp_lanes.sv cur_merge_store.sv cur_merge_proc.sv cur_merge.sv merge_order_props.sv
hierarchy -top cur_merge_order_formal
proc
cutpoint w:u_merge.u_proc.u_lanes.y_o w:u_merge.u_proc.bank_rdata_i
prep -top cur_merge_order_formal
deep: chformal -assert -remove t:$check c:u_props.a_out_job %d c:u_props.a_bag_order %d c:u_props.a_line_order %d c:u_props.a_line_last %d c:u_props.a_bag_whole %d c:u_props.a_token_bags %d
cover: chformal -assert -remove
cover: chformal -cover -remove c:u_props.*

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
