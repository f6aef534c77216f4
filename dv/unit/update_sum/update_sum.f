-f dv/unit/update_arith/update_arith.f
dv/unit/update_sum/tb_sum_bound.sv
