rtl/cur_pkg.sv
rtl/update/cur_update_pkg.sv
rtl/common/cur_fifo.sv
rtl/update/cur_update_ctl_write.sv
dv/unit/update_write/tb_update_write.sv
