rtl/cur_pkg.sv
rtl/common/cur_rr_arb.sv
rtl/regs/cur_regs_file.sv
rtl/regs/cur_regs.sv
dv/unit/regs_train/tb_regs_train.sv
