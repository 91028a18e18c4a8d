rtl/fme_pkg.sv
-f rtl/fme_common.f
rtl/job/fme_job_pkg.sv
rtl/job/fme_job_context.sv
rtl/job/fme_job_fetch.sv
rtl/job/fme_job_dispatch.sv
rtl/job/fme_job_slots.sv
rtl/job/fme_job.sv
rtl/job/fme_regfile.sv
-f rtl/checkers/fme_checkers.f
+incdir+dv/unit/regs
dv/unit/regs/tb_regs.sv
