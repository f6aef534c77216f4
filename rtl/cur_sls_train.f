rtl/cur_pkg.sv
rtl/update/cur_update_pkg.sv
rtl/idx/cur_idx_pkg.sv
rtl/common/cur_fifo.sv
rtl/common/cur_ram_1p.sv
rtl/common/cur_ram_1r1w.sv
rtl/common/cur_rr_arb.sv
rtl/common/cur_rst_sync.sv
rtl/common/cur_stream_merge.sv
rtl/arith/cur_fp_add.sv
rtl/arith/cur_fp_max.sv
rtl/arith/cur_fp_mul.sv
rtl/arith/cur_fp_div.sv
rtl/arith/cur_fp_sqrt.sv
rtl/arith/cur_fp_lanes.sv
rtl/regs/cur_regs_file.sv
rtl/regs/cur_regs.sv
rtl/idx/cur_idx_port.sv
rtl/idx/cur_idx_write.sv
rtl/idx/cur_idx_offs.sv
rtl/idx/cur_idx_burst.sv
rtl/idx/cur_idx_freelist.sv
rtl/idx/cur_idx_chunks.sv
rtl/idx/cur_idx_sched.sv
rtl/idx/cur_idx_bwd.sv
rtl/idx/cur_idx.sv
rtl/split/cur_split_grant.sv
rtl/split/cur_split.sv
rtl/gather/cur_gather.sv
rtl/rob/cur_rob_bank.sv
rtl/rob/cur_rob.sv
rtl/rob/cur_row_arb.sv
rtl/reduce/cur_unpack.sv
rtl/reduce/cur_reduce.sv
rtl/merge/cur_merge_store.sv
rtl/merge/cur_merge_proc.sv
rtl/merge/cur_merge.sv
rtl/post/cur_post.sv
rtl/out/cur_out_axi_row.sv
rtl/out/cur_out_axi_write.sv
rtl/out/cur_out_axi.sv
rtl/update/cur_update_align.sv
rtl/update/cur_update_delay.sv
rtl/update/cur_update_queue.sv
rtl/update/cur_update_hazard.sv
rtl/update/cur_update_grad.sv
rtl/update/cur_update_lanes.sv
rtl/update/cur_update_row_ctl.sv
rtl/update/cur_update_row.sv
rtl/update/cur_update_sum.sv
rtl/update/cur_update_rate.sv
rtl/update/cur_update_ctl_front.sv
rtl/update/cur_update_ctl_read.sv
rtl/update/cur_update_ctl_write.sv
rtl/update/cur_update_ctl_adagrad.sv
rtl/update/cur_update_ctl_job.sv
rtl/update/cur_update.sv
rtl/cache/cur_cache_state.sv
rtl/cache/cur_cache_pin.sv
rtl/cache/cur_cache_lookup.sv
rtl/cache/cur_cache_snoop.sv
rtl/cache/cur_cache_data.sv
rtl/cache/cur_cache.sv
rtl/cur_sls_core.sv
rtl/cur_sls_train.sv
