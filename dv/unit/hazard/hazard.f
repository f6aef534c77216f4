rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1r1w.sv
rtl/update/cur_update_hazard.sv
formal/hazard_own_props.sv
dv/unit/hazard/tb_hazard.sv
