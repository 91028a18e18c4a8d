Interface specification
=======================

Frostburg-ME analyses 4:2:0 10-bit pictures one 64x64 luma CTU at a time and
writes, for every CTU, a decision record, an 8x8 motion field and a 4:1
decimated tile. Software programs up to eight contexts through an AXI4-Lite
register file and queues pictures as 64-byte descriptors in one ring per
context. All memory traffic goes through one 256-bit AXI4 manager. Every
computation is fixed in the algorithm specification.

Builds
------

=========================  ===========  ===========
parameter                  large build  small build
=========================  ===========  ===========
contexts (``CONTEXTS``)    8            4
SAD engines (``ENGINES``)  4            1
``MAX_WIDTH``              3840         1920
``MAX_HEIGHT``             2160         1080
=========================  ===========  ===========

Ports
-----

The block has one clock ``clk`` and one asynchronous active-low reset
``rst_n``. Every input is sampled and every output driven on the rising edge
of ``clk``.

==================  ===  =====  ===============================================
port                dir  width  meaning
==================  ===  =====  ===============================================
clk                 in   1      clock, 320 MHz
rst_n               in   1      asynchronous reset, active low
s_axil_aw*          in   16     register write address (awvalid, awready,
                                awaddr, awprot ignored)
s_axil_w*           in   32     register write data (wvalid, wready, wdata,
                                wstrb)
s_axil_b*           out  2      write response (bvalid, bready, bresp)
s_axil_ar*          in   16     register read address (arvalid, arready,
                                araddr, arprot ignored)
s_axil_r*           out  32     read data (rvalid, rready, rdata, rresp)
m_axi_aw*           out  40     write address: awid[3:0], awaddr[39:0],
                                awlen[7:0], awsize[2:0], awburst[1:0],
                                awvalid, awready
m_axi_w*            out  256    write data: wdata, wstrb[31:0], wlast,
                                wvalid, wready
m_axi_b*            in   2      write response: bid[3:0], bresp, bvalid,
                                bready
m_axi_ar*           out  40     read address: arid[3:0], araddr, arlen,
                                arsize, arburst, arvalid, arready
m_axi_r*            in   256    read data: rid[3:0], rdata, rresp, rlast,
                                rvalid, rready
notify_valid        out  1      a CTU record has landed in memory
notify_ready        in   1      the downstream stage takes the beat
notify_ctx          out  3      context of the record
notify_poc          out  32     POC of the record's picture
notify_ctu          out  11     CTU index of the record
irq                 out  1      level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
==================  ===  =====  ===============================================

Both AXI ports follow AXI4 and AXI4-Lite. Every burst of the manager has
``size`` 5 (32 bytes), ``burst`` INCR, at most 16 beats, and starts on a
512-byte boundary or inside a 512-byte block it does not leave, so no burst
crosses 4 KB. Write strobes are all ones. ``rready`` and ``bready`` rise in
the fourth cycle after ``rst_n`` rises, one cycle after the other ready
outputs, and stay high, because every client reserves room for its data
before it issues a read. At most 16 read bursts are outstanding. Read IDs name
the client (0 descriptors, 1 source, 2 full-resolution window, 3 decimated
window and co-located field). Write IDs name the picture slot, so the writes
of one picture return their responses in order. W beats follow AW order.

The notify stream is valid/ready. A beat is sent only after the write response
of the CTU's record, which is the last write of that CTU, so the motion field,
decimated tile and record are all in memory. Only a CTU that is done
(section Errors and abort) gets a beat. At most eight CTUs wait for their
notify beats, then a stalled notify port holds the record writer and, behind
it, the pipeline. Nothing is dropped.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. It is also the reset of both AXI interfaces, so the memory and
the host drop every transaction in flight. Reset clears every context, ring
pointer, configuration bank, queue, counter and outstanding-transfer count.
While ``rst_n`` or the synchronized reset is asserted, every ``ready`` and
``valid`` output of the block is low, so no port accepts a transfer, and
``irq`` is low. The first transfer can be accepted in the third cycle after
``rst_n`` rises. Contents of the per-QP tables are undefined after reset
until written. A read or write response that arrives without a request is a
protocol error of the environment and is caught by the block's assertions.

Register map
------------

Registers are 32 bits wide at 32-bit aligned addresses. Reads of unmapped
addresses return 0 and every response is OKAY. The port handles one read and
one write at a time. A write is accepted when both its address and data have
arrived, in either order.

A write changes only the byte lanes whose ``wstrb`` bit is set, and a lane
whose strobe is low is not written. The outcome for each kind of register is
given below, and it holds for every strobe pattern, including a write with no
lane strobed.

=============================  ================================================
register kind                  outcome of a write
=============================  ================================================
RW fields                      each strobed byte takes the write data and each
                               unstrobed byte keeps its value
RING_TAIL                      the doorbell value is the current tail with its
                               strobed bytes replaced (bits 7:0 in lane 0,
                               bits 12:8 in lane 1), and it is checked and
                               applied as a full write of that value would be,
                               so a doorbell with neither lane strobed submits
                               nothing
W1C bits (IRQ_STATUS and       a bit whose lane is strobed is cleared when its
CTX_STATUS bits 3:1, lane 0)   data bit is 1, and a bit whose lane is not
                               strobed keeps its value whatever the data
write-only (CPL_POP,           the command is carried out on every write,
CNT_CLEAR, COMMIT, ABORT)      whatever the data and the strobes, because these
                               registers hold no bits, and a write with no lane
                               strobed is carried out as well
RO registers and RO bits       not changed
=============================  ================================================

Global registers
^^^^^^^^^^^^^^^^

=======  ===============  ======  =============================================
offset   name             access  fields
=======  ===============  ======  =============================================
0x000    ID               RO      0x464D4531
0x004    BUILD            RO      [7:0] contexts, [15:8] engines
0x008    MAX_SIZE         RO      [15:0] MAX_WIDTH, [31:16] MAX_HEIGHT
0x010    CTRL             RW      [0] enable: the scheduler dispatches only
                                  while set (reset 0)
0x014    STATUS           RO      [0] busy (a picture slot is in use),
                                  [1] completion queue not empty
0x018    IRQ_STATUS       RO/W1C  [0] completion queue not empty (RO),
                                  [1] completion with a status other
                                  than OK posted,
                                  [2] abort done, [3] commit rejected
0x01C    IRQ_ENABLE       RW      [3:0] enables for IRQ_STATUS
0x020    CPL_COUNT        RO      [5:0] entries in the completion queue
0x024    CPL_WORD         RO      head entry: [2:0] context, [7:4] status,
                                  [27:16] CTUs done, [31] entry valid
0x028    CPL_POC          RO      head entry POC
0x02C    CPL_CYCLES       RO      head entry cycles from dispatch to posting
0x030    CPL_POP          WO      any write removes the head entry
0x040    CNT_RD_BEATS     RO      read beats received
0x044    CNT_WR_BEATS     RO      write beats sent
0x048    CNT_CYCLES       RO      cycles since reset
0x04C    CNT_BUSY         RO      cycles with a picture slot in use
0x050    CNT_CTUS         RO      CTUs done
0x05C    CNT_CLEAR        WO      any write clears the five counters
=======  ===============  ======  =============================================

Counters are 32 bits and wrap. The completion queue holds 32 entries. A pop
of an empty queue is ignored.

Context registers
^^^^^^^^^^^^^^^^^

Context ``c`` occupies ``0x1000 + 0x400 c``. Configuration fields and the
per-QP table are those of the edit bank.

=============  ===============  ======  =======================================
offset         name             access  fields
=============  ===============  ======  =======================================
0x000          RING_BASE_LO     RW      [31:6] ring address bits 31:6; a write
                                        sets RING_HEAD and RING_TAIL to 0
0x004          RING_BASE_HI     RW      [7:0] ring address bits 39:32
0x008          RING_SIZE        RW      [12:0] entries, 1 to 4096
0x00C          RING_HEAD        RO      [12:0] next entry the block reads
0x010          RING_TAIL        RW      [12:0] doorbell: one past the last
                                        submitted entry
0x020          CFG_SIZE         RW      [11:0] width, [27:16] height
0x024          CFG_SEARCH       RW      [7:0] range_x, [22:16] range_y,
                                        [25:24] refs
0x028          CFG_TEMPORAL     RW      [7:0] thr_h, [15:8] thr_v
0x030          COMMIT           WO      any write commits the edit bank
0x034          EPOCH            RO      [15:0] active epoch, [31:16] staged
                                        epoch (0 when none is staged)
0x038          ABORT            WO      any write aborts the context
0x040          SUBMIT_EPOCH     RO      [15:0] the staged epoch if one is
                                        staged, else the active epoch,
                                        [16] valid (an epoch is staged or
                                        active)
0x03C          CTX_STATUS       RO/W1C  [0] abort pending (RO),
                                        [1] abort done, [2] commit rejected,
                                        [3] doorbell rejected,
                                        [9:8] pictures in flight (RO),
                                        [10] co-located field usable (RO),
                                        [11] table copy running (RO),
                                        [16] staged epoch valid (RO),
                                        [17] active epoch valid (RO)
0x200 + 8 qp   QP_THR           RW      [15:0] thr_homogeneous,
                                        [31:16] thr_flat
0x204 + 8 qp   QP_LAMBDA        RW      [15:0] lambda (12.4 fixed point)
=============  ===============  ======  =======================================

``qp`` runs from 0 to 51. Ring registers may be written only while the
context has no descriptor pending and no picture in flight. A doorbell value
of RING_SIZE or more is rejected and sets bit 3 of CTX_STATUS.

Configuration and epochs
------------------------

Each context has three configuration banks whose roles (edit, staged, active)
rotate. Software writes only the edit bank. A commit validates it. A valid
edit bank becomes the staged configuration in one cycle and takes the
context's next epoch. Epochs are 16-bit, the first accepted commit after
reset takes epoch 0, and each later one takes the next value modulo 65,536. A
commit whose next value equals the active epoch skips it and takes the value
after, so the staged epoch never equals the active one. The bank that leaves
the staged or idle role becomes the new edit bank and is loaded with a copy of
the committed bank, 52 table rows and the fields, so software edits on top of
what it committed. The copy takes 52 cycles, plus the cycles in which its
context is checked or picked for dispatch and one for each table write to a
row it has not reached. The copy runs from the cycle after the accepted
commit to the cycle in which it writes its last row, and bit 11 of CTX_STATUS
is set in exactly those cycles. Reads and writes of the edit bank go ahead
while it runs, and a read returns the committed row, or the value of a later
write to it, whether or not the copy has reached the row. A table write to a
row the copy has not reached saves the committed row first, and a context
with such a save pending is not checked or picked for dispatch in that cycle,
so no register write waits. A COMMIT that the job unit applies in a cycle in
which its context's copy runs is rejected, so the register port never waits
for a copy. A second commit before binding replaces the staged configuration
with a new epoch. A rejected commit changes nothing and sets bit 2 of
CTX_STATUS and bit 3 of IRQ_STATUS. A commit is valid when its context's copy
is not running, width and height are multiples of 8 between 64 and the
build's maximum, ``range_x`` is a multiple of 4 up to 128, ``range_y`` a
multiple of 4 up to 64, and ``refs`` at most 2.

``fme_submit`` reads SUBMIT_EPOCH, which gives in one read the epoch the
descriptor must carry, and writes it into the descriptor.

Because a commit skips the active epoch, an epoch value can return after
65,535 accepted commits of its context. A descriptor is therefore valid for
at most 65,534 commits of its context after the one whose epoch it carries,
and software must see its completion before its context accepts more. Within
this limit a descriptor whose epoch has been replaced, by a second commit
before binding or by a later binding, never matches and retires with
EPOCH_ERROR.

At dispatch the descriptor's epoch is compared with the context's state in
that cycle. Only a valid epoch can match, and the active epoch reads 0 until
the first binding. A match with the active epoch runs the picture under the active
configuration. A match with the staged epoch binds the staged configuration
(it becomes active) and runs the picture. Anything else retires the
descriptor with status EPOCH_ERROR. A commit in the same cycle as a dispatch
check is not seen by that check. Dispatch reads the picture's QP row from the
table before any register write to the table in the same cycle.

Binding a configuration whose width, height or refs differ from the active
one, and the first binding after reset, start a new *geometry*. The first
picture dispatched under a new geometry searches no reference and uses no
co-located field.

Reconfiguration cost
^^^^^^^^^^^^^^^^^^^^

A staged reconfiguration costs its own context at most 64 cycles and the other
contexts none. Both figures compare two runs of one case with a fixed memory
latency and with every ready signal of the environment held high. In the
reference run software writes the same configuration registers and writes an
unmapped context offset where the other run commits, so the two runs differ
only by the retune. For these figures only, a CTU starts in the cycle of the
first read burst of its source tile (read ID 1).

=============  ===========================================================  =====
figure         definition                                                   limit
=============  ===========================================================  =====
own cost       start of the first CTU of the first picture of the new       64
               epoch, less the start of the same CTU in the reference run
other cost     largest delay, against the reference run, of a CTU of        0
               another context that starts in the reference run before
               that first CTU
=============  ===========================================================  =====

These figures hold for a retune with one commit. A second commit during the
copy of the first is rejected, as stated above, and software commits again
once bit 11 of CTX_STATUS is clear.

Descriptor
----------

Descriptors are 64 bytes, eight little-endian 64-bit words, at ring address
``base + 64 i``.

====  =========  ===============================================================
word  name       fields
====  =========  ===============================================================
0     header     [2:0] context, [3] ref0 supplied, [4] ref1 supplied,
                 [5] co-located field supplied, [13:8] QP, [31:16] epoch,
                 [63:32] POC
1     src        source luma plane address
2     ref0       reference 0 luma plane address
3     ref1       reference 1 luma plane address
4     ref0_dec   reference 0 decimated plane address
5     ref1_dec   reference 1 decimated plane address
6     colmv      co-located motion field address
7     out        output buffer address
====  =========  ===============================================================

A descriptor is malformed when its context field differs from its ring's
context, when its QP exceeds 51, or when ``src``, ``out``, either plane of a
supplied reference or a supplied co-located field has bits 8:0 or 63:40 set,
whether or not the picture searches that reference or uses that field.
Addresses of references and fields that are not supplied are not checked. A
malformed descriptor is retired with status DESC_ERROR, a read error on the
descriptor with DESC_READ, and neither runs. Descriptors are read and
checked, and malformed or unreadable ones retired, whatever CTRL.enable. Only
dispatch and its epoch check wait for it.

Reference ``r`` is searched when it is supplied, ``r < refs``, and the picture
is not the first of its geometry. The co-located field is used when it is
supplied, the picture is not the first of its geometry, and the previous
picture of the context searched at least one reference and has not ended
with an error, an abort or short of its CTU count (it may still be in
flight). The previous picture is the last one dispatched, so descriptors
retired without running do not count. A picture that searched no reference
writes a motion field of zero vectors, which holds no motion, so the next
picture does not use it. Luma samples and samples of decimated planes are
read as their low 10 bits. A picture that uses the field of a
predecessor that later fails ends with DEPENDENCY. A picture whose searched
decimated reference is the predecessor's own output ends with DEPENDENCY when
that predecessor fails, before or after the picture is dispatched. So does a
picture whose searched decimated reference is the output of the picture
dispatched before its predecessor, when that picture failed. That picture has
ended by the dispatch, because a context has at most two pictures in flight.

Memory layouts
--------------

Luma planes hold 64x64 tiles of 16-bit little-endian samples (10 significant
bits in the low bits), tiles in raster order, ``ceil(W/64)`` tiles per tile
row. Tile ``(tx, ty)`` starts at ``base + 8192 (ty * cols + tx)``; within it,
sample ``(x, y)`` is at byte ``128 y + 2 x``. Beat ``k`` of burst ``b``
(``b`` 0 to 15, 16 beats each) holds row ``4 b + k div 4``, samples ``16 (k
mod 4)`` to ``16 (k mod 4) + 15``. Memory past the picture edge inside an
edge tile is never used.

The output buffer at ``out`` holds, for a picture of ``n`` CTUs:

=========================  ==========================  =============
region                     start                       size per CTU
=========================  ==========================  =============
records                    ``out``                     2,560 bytes
motion field               ``out + 2560 n``            512 bytes
decimated plane            ``out + 3072 n``            512 bytes
=========================  ==========================  =============

CTU ``k`` uses the ``k``-th entry of each region. A decimated tile is 16 beats,
beat ``i`` holding row ``i`` as 16 little-endian 16-bit samples. A motion
field entry holds 64 blocks of 8 bytes in raster block order (``8 by + bx``),
each block four little-endian signed 16-bit values: reference 0 x and y, then
reference 1 x and y. The decimated plane and motion field of a picture serve
later pictures as ``ref*_dec`` and ``colmv``.

Record
^^^^^^

A record is one header beat followed by one beat per leaf CU in z-order, at
most 65 beats. The rest of the 2,560-byte slot is not written.

Header beat:

=========  ================================================
bits       field
=========  ================================================
7:0        context
21:16      QP
31:24      leaf count, 1 to 64
63:32      POC
74:64      CTU index
85:80      cx
93:88      cy
96         reference 0 searched
97         reference 1 searched
98         co-located field used
127:112    epoch
137:128    reference 0 anchor x (signed)
147:138    reference 0 anchor y (signed)
157:148    reference 1 anchor x (signed)
167:158    reference 1 anchor y (signed)
169:168    spatial class of the 64x64 node
=========  ================================================

Leaf beat:

=========  ==============================================================
bits       field
=========  ==============================================================
2:0        x offset in units of 8
5:3        y offset in units of 8
7:6        size: 0 for 8, 1 for 16, 2 for 32, 3 for 64
9:8        spatial class: 0 textured, 1 homogeneous, 2 flat
10         temporally homogeneous
11         skip candidate
12         early termination
15:13      inter shortlist: [13] 2Nx2N, [14] 2NxN, [15] Nx2N
39:16      intra shortlist, mode ``k`` in bits ``16 + 6k`` upward
254:40     five unit fields of 43 bits, unit ``u`` at ``40 + 43u``:
           2Nx2N, 2NxN upper, 2NxN lower, Nx2N left, Nx2N right
=========  ==============================================================

A unit field holds [0] reference, [10:1] vector x, [20:11] vector y (signed)
and [42:21] SAD. Unused bits of both beats are 0. Anchors of references that
are not searched are 0.

Write order
^^^^^^^^^^^

For each CTU the record writer writes the motion field entry, then the
decimated tile, then the record, and sends the notify beat after the
record's write response.

Dispatch and ordering
---------------------

The block keeps four picture slots. The scheduler picks the next picture
round-robin among contexts with a descriptor ready, a free slot and a
reserved completion entry. A CTU starts when the source fetch takes it into
one of its three buffer entries, before the first read burst of its source
tile, so up to three started CTUs may not have begun their reads. A context
has at most two pictures in flight, and its next picture is dispatched once
the previous one has started its last CTU. Every unit handles CTUs in
dispatch order, so each context's records leave in submission order.

A picture's decimated-reference and co-located reads of CTU ``k`` wait until
the previous picture of the same context has its write of CTU ``k``
acknowledged or has ended, when that predecessor is the one the reference or
field names (its ``out`` regions match the address).

Throughput
^^^^^^^^^^

Throughput is measured at the notify port. The sustained rate of a run is the
number of cycles from the last notify beat of the first picture of every
context to the last notify beat of the run, divided by the number of beats in
between. A run of one context with two references leaves out its first two
pictures instead, because the first picture of a geometry searches nothing and
the second has one reference. The CTU interval is the
number of cycles between two consecutive notify beats of one context.

The sustained rate must be at most 2,500 cycles per CTU at the large build and
10,000 at the small build. This holds for one context on a picture of the
build's full width and for every context of the build running at once, with
two references, ranges of 128 and 64, a read latency and a write-response
latency of 200 cycles, and random backpressure: AR and AW ready in 70% of
cycles, W ready in 75%, gaps in R and B in 20% of cycles, and ``notify_ready``
high in 70%.

Errors and abort
^^^^^^^^^^^^^^^^

A read or write error response marks its picture. The picture starts no
further CTUs (section Dispatch and ordering), finishes those already started,
and posts READ_ERROR or WRITE_ERROR.

After a read error the completion carries the CTUs done, which equals the
records in memory. The data beats of a failed read are used as they arrive,
so the records of the CTU whose read failed, and of every later CTU of that
picture, are written but undefined. Records of earlier CTUs are exact.
The CTU whose source read failed had started, so it finishes and is counted
with every CTU that started before the error reached the picture. A source
read error at CTU ``r`` therefore leaves from ``r + 1`` to ``r + 3`` CTUs
done, at most the CTU count. Every CTU is done, and the status is still
READ_ERROR, when the last CTU had started before the error arrived, which an
error on any of the last three CTUs can do.

A CTU is done when every write of it (motion field entry, decimated tile and
record) has an OKAY response. The write responses of one picture return in
order, so the first error response of a picture belongs to its earliest CTU
with a failed write, CTU ``k``, and every earlier CTU is done by then. No CTU
from ``k`` on is done, even when its own writes succeed. The outcome of a
write error at CTU ``k`` is:

========================  =================================================
item                      outcome
========================  =================================================
completion                WRITE_ERROR with ``k`` CTUs done
CTUs before ``k``         record, motion field entry and decimated tile
                          exact, one notify beat each
CTU ``k`` and later       no notify beat, their entries in every region of
                          the output buffer undefined
CNT_CTUS                  counts the ``k`` CTUs done
CNT_WR_BEATS              counts every W beat sent, whatever its response,
                          so it equals the W handshakes on the bus
========================  =================================================

The CTUs that finish after the error still write, so the number of W beats
depends on timing, but the CTUs done, the exact regions and the notify beats
do not.

The first error, abort or failed dependency to reach a picture sets its
status, and later ones leave it. Whatever the status, the CTUs done are those
before the picture's first CTU with a failed write, among the CTUs that
finished. After a read error at CTU ``r`` only the records before both ``r``
and the first failed write are exact. When timing decides which event comes
first, tests accept either status. A picture that ends with DEPENDENCY reports
its CTUs done in the same way, but none of its records is guaranteed exact,
because it may have read its predecessor's undefined output.

A picture has failed when it ends with any status but OK. An aborted picture
that was dispatched has therefore failed even with every CTU done, and a later
picture that searches its decimated output ends with DEPENDENCY (section
Descriptor). A descriptor that an abort retires before dispatch never ran and
is no predecessor.

A write to ABORT sets abort pending. The context starts no further CTUs of its
pictures. CTUs already started complete and their records are written. Every
descriptor between RING_HEAD and the RING_TAIL value at the time of the abort
is read and retired with status ABORTED, and so is every picture in flight,
with its CTUs done. A picture in flight that had started every CTU ends with
ABORTED and all its CTUs done. Abort done is set, and abort pending cleared, when every
such completion is posted, every write response of the context has arrived,
and no read of the context is outstanding or still to be issued. A doorbell
written while an abort is pending is kept, and its descriptors run after the
abort is done. An ABORT write while an abort is pending is ignored.

Completion entry
^^^^^^^^^^^^^^^^

Every descriptor produces exactly one completion entry, in the order the
descriptors of that context were read. The entry carries context, POC,
status, CTUs done and the cycles from the write of the picture slot at
dispatch to posting (0 for a descriptor that never ran). The POC of a
DESC_READ entry is undefined, so software finds that entry by its place in
ring order.

======  ============  ====================================================
code    status        meaning
======  ============  ====================================================
0       OK            every CTU done, no error
1       ABORTED       ended by an abort
2       EPOCH_ERROR   epoch matched neither the active nor staged epoch
3       DESC_ERROR    malformed descriptor
4       DESC_READ     error response on the descriptor read
5       READ_ERROR    error response on a picture read
6       WRITE_ERROR   error response on a picture write
7       DEPENDENCY    the predecessor whose output it reads failed
======  ============  ====================================================

Requests that meet
------------------

A write to a global register takes effect in the cycle after the later of its
AW and W handshakes: the register is written at the edge that ends that cycle,
so ``irq`` sampled at the second edge after the handshake, and a read whose AR
handshake is at the first edge after it or later, see the new value. A write
to a context register takes effect at the earliest one cycle after that cycle,
when the job unit applies it. A CTU retires in the cycle in which the record
writer reports to the job unit that its last write is acknowledged, a few
cycles after the write response of its last record burst. Dispatch checks
happen in the select cycle of the dispatch pipeline (Microarchitecture,
section Dispatch). The job unit passes a retired CTU and a posted completion
that is not OK to the register file one cycle later, so CNT_CTUS and bit 1 of
IRQ_STATUS take the event in the cycle after the CTU retires or the completion
enters the queue. In the table below, that later cycle is the cycle of the
event at the register file.

====================================================  =========================
case                                                  outcome
====================================================  =========================
commit in the cycle of a dispatch check               the check sees the state
                                                      before the commit
commit in the cycle the context's last CTU retires    the commit is staged and
                                                      the next picture binds it
second commit before binding                          new epoch replaces the
                                                      staged one
commit in the cycle of a binding                      the commit compares its
                                                      next value with the
                                                      epoch being bound
table or field write during the post-commit copy      the write goes ahead and
                                                      the copy keeps the
                                                      committed row
table read during the post-commit copy                returns the committed
                                                      row or a later write to
                                                      it, without waiting
COMMIT during the post-commit copy                    rejected, the port
                                                      takes the next access
                                                      at once
table write in the cycle of a dispatch read           the dispatch reads first
doorbell in the cycle of an abort                     the abort takes the
                                                      older tail, the new tail
                                                      runs after abort done
ABORT while an abort is pending                       ignored
pop of an empty completion queue                      ignored
completion posted in the cycle of a pop               both take effect
notify stall while write responses arrive             responses are counted,
                                                      notify beats wait in
                                                      order
register read and write in the same cycle             both proceed, the read
                                                      returns the old value
W1C write and a new event on the same bit             the bit stays set
W1C of IRQ_STATUS bit 1 as a completion sets it       the bit and ``irq`` are
                                                      low for one cycle, then
                                                      set by the event
CNT_CLEAR in the cycle of a counter event             the clear wins and the
                                                      event is not counted
CNT_CLEAR in the cycle a CTU retires                  the CTU is counted
                                                      after the clear
ring register write while the ring is busy            undefined, software must
                                                      not do it
====================================================  =========================
