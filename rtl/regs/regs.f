rtl/regs/dmsc_sum_tree.v
rtl/regs/dmsc_event_counter.v
rtl/regs/dmsc_error_log.v
rtl/regs/dmsc_regs.v
