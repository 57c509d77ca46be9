[options]
mode prove
depth 2
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -DUTM_FORMAL_FENCES -DUTM_FORMAL_PROGRESS -DUTM_D=4 -DUTM_LEVELS=2 -DUTM_PORTS=2 -DUTM_OWNERS=4 -DUTM_CACHE_BLOCKS=4 utm_pkg.sv utm_ram_pkg.sv utm_ram_1r1w_macro.sv utm_ram_1r1w_tiles.sv utm_ram_1r1w.sv utm_first_set.sv utm_alloc_count.sv utm_alloc_stash.sv utm_alloc.sv utm_alloc_props.sv --top utm_alloc
prep -top utm_alloc
memory_map
opt -fast
chformal -assert2assume n:u_props.a_change_room n:u_props.a_tree_init n:u_props.a_tree_row n:u_props.a_tree_queue n:u_props.a_tree_root n:u_props.a_stage_slots n:u_props.a_stash_room n:u_props.a_descent n:u_props.a_enable_seen
select -set kept n:u_props.a_change_room n:u_props.a_tree_init n:u_props.a_tree_row n:u_props.a_tree_queue n:u_props.a_tree_root n:u_props.a_stage_slots n:u_props.a_stash_room n:u_props.a_descent n:u_props.a_enable_seen n:u_props.a_change_single n:u_props.a_idle_tree n:u_props.a_probe_row n:u_props.a_line_target n:u_props.a_idle_descent n:u_props.a_progress
chformal -assert -remove t:$assert t:$check %u @kept %d

[files]
../rtl/utm_pkg.sv
../rtl/utm_ram_pkg.sv
../rtl/utm_ram_1r1w_macro.sv
../rtl/utm_ram_1r1w_tiles.sv
../rtl/utm_ram_1r1w.sv
../rtl/utm_first_set.sv
../rtl/utm_alloc_count.sv
../rtl/utm_alloc_stash.sv
../rtl/utm_alloc.sv
utm_alloc_props.sv
