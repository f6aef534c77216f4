rtl/cur_pkg.sv
rtl/update/cur_update_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1r1w.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_mul.sv
rtl/arith/cur_fp_div.sv
rtl/update/cur_update_align.sv
rtl/update/cur_update_queue.sv
rtl/update/cur_update_grad.sv
rtl/update/cur_update_lanes.sv
rtl/update/cur_update_row_ctl.sv
rtl/update/cur_update_row.sv
dv/unit/update_data/tb_update_data.sv
