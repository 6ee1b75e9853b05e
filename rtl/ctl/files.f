rtl/ctl/wme_ctl_pkg.sv
rtl/ctl/wme_ctl_counter.sv
rtl/ctl/wme_ctl_regs.sv
rtl/ctl/wme_ctl_validate.sv
rtl/ctl/wme_ctl_completion.sv
rtl/ctl/wme_ctl_history.sv
rtl/ctl/wme_ctl_fetch.sv
rtl/ctl/wme_ctl_search.sv
rtl/ctl/wme_ctl.sv
