rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/rob/cur_rob_bank.sv
rtl/rob/cur_rob.sv
dv/unit/rob_upd/tb_rob_upd.sv
