rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1r1w.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_max.sv
rtl/arith/cur_fp_lanes.sv
rtl/arith/cur_fp_mul.sv
rtl/reduce/cur_reduce.sv
dv/unit/reduce/tb_fp_model_pkg.sv
dv/unit/reduce/tb_fp_vectors.sv
dv/unit/reduce/tb_reduce.sv
