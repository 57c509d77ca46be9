[options]
mode prove
timeout 300

[engines]
abc --keep-going pdr

[script]
read_slang -DUTM_D=4 -DUTM_LEVELS=2 -DUTM_PORTS=2 -DUTM_OWNERS=4 -DUTM_CACHE_BLOCKS=4 -G SHARED_ENTRIES=2 -G EXPIRE_ENTRIES=2 utm_pkg.sv utm_order_pkg.sv utm_order_deps.sv utm_order_issue.sv utm_order_entries.sv utm_order_cpl.sv utm_order_merge.sv utm_order.sv utm_order_props.sv --top utm_order
prep -top utm_order
select -set proved n:u_props.a_expire_ready n:u_props.a_expire_held n:u_props.a_fence_held n:u_props.a_fence_only_held n:u_props.a_harvest_behind_clear n:u_props.a_one_issue n:u_props.a_op_stable n:u_props.a_sweep_shared n:u_props.a_take_valid
chformal -assert -remove t:$assert t:$check %u @proved %d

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
