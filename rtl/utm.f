// Synthesizable design in dependency order
utm_pkg.sv

// wrappers
utm_ram_pkg.sv
utm_ram_1rw_macro.sv
utm_ram_1r1w_macro.sv
utm_ram_1rw_tiles.sv
utm_ram_1r1w_tiles.sv
utm_ram_1rw.sv
utm_ram_1r1w.sv
utm_reset_sync.sv
utm_first_set.sv

// units
utm_ingress_pkg.sv
utm_ingress_fifo.sv
utm_ingress_wrr.sv
utm_ingress_rob.sv
utm_ingress.sv
utm_order_pkg.sv
utm_order_deps.sv
utm_order_issue.sv
utm_order_entries.sv
utm_order_cpl.sv
utm_order_merge.sv
utm_order.sv
utm_alloc_count.sv
utm_alloc_stash.sv
utm_alloc.sv
utm_lcache_pkg.sv
utm_lcache_tags.sv
utm_lcache_mshr.sv
utm_lcache_wb.sv
utm_lcache_exec.sv
utm_lcache_reduce.sv
utm_lcache_update.sv
utm_lcache_events.sv
utm_lcache_fence.sv
utm_lcache_retry.sv
utm_lcache.sv
utm_level_tree.sv
utm_level.sv
utm_root.sv
utm_root_descent.sv
utm_root_walk.sv
utm_root_enum.sv
utm_axim_slice.sv
utm_axim.sv
utm_evq_buffer.sv
utm_evq_moderate.sv
utm_evq_drain.sv
utm_evq_prod.sv
utm_evq_write.sv
utm_evq_cons.sv
utm_evq.sv
utm_csr_pkg.sv
utm_csr_owner.sv
utm_csr_errors.sv
utm_csr_counters.sv
utm_csr.sv
utm_sweep.sv

utm_top.sv
