rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/idx/cur_idx_freelist.sv
rtl/out/cur_out_axi_row.sv
rtl/out/cur_out_axi_write.sv
rtl/out/cur_out_axi.sv
dv/unit/out_axi/tb_out_axi.sv
