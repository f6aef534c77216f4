rtl/cur_pkg.sv
rtl/update/cur_update_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_mul.sv
rtl/arith/cur_fp_div.sv
rtl/arith/cur_fp_sqrt.sv
rtl/update/cur_update_delay.sv
rtl/update/cur_update_queue.sv
rtl/update/cur_update_align.sv
rtl/update/cur_update_grad.sv
rtl/update/cur_update_lanes.sv
rtl/update/cur_update_row_ctl.sv
rtl/update/cur_update_row.sv
rtl/update/cur_update_sum.sv
rtl/update/cur_update_rate.sv
rtl/update/cur_update_hazard.sv
rtl/update/cur_update_ctl_front.sv
rtl/update/cur_update_ctl_read.sv
rtl/update/cur_update_ctl_write.sv
rtl/update/cur_update_ctl_adagrad.sv
rtl/update/cur_update_ctl_job.sv
rtl/update/cur_update.sv
dv/unit/update/tb_update.sv
