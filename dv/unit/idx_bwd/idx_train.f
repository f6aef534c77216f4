rtl/cur_pkg.sv
rtl/idx/cur_idx_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/idx/cur_idx_port.sv
rtl/idx/cur_idx_write.sv
rtl/idx/cur_idx_offs.sv
rtl/idx/cur_idx_burst.sv
rtl/idx/cur_idx_freelist.sv
rtl/idx/cur_idx_chunks.sv
rtl/idx/cur_idx_sched.sv
rtl/idx/cur_idx_bwd.sv
rtl/idx/cur_idx.sv
dv/unit/idx_bwd/tb_idx_train.sv
