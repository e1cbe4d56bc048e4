rtl/crn_pkg.sv
rtl/rx/crn_disp_pkg.sv
rtl/rx/crn_watchdog.sv
rtl/rx/crn_mem_src.sv
rtl/rx/crn_load_bus.sv
rtl/rx/crn_disp_admit.sv
rtl/rx/crn_disp_bufs.sv
rtl/rx/crn_disp_copy.sv
rtl/rx/crn_disp_cores.sv
rtl/rx/crn_disp_records.sv
rtl/rx/crn_dispatch.sv
