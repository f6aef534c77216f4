[tasks]
victim
fill
cover

[options]
victim: mode bmc
victim: depth 14
fill: mode bmc
fill: depth 14
cover: mode cover
cover: depth 13
vcd off

[engines]
fill: abc bmc3
victim: smtbmc bitwuzla
# Keep smtbmc for the cover task, because btormc returns cover traces here that break the
# assumptions when they are replayed
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top cur_cache_victim_formal cur_pkg.sv cur_fifo.sv cur_ram_1p.sv cur_ram_1r1w.sv cur_cache_pin.sv cur_cache_lookup.sv cur_cache_state.sv cur_cache_snoop.sv cur_cache_data.sv cur_cache.sv cache_victim_props.sv
hierarchy -top cur_cache_victim_formal
proc
cutpoint w:u_cache.g_cache.u_data.ram_rdata
prep -top cur_cache_victim_formal
# Map the memories ahead of the model's own optimization, which then prunes them
fill: memory_map -formal
victim: chformal -assert -remove t:$check c:u_victim_props.a_victim_free %d c:u_victim_props.a_valid_by_fill %d c:u_victim_props.a_pin_limit %d
fill: chformal -assert -remove t:$check c:u_fill_props.a_fill_aligned %d c:u_fill_props.a_stale_not_valid %d
cover: chformal -assert -remove
cover: chformal -cover -remove c:c_replace_valid c:c_no_candidate c:c_busy_or_pinned c:c_snoop_pending c:u_fill_props.c_stale_fill c:u_fill_props.c_log_stale c:u_snoop_props.c_late_lookup

[files]
../rtl/cur_pkg.sv
../rtl/common/cur_fifo.sv
../rtl/common/cur_ram_1p.sv
../rtl/common/cur_ram_1r1w.sv
../rtl/cache/cur_cache_pin.sv
../rtl/cache/cur_cache_lookup.sv
../rtl/cache/cur_cache_state.sv
../rtl/cache/cur_cache_snoop.sv
../rtl/cache/cur_cache_data.sv
../rtl/cache/cur_cache.sv
cache_victim_props.sv
