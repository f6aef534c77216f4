rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1r1w.sv
rtl/idx/cur_idx_bwd.sv
dv/unit/idx_bwd/tb_idx_bwd.sv
