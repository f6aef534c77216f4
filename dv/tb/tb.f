formal/merge_order_props.sv
formal/split_credit_props.sv
formal/cache_victim_props.sv
dv/tb/tb_mem_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axi_wr.sv
dv/tb/tb_job_reads.sv
dv/tb/tb_top.sv
dv/tb/tb_binds.sv
dv/tb/tb_write_log.sv
dv/tb/tb_stop_watch.sv
dv/tb/tb_update_flight.sv
dv/tb/tb_release_probe.sv
dv/tb/tb_update_fill.sv
dv/tb/tb_occupancy.sv
