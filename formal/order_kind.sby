[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DUTM_D=4 -DUTM_LEVELS=2 -DUTM_PORTS=2 -DUTM_OWNERS=4 -DUTM_CACHE_BLOCKS=4 -G SHARED_ENTRIES=2 -G EXPIRE_ENTRIES=2 utm_pkg.sv utm_order_pkg.sv utm_order_deps.sv utm_order_issue.sv utm_order_entries.sv utm_order_cpl.sv utm_order_merge.sv utm_order.sv utm_order_props.sv --top utm_order
prep -top utm_order
select -set kept n:u_props.a_block_state n:u_props.a_block_order n:u_props.a_retry_alone n:u_props.a_gate_held n:u_props.a_retire_once n:u_props.a_marker_once n:u_props.a_owed n:u_props.a_cpl_once n:u_props.a_not_lost n:u_props.a_pend_kind n:u_props.a_merge_tail n:u_props.a_free_list n:u_props.a_flight n:u_props.a_issue_buffer n:u_props.a_wait_queue n:u_props.a_sweep_open n:u_props.a_merge_stage n:u_props.a_sweep_max n:u_props.a_sweep_done_once n:u_props.a_open_once n:u_props.a_age_order n:u_props.a_pick_any n:u_props.a_sweep_shared n:u_props.a_fence_held n:u_props.a_fence_only_held n:u_props.a_harvest_behind_clear n:u_props.a_expire_held n:u_props.a_cpl_mask n:u_props.a_cpl_reach n:u_props.a_cpl_progress
chformal -assert -remove t:$assert t:$check %u @kept %d

[files]
../rtl/utm_pkg.sv
../rtl/utm_order_pkg.sv
../rtl/utm_order_deps.sv
../rtl/utm_order_issue.sv
../rtl/utm_order_entries.sv
../rtl/utm_order_cpl.sv
../rtl/utm_order_merge.sv
../rtl/utm_order.sv
utm_order_props.sv
