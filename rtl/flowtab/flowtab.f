rtl/nmt_pkg.sv
-f rtl/common/common.f
rtl/flowtab/nmt_flowtab_pkg.sv
rtl/if/nmt_flowtab_evt_if.sv
rtl/if/nmt_flowtab_sched_if.sv
rtl/if/nmt_flowtab_rel_if.sv
rtl/if/nmt_flowtab_cmd_if.sv
rtl/flowtab/nmt_flowtab_mem.sv
rtl/flowtab/nmt_flowtab_links.sv
rtl/flowtab/nmt_flowtab.sv
