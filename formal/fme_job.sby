# k-induction of depth 8 with one context, pictures of at most 2x2 CTUs and the
# pipeline's inputs free, with lemmas on where the unit holds each reservation.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G CONTEXTS=1 --top fme_job_props fme_pkg.sv fme_job_pkg.sv fme_fifo.sv fme_ram_sp.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fme_job_context.sv fme_job_fetch.sv fme_job_dispatch.sv fme_job_slots.sv fme_job.sv fme_job_props.sv
prep -top fme_job_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/job/fme_job_pkg.sv
rtl/common/fme_fifo.sv
rtl/common/fme_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/job/fme_job_context.sv
rtl/job/fme_job_fetch.sv
rtl/job/fme_job_dispatch.sv
rtl/job/fme_job_slots.sv
rtl/job/fme_job.sv
formal/fme_job_props.sv
