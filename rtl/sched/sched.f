rtl/sched/nmt_sched_pkg.sv
rtl/if/nmt_evt_if.sv
rtl/if/nmt_ctl_if.sv
rtl/sched/nmt_sched_regs.sv
rtl/sched/nmt_evt_bits.sv
rtl/sched/nmt_evt_classify.sv
rtl/sched/nmt_evt.sv
rtl/sched/nmt_sched_release_time.sv
rtl/sched/nmt_sched_refill.sv
rtl/sched/nmt_sched_requests.sv
rtl/sched/nmt_sched_steps.sv
rtl/sched/nmt_sched_cmd_flush.sv
rtl/sched/nmt_sched_events.sv
rtl/sched/nmt_sched_cmd.sv
rtl/sched/nmt_sched_pending.sv
rtl/sched/nmt_sched.sv
