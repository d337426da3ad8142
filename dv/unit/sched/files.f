rtl/jmd_pkg.sv
rtl/jmd_sched_share.sv
rtl/jmd_sched_apri.sv
rtl/jmd_sched.sv
