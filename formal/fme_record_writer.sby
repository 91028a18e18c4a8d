# bursts, beats: k-induction of depth 3
# notify: k-induction of depth 4, with the retirement of the burst queue cut free
# acks: k-induction of depth 4 with a 4-entry burst queue, a 2-entry notify queue and
# 4-bit open counts, where it closes
# acks_reach: cover of a CTU failed by its slot's mark and the slot's next picture after
# it, on a pinned stream of one slot
# acks_bounded: the acks assertions without the lemmas at the writer's own queue sizes,
# bounded at 40 cycles, which take in the first acknowledgement (cycle 38 at the earliest)
# The input skid is replaced by a pass-through, whose streams include every stream of the
# proved skid, and the ready of the queues that carry none of a task's items is cut free.
# The lemmas name the writer's registers. Sizes: two of the four slots, CTU indices
# below 4, records of up to 20 leaves.
[tasks]
bursts
beats
acks
acks_bounded
acks_reach
notify

[options]
bursts: mode prove
beats: mode prove
acks: mode prove
notify: mode prove
acks_bounded: mode bmc
acks_bounded: depth 40
bursts: depth 3
beats: depth 3
notify: depth 4
acks: depth 4
acks_reach: mode cover
acks_reach: depth 110

[engines]
bursts: smtbmc yices
beats: smtbmc yices
acks: smtbmc yices
acks_bounded: abc bmc3
acks_reach: btor btormc
notify: smtbmc yices

[script]
bursts: read_slang -G CHECK_BEATS=0 -G CHECK_ACKS=0 -G CHECK_NOTIFY=0 -G SLOTS_USED=2 -G INDEX_W=2 -G LEAVES_MAX=20 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
beats: read_slang -G CHECK_BURSTS=0 -G CHECK_ACKS=0 -G CHECK_NOTIFY=0 -G SLOTS_USED=2 -G INDEX_W=2 -G LEAVES_MAX=20 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
acks: read_slang -G CHECK_BURSTS=0 -G CHECK_BEATS=0 -G CHECK_NOTIFY=0 -G SLOTS_USED=2 -G INDEX_W=2 -G LEAVES_MAX=20 -G BURST_DEPTH=4 -G CTU_DEPTH=2 -G OPEN_W=4 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
acks_reach: read_slang -G COVER_REACH=1 -G LEMMAS=0 -G CHECK_BURSTS=0 -G CHECK_BEATS=0 -G CHECK_ACKS=0 -G CHECK_NOTIFY=0 -G SLOTS_USED=1 -G INDEX_W=2 -G LEAVES_MAX=1 -G BURST_DEPTH=4 -G CTU_DEPTH=2 -G OPEN_W=4 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
acks_bounded: read_slang -G LEMMAS=0 -G CHECK_BURSTS=0 -G CHECK_BEATS=0 -G CHECK_NOTIFY=0 -G SLOTS_USED=2 -G INDEX_W=2 -G LEAVES_MAX=20 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
notify: read_slang -G CUT_RETIRE=1 -G CHECK_BURSTS=0 -G CHECK_BEATS=0 -G CHECK_ACKS=0 -G SLOTS_USED=2 -G INDEX_W=2 -G LEAVES_MAX=20 --top fme_record_writer_props fme_pkg.sv fme_fifo.sv fme_skid_pass.sv fme_record_writer.sv fme_record_writer_props.sv
hierarchy -top fme_record_writer_props
bursts: cutpoint fme_record_writer_props/w:u_writer.burst_fifo_ready fme_record_writer_props/w:u_writer.ctu_fifo_ready
beats: cutpoint fme_record_writer_props/w:u_writer.burst_fifo_ready fme_record_writer_props/w:u_writer.ctu_fifo_ready
acks: cutpoint fme_record_writer_props/w:u_writer.aw_fifo_ready fme_record_writer_props/w:u_writer.w_fifo_ready
acks_reach: cutpoint fme_record_writer_props/w:u_writer.aw_fifo_ready fme_record_writer_props/w:u_writer.w_fifo_ready
acks_bounded: cutpoint fme_record_writer_props/w:u_writer.aw_fifo_ready fme_record_writer_props/w:u_writer.w_fifo_ready
notify: cutpoint fme_record_writer_props/w:u_writer.aw_fifo_ready fme_record_writer_props/w:u_writer.w_fifo_ready fme_record_writer_props/w:u_writer.burst_retire
prep -top fme_record_writer_props
async2sync

[files]
rtl/fme_pkg.sv
rtl/common/fme_fifo.sv
formal/fme_skid_pass.sv
rtl/writer/fme_record_writer.sv
formal/fme_record_writer_props.sv
