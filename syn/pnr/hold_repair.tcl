# ============================================================================
# hold_repair.tcl
# Hold buffer limit of the flow's timing repair
# ============================================================================
# Sourced before the clock-tree and global-route steps. The flow gives no
# variable for the resizer's -max_buffer_percent, so its repair helper is
# wrapped to pass CVH_HOLD_BUFFER_PERCENT when config.mk sets one.

if { [info exists ::env(CVH_HOLD_BUFFER_PERCENT)]
     && $::env(CVH_HOLD_BUFFER_PERCENT) ne ""
     && [info commands flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper {*}$args \
      -max_buffer_percent $::env(CVH_HOLD_BUFFER_PERCENT)
  }
}
