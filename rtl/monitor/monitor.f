rtl/monitor/sdm_monitor_pkg.sv
rtl/monitor/sdm_monitor_log_pkg.sv
rtl/monitor/sdm_monitor_log.sv
rtl/monitor/sdm_monitor_average.sv
rtl/monitor/sdm_monitor_occupancy.sv
rtl/monitor/sdm_monitor_lock.sv
rtl/monitor/sdm_monitor_hit.sv
rtl/monitor/sdm_monitor_drift.sv
rtl/monitor/sdm_monitor_slip.sv
rtl/monitor/sdm_monitor.sv
