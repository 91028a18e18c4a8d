# epochs: unbounded proof by abc pdr after signal correspondence
# binding: k-induction of depth 3, with lemmas on the context's bank roles
# Both hold for any number of commits, with every field and strobe free.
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
epochs: read_slang -G CHECK_BINDING=0 -G NARROW_FIELDS=0 --top fme_job_context_props fme_pkg.sv fme_job_pkg.sv fme_ram_sp.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fme_job_context.sv fme_job_context_props.sv
binding: read_slang -G CHECK_EPOCHS=0 -G NARROW_FIELDS=0 --top fme_job_context_props fme_pkg.sv fme_job_pkg.sv fme_ram_sp.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fme_job_context.sv fme_job_context_props.sv
prep -top fme_job_context_props
async2sync
# The edit table is mapped to gates and reduced by abc here. Left to the model flow, the
# mapping of its read muxes takes most of the task's time.
epochs: flatten
epochs: memory_map -formal
epochs: opt -fast
epochs: simplemap
epochs: abc -g AND
epochs: opt_clean

[files]
rtl/fme_pkg.sv
rtl/job/fme_job_pkg.sv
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
formal/fme_job_context_props.sv
