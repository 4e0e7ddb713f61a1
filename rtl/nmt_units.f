+incdir+rtl/olist
-f rtl/common/common.f
rtl/if/nmt_olist_if.sv
rtl/if/nmt_pool_if.sv
rtl/if/nmt_axil_if.sv
rtl/if/nmt_csr_if.sv
rtl/csr/nmt_csr_timebase.sv
rtl/csr/nmt_csr_counters.sv
rtl/csr/nmt_csr_cmdq.sv
rtl/csr/nmt_csr_sigma_check.sv
rtl/csr/nmt_csr_axil.sv
rtl/csr/nmt_csr.sv
-f rtl/ctl/ctl.f
rtl/if/nmt_root_if.sv
rtl/root/nmt_root_regs.sv
rtl/root/nmt_root_bucket.sv
rtl/root/nmt_root_charges.sv
rtl/root/nmt_root_inflight.sv
rtl/root/nmt_root.sv
rtl/flowtab/nmt_flowtab_pkg.sv
rtl/if/nmt_flowtab_evt_if.sv
rtl/if/nmt_flowtab_sched_if.sv
rtl/if/nmt_flowtab_rel_if.sv
rtl/if/nmt_flowtab_cmd_if.sv
rtl/flowtab/nmt_flowtab_mem.sv
rtl/flowtab/nmt_flowtab_links.sv
rtl/flowtab/nmt_flowtab.sv
rtl/vtime/nmt_vtime_pkg.sv
rtl/if/nmt_vtime_if.sv
rtl/vtime/nmt_vtime_mul.sv
rtl/vtime/nmt_ram_lvt.sv
rtl/vtime/nmt_vtime.sv
rtl/shaper/nmt_shaper_pkg.sv
rtl/if/nmt_shaper_if.sv
rtl/shaper/nmt_shaper.sv
rtl/olist/nmt_pool.sv
rtl/olist/nmt_olist_desc_store.sv
rtl/olist/nmt_olist_arbiter.sv
rtl/olist/nmt_olist_summary.sv
rtl/olist/nmt_olist_lane_compare.sv
rtl/olist/nmt_olist_lanes.sv
rtl/olist/nmt_olist_lane_edit.sv
rtl/olist/nmt_olist_pick.sv
rtl/olist/nmt_olist_write.sv
rtl/olist/nmt_olist.sv
rtl/release/nmt_release_pkg.sv
rtl/if/nmt_release_if.sv
rtl/release/nmt_release_min.sv
rtl/release/nmt_release_select.sv
rtl/release/nmt_release_buffer.sv
rtl/release/nmt_release_front.sv
rtl/release/nmt_release_timing.sv
rtl/release/nmt_release_core.sv
rtl/release/nmt_release.sv
-f rtl/sched/sched.f
rtl/chk/nmt_axil_chk.sv
rtl/chk/nmt_csr_chk.sv
rtl/chk/nmt_root_chk.sv
rtl/chk/nmt_flowtab_chk.sv
rtl/chk/nmt_fixed_latency_chk.sv
rtl/chk/nmt_vtime_chk.sv
rtl/chk/nmt_shaper_chk.sv
rtl/chk/nmt_pool_chk.sv
rtl/chk/nmt_olist_chk.sv
rtl/chk/nmt_release_chk.sv
rtl/chk/nmt_release_front_chk.sv
rtl/chk/nmt_sched_chk.sv
rtl/chk/nmt_sched_pending_chk.sv
rtl/chk/nmt_sched_release_chk.sv
rtl/chk/nmt_evt_chk.sv
rtl/chk/nmt_ctl_chk.sv
