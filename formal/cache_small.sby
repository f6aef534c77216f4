[tasks]
victim
fill
snoop
cover

[options]
victim: mode bmc
victim: depth 15
fill: mode bmc
fill: depth 16
snoop: mode bmc
snoop: depth 16
cover: mode cover
cover: depth 16
vcd off

[engines]
~cover: abc bmc3
# Map the memories for btormc, because its traces of memory words could not be read back
cover: btor --nomem btormc

[script]
read_slang -D FORMAL -G Lines=8 -G Ids=8 -G MaxLines=2 -G StablePins=1 -G AddrBits=13 --top cur_cache_victim_formal cur_pkg.sv cur_fifo.sv cur_ram_1p.sv cur_ram_1r1w.sv cur_cache_pin.sv cur_cache_lookup.sv cur_cache_state.sv cur_cache_snoop.sv cur_cache_data.sv cur_cache.sv cache_victim_props.sv
hierarchy -top cur_cache_victim_formal
proc
cutpoint w:u_cache.g_cache.u_data.ram_rdata
prep -top cur_cache_victim_formal
# Map the memories ahead of the model's own optimization, which then prunes them
~cover: memory_map -formal
victim: chformal -assert -remove t:$check c:u_victim_props.a_victim_free %d c:u_victim_props.a_valid_by_fill %d c:u_victim_props.a_pin_limit %d
fill: chformal -assert -remove t:$check c:u_fill_props.a_fill_aligned %d c:u_fill_props.a_stale_not_valid %d
snoop: chformal -assert -remove t:$check c:u_snoop_props.a_no_hit_after_snoop %d c:u_snoop_props.a_cycle_room %d
cover: chformal -assert -remove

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
