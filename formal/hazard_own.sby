[tasks]
own
order
cover

[options]
own: mode bmc
own: depth 18
order: mode bmc
order: depth 16
cover: mode cover
cover: depth 12

[engines]
order: abc bmc3 -c
~order: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top cur_hazard_own_formal cur_pkg.sv cur_fifo.sv cur_ram_1r1w.sv cur_update_hazard.sv hazard_own_props.sv
hierarchy -top cur_hazard_own_formal
prep -top cur_hazard_own_formal
order: chformal -assert -remove t:$check c:u_props.a_oldest %d
own: chformal -assert -remove t:$check c:u_props.a_one_owner %d c:u_props.a_conserved %d c:u_props.a_free_empty %d c:u_props.a_parked_busy %d c:u_props.a_owner_busy %d
cover: chformal -assert -remove

[files]
../rtl/cur_pkg.sv
../rtl/common/cur_fifo.sv
../rtl/common/cur_ram_1r1w.sv
../rtl/update/cur_update_hazard.sv
hazard_own_props.sv
