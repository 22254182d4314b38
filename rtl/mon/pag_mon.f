rtl/mon/pag_mon_pkg.sv
rtl/mon/pag_mon_counters.sv
rtl/mon/pag_mon_log.sv
rtl/mon/pag_mon_wdog.sv
rtl/mon/pag_mon.sv
