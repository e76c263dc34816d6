rtl/dsd_pkg.sv
rtl/dsd_job_decode.sv
rtl/dsd_job_fetch.sv
rtl/dsd_job_proc.sv
rtl/dsd_regs.sv
+incdir+dv/sva
dv/sva/dsd_cover_pkg.sv
dv/sva/dsd_job_proc_checker.sv
dv/sva/dsd_regs_checker.sv
dv/unit/job_proc/job_proc_tb_pkg.sv
dv/unit/job_proc/job_axi_mem.sv
dv/unit/job_proc/tb_job_proc.sv
