rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_max.sv
rtl/arith/cur_fp_lanes.sv
rtl/merge/cur_merge_store.sv
rtl/merge/cur_merge_proc.sv
rtl/merge/cur_merge.sv
dv/unit/merge/tb_merge.sv
