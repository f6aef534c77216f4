[tasks]
victim
fill
snoop
log
cover
log_cover

[options]
victim: mode bmc
victim: depth 15
fill: mode bmc
fill: depth 16
snoop: mode bmc
snoop: depth 16
log: mode bmc
log: depth 11
cover: mode cover
cover: depth 16
log_cover: mode cover
log_cover: depth 16
vcd off

[engines]
victim: abc bmc3
fill: abc bmc3
snoop: abc bmc3 -c
log: abc bmc3
# Map the memories for btormc, because its traces of memory words could not be read back
cover: btor --nomem btormc
log_cover: btor --nomem btormc

[script]
read_slang -D FORMAL -G Lines=8 -G Ids=8 -G MaxLines=2 -G StablePins=1 -G AddrBits=13 --top cur_cache_victim_formal cur_pkg.sv cur_fifo.sv cur_ram_1p.sv cur_ram_1r1w.sv cur_cache_pin.sv cur_cache_lookup.sv cur_cache_state.sv cur_cache_snoop.sv cur_cache_data.sv cur_cache.sv cache_victim_props.sv
hierarchy -top cur_cache_victim_formal
proc
cutpoint w:u_cache.g_cache.u_data.ram_rdata
prep -top cur_cache_victim_formal
# Map the memories ahead of the model's own optimization, which then prunes them
victim: memory_map -formal
fill: memory_map -formal
snoop: memory_map -formal
log: memory_map -formal
victim: chformal -assert -remove t:$check c:u_victim_props.a_victim_free %d c:u_victim_props.a_valid_by_fill %d c:u_victim_props.a_pin_limit %d
fill: chformal -assert -remove t:$check c:u_fill_props.a_fill_aligned %d c:u_fill_props.a_stale_not_valid %d
snoop: chformal -assert -remove t:$check c:u_snoop_props.a_no_hit_after_snoop %d c:u_snoop_props.a_cycle_room %d
log: chformal -assert -remove t:$check c:u_fill_props.a_log_agree %d c:u_fill_props.a_log_depth %d c:u_fill_props.a_log_room %d
cover: chformal -assert -remove
cover: chformal -cover -remove c:u_fill_props.c_log_stale
# Reach the log's cover in a task of its own, because the log and the sweep made the other
# covers several times slower
log_cover: chformal -assert -remove
log_cover: chformal -cover -remove t:$check c:u_fill_props.c_log_stale %d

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
