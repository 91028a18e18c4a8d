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
rtl/checkers/fme_regfile_checker.sv
rtl/checkers/fme_job_checker.sv
rtl/checkers/fme_job_binds.sv
+incdir+dv/unit/regs
dv/unit/regs/tb_regs.sv
