[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang --unroll-limit=100000 -DUTM_FORMAL_EARLY_CLEAR -DUTM_FORMAL_RESIDENT -DUTM_D=4 -DUTM_LEVELS=2 -DUTM_PORTS=2 -DUTM_OWNERS=4 -DUTM_CACHE_BLOCKS=4 utm_pkg.sv utm_ram_pkg.sv utm_ram_1r1w_macro.sv utm_ram_1r1w_tiles.sv utm_ram_1r1w.sv utm_first_set.sv utm_alloc_count.sv utm_alloc_stash.sv utm_alloc.sv utm_alloc_props.sv --top utm_alloc
prep -top utm_alloc
select -set kept n:u_props.a_stash_not_armed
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
