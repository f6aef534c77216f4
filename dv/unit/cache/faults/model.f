rtl/cur_pkg.sv
dv/unit/cache/faults/cur_cache.sv
dv/unit/cache/tb_cache.sv
