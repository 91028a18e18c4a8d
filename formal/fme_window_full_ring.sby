# Unbounded proofs by abc pdr. The bank of every pushed word is free.
# runs: any rows, at most 22 read cycles in a row, as the refinement loads a patch
# rows: each read of a run one row below the last, six banks at most
[tasks]
runs
rows

[options]
mode prove

[engines]
abc pdr

[script]
runs: read_slang -G READ_RUN=22 -G WAIT_LIMIT=24 --top fme_window_full_ring_props fme_pkg.sv fme_window_pkg.sv fme_ram_sp.sv fme_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fme_window_full_ring.sv fme_window_full_ring_props.sv
rows: read_slang -G READ_RUN=22 -G ROW_STEP=1 -G WAIT_LIMIT=5 --top fme_window_full_ring_props fme_pkg.sv fme_window_pkg.sv fme_ram_sp.sv fme_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fme_window_full_ring.sv fme_window_full_ring_props.sv
prep -top fme_window_full_ring_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/window/fme_window_pkg.sv
rtl/common/fme_ram_sp.sv
rtl/common/fme_ram_1r1w.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/window/fme_window_full_ring.sv
formal/fme_window_full_ring_props.sv
