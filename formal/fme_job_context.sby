# epochs: unbounded proof by abc pdr after signal correspondence
# binding: k-induction of depth 3, with lemmas on the context's bank roles
# Both hold for at most 256 commits, with every field and strobe free.
[tasks]
epochs
binding

[options]
mode prove
binding: depth 3

[engines]
epochs: abc scorr; dc2; pdr
binding: smtbmc yices

[script]
epochs: read_slang -G CHECK_BINDING=0 -G NARROW_FIELDS=0 --top fme_job_context_props fme_pkg.sv fme_job_pkg.sv fme_ram_sp.sv fme_job_context.sv fme_job_context_props.sv
binding: read_slang -G CHECK_EPOCHS=0 -G NARROW_FIELDS=0 --top fme_job_context_props fme_pkg.sv fme_job_pkg.sv fme_ram_sp.sv fme_job_context.sv fme_job_context_props.sv
prep -top fme_job_context_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/job/fme_job_pkg.sv
rtl/common/fme_ram_sp.sv
rtl/job/fme_job_context.sv
formal/fme_job_context_props.sv
