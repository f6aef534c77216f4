rtl/cur_pkg.sv
rtl/update/cur_update_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_rr_arb.sv
rtl/common/cur_ram_1r1w.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_mul.sv
rtl/arith/cur_fp_div.sv
rtl/arith/cur_fp_sqrt.sv
rtl/update/cur_update_delay.sv
rtl/update/cur_update_rate.sv
rtl/update/cur_update_sum.sv
dv/unit/update_arith/tb_div_sqrt.sv
dv/unit/update_arith/tb_rate.sv
dv/unit/update_arith/tb_sum.sv
dv/unit/update_arith/tb_watchdog.sv
