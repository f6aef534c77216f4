rtl/cur_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/cache/cur_cache_state.sv
rtl/cache/cur_cache_pin.sv
rtl/cache/cur_cache_lookup.sv
rtl/cache/cur_cache_snoop.sv
rtl/cache/cur_cache_data.sv
rtl/cache/cur_cache.sv
dv/unit/cache/tb_cache.sv
