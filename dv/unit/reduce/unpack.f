rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_mul.sv
rtl/reduce/cur_unpack.sv
dv/unit/reduce/tb_fp_model_pkg.sv
dv/unit/reduce/tb_unpack.sv
