# k-induction of depth 8 with one context, pictures of at most 2x2 CTUs and the
# pipeline's inputs free, with lemmas on where the unit holds each reservation.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G CONTEXTS=1 --top fme_job_props fme_pkg.sv fme_job_pkg.sv fme_fifo.sv fme_ram_sp.sv fme_job_context.sv fme_job_fetch.sv fme_job_dispatch.sv fme_job_slots.sv fme_job.sv fme_job_props.sv
prep -top fme_job_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/job/fme_job_pkg.sv
rtl/common/fme_fifo.sv
rtl/common/fme_ram_sp.sv
rtl/job/fme_job_context.sv
rtl/job/fme_job_fetch.sv
rtl/job/fme_job_dispatch.sv
rtl/job/fme_job_slots.sv
rtl/job/fme_job.sv
formal/fme_job_props.sv
