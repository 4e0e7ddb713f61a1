rtl/ctl/nmt_ctl_recip.sv
rtl/ctl/nmt_ctl_rate_check.sv
rtl/ctl/nmt_ctl_age_limits.sv
rtl/ctl/nmt_ctl_alarm.sv
rtl/ctl/nmt_ctl.sv
