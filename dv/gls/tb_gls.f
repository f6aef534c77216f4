rtl/cur_pkg.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_128x64.sv
dv/tb/tb_mem_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axi_wr.sv
dv/tb/tb_job_reads.sv
dv/tb/tb_top.sv
dv/tb/tb_write_log.sv
dv/tb/tb_update_flight.sv
dv/gls/tb_x_check.sv
