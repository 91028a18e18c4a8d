Algorithm specification
=======================

This document fixes every computation of Frostburg-ME to the bit, so that the
reference model and the RTL compare bit for bit. The method follows the thesis
*A Hybrid Architecture for HEVC Encoding based on Homogeneity Analysis*:
spatial homogeneity from pixel-domain energy through Parseval's relation
(section 5.3.1), dominant direction (section 5.3.2), temporal homogeneity from
the mean absolute deviation of motion (section 5.4) and the HEVC neighbour
order for predictors (section 4.4). Register fields and memory layouts are
defined in the interface specification.

Notation
--------

Integers are exact and unbounded unless a width is given. ``a >> k`` on a
signed value is an arithmetic shift (floor division by 2^k). ``clamp(v, lo,
hi)`` is ``min(max(v, lo), hi)``. ``bitlen(0) = 0`` and ``bitlen(k) =
floor(log2 k) + 1`` for ``k > 0``. Sample coordinates are ``(x, y)`` with ``x``
the column and ``y`` the row, both growing away from the top-left corner.

Geometry
--------

A picture is ``W`` by ``H`` luma samples with ``W`` and ``H`` multiples of 8,
``64 <= W <= MAX_WIDTH`` and ``64 <= H <= MAX_HEIGHT``. It has
``cols = ceil(W / 64)`` by ``rows = ceil(H / 64)`` CTUs in raster order. The
CTU ``(cx, cy)`` has index ``cy * cols + cx``, origin ``x0 = 64 cx``,
``y0 = 64 cy`` and an in-picture part of ``w = min(64, W - x0)`` by
``h = min(64, H - y0)`` samples.

The clamped source of a CTU is

``S(i, j) = P(min(x0 + j, W - 1), min(y0 + i, H - 1))`` for ``0 <= i, j < 64``

where ``P`` is the source picture. Everything computed from the source uses
``S``, so samples past the right or bottom edge repeat the last column or row.

Quadtree nodes and partitions
-----------------------------

The 85 quadtree nodes of a CTU are numbered by depth and then in z-order. A
node of size ``N`` (64, 32, 16 or 8) at offset ``(ox, oy)`` inside the CTU has
z-order index ``z`` formed by interleaving the bits of ``ox / N`` (even bit
positions) and ``oy / N`` (odd bit positions). Its node number is ``base(N) +
z`` with base 0, 1, 5 and 21 for sizes 64, 32, 16 and 8. The 8x8 block
``(bx, by)`` of a CTU is node ``21 + z(bx, by)``.

Each node of size 64, 32 or 16 has five partitions, numbered in this order:
2Nx2N, 2NxN upper half, 2NxN lower half, Nx2N left half, Nx2N right half. An
8x8 node has only 2Nx2N. Partition numbers are

* size 64: 0 to 4,
* size 32, node ``z``: ``5 + 5 z + t``,
* size 16, node ``z``: ``25 + 5 z + t``,
* size 8, block ``z``: ``105 + z``,

with ``t`` the position in the order above, 169 partitions in all. No
partition smaller than 8x8 exists.

A node is *inside* when ``x0 + ox + N <= W`` and ``y0 + oy + N <= H``, and
*outside* when ``x0 + ox >= W`` or ``y0 + oy >= H``. An 8x8 block is never
partly inside because ``W`` and ``H`` are multiples of 8.

Decimated plane
---------------

Each CTU yields a 16x16 decimated tile

``D(i, j) = (T(i, j) + 8) >> 4``

where ``T(i, j)`` is the sum of ``S(4i + a, 4j + b)`` over ``0 <= a, b < 4``. The tiles of a
picture form its decimated plane of ``Wd = W / 4`` by ``Hd = H / 4`` samples.
Sample ``(u, v)`` of the plane is sample ``(v mod 16, u mod 16)`` of the tile
of CTU ``(u div 16, v div 16)``.

Spatial classes
---------------

For every node, ``S_n`` is the sum and ``Q_n`` the sum of squares of the
``N * N`` clamped source samples it covers. With thresholds ``T`` taken from
the picture's row of the per-QP table (unsigned 16-bit fractions of 65,536),
define

``A = S_n^2 * 65536`` and ``B(T) = T * N^2 * Q_n``.

The class is *flat* when ``A >= B(thr_flat)``, else *homogeneous* when
``A >= B(thr_homogeneous)``, else *textured*. This compares the DC ratio
``S_n^2 / (N^2 Q_n)`` of the thesis with ``T / 65536`` without a division. A
node whose samples are all zero is flat. Software normally sets ``thr_flat``
above ``thr_homogeneous``, but the order of the tests above decides in every
case.

Direction histograms and intra shortlist
----------------------------------------

A 3x3 Sobel gradient is taken at every sample of the clamped source with
``p(i, j) = S(clamp(i, 0, 63), clamp(j, 0, 63))``, so the CTU border repeats::

  gx = p(i-1, j+1) + 2 p(i, j+1) + p(i+1, j+1)
     - p(i-1, j-1) - 2 p(i, j-1) - p(i+1, j-1)
  gy = p(i+1, j-1) + 2 p(i+1, j) + p(i+1, j+1)
     - p(i-1, j-1) - 2 p(i-1, j) - p(i-1, j+1)

The magnitude is ``m = |gx| + |gy|``. A sample with ``m = 0`` adds nothing.
Otherwise the sample adds ``m`` to the bin of one angular mode, 2 to 34.
With the boundary list

``B = (-58, -47, -38, -30, -22, -14, -7, -2, 2, 7, 14, 22, 30, 38, 47, 58)``

(twice the midpoints between HEVC's intra prediction angles -32, -26, -21,
-17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32):

* If ``|gy| >= |gx|``, let ``q = gx`` when ``gy > 0`` and ``q = -gx``
  otherwise, ``d = |gy|``, and ``k`` the number of entries ``b`` of ``B``
  with ``64 q > b d``. The mode is ``18 - k``.
* Otherwise let ``q = gy`` when ``gx > 0`` and ``q = -gy`` otherwise,
  ``d = |gx|``, and ``k`` as above. The mode is ``18 + k``.

Horizontal edges land in mode 10, vertical edges in mode 26.

``H_n[m]`` is the sum of ``m`` over the samples of node ``n`` that fall in
mode ``m``. For each node, with ties always going to the lower mode number:

* ``T`` is the sum of ``H_n`` over all 33 modes, and ``b1`` the mode with the
  largest ``H_n``.
* ``prev(b)`` is ``b - 1`` and ``next(b)`` is ``b + 1``, except that
  ``prev(2) = 34`` and ``next(34) = 2`` because those two modes share a line.
* ``R = H_n[prev(b1)] + H_n[b1] + H_n[next(b1)]``.

The intra shortlist of a node is four mode numbers:

* node of spatial class flat or homogeneous: planar 0, DC 1, horizontal 10,
  vertical 26;
* textured node with ``H_n[b1] = 0``: 0, 1, 10, 26;
* textured node with ``2 R >= T`` (directional): ``b1``, ``prev(b1)``,
  ``next(b1)``, 0;
* any other textured node: 0, 1, ``b1``, ``b2``, with ``b2`` the mode other
  than ``b1`` with the largest ``H_n``.

Motion search
-------------

A reference ``r`` is *searched* for a picture when the picture slot marks it
used (interface specification, dispatch). A picture with no searched reference
produces no motion results. The range is ``RX = range_x`` and ``RY = range_y``
pixels (multiples of 4), ``CRX = RX / 4`` and ``CRY = RY / 4``.

Reference reads clamp to the picture. For the luma of reference ``r``,
``F(x, y) = Fr(clamp(x, 0, W - 1), clamp(y, 0, H - 1))``. ``Gr(u, v)`` is
sample ``(u, v)`` of its decimated plane, which the coarse search reads only
inside the plane.

Co-located vectors
^^^^^^^^^^^^^^^^^^

When the co-located field is used, the co-located vector of 8x8 block ``b`` of
a CTU for reference ``r`` is read from the motion field at ``colmv`` for the
same CTU index, block ``b``, reference ``r``. Each 16-bit component is
saturated to the range -512 to 511. The *centre block* of a CTU is the 8x8
block holding sample ``(x0 + w / 2, y0 + h / 2)``, that is, block
``((w / 2) div 8, (h / 2) div 8)``.

Anchor
^^^^^^

Each searched reference of each CTU has an anchor ``a = (ax, ay)``:

* the vector of the left CTU's 64x64 2Nx2N partition for the same reference,
  when ``cx > 0``;
* else the vector of the same partition of the previous CTU in raster order,
  the last CTU of the row above, when ``cy > 0``;
* else the co-located vector of the centre block, when the co-located field
  is used;
* else ``(0, 0)``.

A row therefore starts from the vector where the row above ended. In flat
areas and along edges of one direction many vectors reach the least SAD, and
the anchor decides among them, so a vector found where the picture has
texture in both directions is carried on to the following rows.

Tie-break
^^^^^^^^^

Every minimum below is taken over a set of candidate vectors ``v``. Among
those with the least SAD, the winner has the smallest ``|vx - ax| + |vy -
ay|``, then the smallest ``|vx| + |vy|``, then the smallest ``vy``, then the
smallest ``vx``. The result does not depend on the order of visits.

Coarse search
^^^^^^^^^^^^^

The decimated tile of the CTU has ``R = h / 4`` rows and ``C = w / 4``
columns, ``T = R C`` samples; decimated source samples outside the picture
are not part of it. The candidates are every ``(dx, dy)`` with ``|dx| <=
CRX`` and ``|dy| <= CRY``. Tile sample ``(i, j)`` of candidate ``(dx, dy)``
meets reference sample ``(u, v) = (x0/4 + j + dx, y0/4 + i + dy)``, and is
*counted* when that sample lies inside the reference's decimated plane,
``0 <= u < Wd`` and ``0 <= v < Hd``. The counted samples are the rows ``r0 <=
i < r1`` and columns ``c0 <= j < c1`` with::

  r0 = max(0, -(y0/4 + dy))    r1 = min(R, Hd - y0/4 - dy)
  c0 = max(0, -(x0/4 + dx))    c1 = min(C, Wd - x0/4 - dx)

and their number is ``n = max(0, r1 - r0) * max(0, c1 - c0)``. A candidate is
*whole* when ``n = T`` and *partial* otherwise. Candidate ``(0, 0)`` is always
whole. The SAD of a candidate takes its counted samples alone::

  SADc(dx, dy) = sum over r0 <= i < r1, c0 <= j < c1 of
                 |D(i, j) - Gr(x0/4 + j + dx, y0/4 + i + dy)|

The *activity* of tile sample ``(i, j)`` is ``a(i, j) = |D(i, j) - D(i, j +
1)| + |D(i, j) - D(i + 1, j)|``, where a term whose second sample lies past
column ``C - 1`` or row ``R - 1`` of the tile is 0. ``A`` is the sum of
``a`` over the tile and ``An(dx, dy)`` its sum over the counted samples.

A candidate is *eligible* when it is whole, or when it is partial with ``n >=
16``, ``8 n >= T`` and ``4 T An(dx, dy) >= 3 n A``. Only eligible
candidates are weighted, so a partial weight is taken for ``n >= 16`` alone.
The weight is::

  L(n) = floor(2^20 / (16 n))                                whole
  L(n) = floor(2^20 / (16 n - (isqrt(1024 n - 1) + 1)))      partial

where ``isqrt`` is the integer square root, so the second divisor is ``16 n -
ceil(32 sqrt(n))``, and its score is ``SADc(dx, dy) L(n)``. The coarse best
``(cbx, cby)`` is the eligible candidate of least score under the tie-break,
with the score in place of the SAD and the anchor in decimated units ``(ax >>
2, ay >> 2)``. The coarse alternate ``(cax, cay)`` is chosen by the same rule
among the eligible candidates of the other kind, the partial ones when the
coarse best is whole and the whole ones when it is partial. A CTU whose
eligible candidates are all of one kind has no alternate. ``L`` fits 15 bits
and a score 27 bits.

A whole candidate therefore competes by its SAD per sample and a partial one
by its SAD per counted sample, raised by ``1 / (1 - 2 / sqrt(n))``, so that a
few samples that match by chance do not outweigh a window that matches
everywhere. Reference samples outside the picture repeat the edge and carry
no displacement, so leaving them out keeps the match of a CTU near the edge
from being ruled by the part whose true match lies outside. A partial
candidate whose counted part is flatter than the tile as a whole (activity
per sample below three quarters of the tile's) is not eligible, because a
flat part matches many displacements equally well.

Refinement
^^^^^^^^^^

Three predictors are formed for each searched reference: ``P0 = (4 cbx, 4
cby)``, the coarse best, ``P1``, the first available spatial neighbour, and
``P2``, the co-located vector. The spatial candidates are the 8x8 blocks
around the CTU's in-picture part that HEVC's motion vector prediction names
(section 4.4.2 of the thesis), in the order A0, A1, B0, B1, B2, each for the
same reference:

=====  ==========================================  ===========================
name   block                                       available when
=====  ==========================================  ===========================
A0     below-left of the CTU                       never, in CTU raster order
A1     ``(7, (h - 1) div 8)`` of the left CTU      ``cx > 0``
B0     ``(0, 7)`` of the above-right CTU           ``cy > 0``, ``w = 64`` and
                                                   ``cx + 1 < cols``
B1     ``((w - 1) div 8, 7)`` of the above CTU     ``cy > 0``
B2     ``(7, 7)`` of the above-left CTU            ``cx > 0`` and ``cy > 0``
=====  ==========================================  ===========================

A block's vector is the result of its 8x8 partition.

The fill list is the vectors of the available candidates in that order,
followed by the coarse alternate ``(4 cax, 4 cay)`` when the CTU has one, and
then ``(0, 0)`` twice.

* ``P1`` is the first vector of the fill list, so the first CTU of a picture
  takes the coarse alternate.
* ``P2`` is the co-located vector of the centre block when the co-located
  field is used, and otherwise the second vector of the fill list.

The alternate takes the place of a missing neighbour because near the top and
left picture edges the true window of a CTU is often partial. Off the
4-sample grid such a window can score worse than a whole one that matches by
chance, so the coarse best misses it, while the refinement at full resolution
tells the two apart.

Each predictor is clamped to ``|px| <= RX`` and ``|py| <= RY``. A predictor
equal to an earlier one after clamping is skipped. The searched set ``V`` is
the union of the 49 positions ``p + (ox, oy)``, ``|ox|, |oy| <= 3``, around
each remaining predictor, so positions up to 3 samples past the range occur.

For an 8x8 block at CTU offset ``(8 bx, 8 by)`` that lies inside the
picture::

  SAD8(v) = sum over 0 <= i, j < 8 of
            |S(8 by + i, 8 bx + j) - F(x0 + 8 bx + j + vx, y0 + 8 by + i + vy)|

The SAD of a partition at ``v`` is the sum of ``SAD8(v)`` over its blocks
inside the picture. A partition with no block inside the picture, or of a
reference that is not searched, is invalid. Every valid partition reports the
minimum of its SAD over ``V`` under the tie-break, with its vector. The SAD
fits 22 bits and each vector component 10 bits.

Motion field
^^^^^^^^^^^^

The motion field of a CTU holds, for each 8x8 block and each reference, the
vector of the block's 8x8 partition when it is valid and ``(0, 0)``
otherwise. It is written for every CTU, including CTUs of pictures with no
searched reference and blocks outside the picture.

Temporal classes
----------------

Temporal classes use reference 0. When reference 0 is not searched, and for
every node that is not inside the picture, all three flags are 0.

For a node inside the picture with ``M = (N / 8)^2`` blocks whose 8x8
reference-0 vectors are ``v_k``::

  Dx = sum over k of |M vx_k - sum of vx|
  Dy = sum over k of |M vy_k - sum of vy|

These are ``M^2`` times the mean absolute deviations of section 5.4.1 of the
thesis, so no mean is rounded. With the context's thresholds ``thr_h`` and
``thr_v`` in quarter samples, the node is *temporally homogeneous* when
``4 Dx <= thr_h * M^2`` and ``4 Dy <= thr_v * M^2``. An 8x8 node is always
homogeneous.

The node vector ``vn`` is the reference-0 vector of the node's 2Nx2N
partition. Its neighbours, each with the reference-0 vector of one 8x8 block,
are:

* A1, the block holding sample ``(x0 + ox - 1, y0 + oy + N - 1)``;
* B1, the block holding sample ``(x0 + ox + N - 1, y0 + oy - 1)``;
* col, the co-located block at the node centre ``(ox + N / 2, oy + N / 2)``
  of the same CTU, when the co-located field is used.

A1 and B1 are available when their sample lies inside the picture. Blocks of
the left and above CTUs come from the neighbour snapshot, blocks of the
current CTU from its own results.

* The node is a *skip candidate* when it is temporally homogeneous and at
  least one available neighbour's vector equals ``vn``.
* The node allows *early termination* when it is temporally homogeneous and
  every available neighbour ``u`` has ``4 |vnx - ux| <= thr_h`` and
  ``4 |vny - uy| <= thr_v``. With no neighbour available this holds.

Decision
--------

Inter data is available when at least one reference is searched. A node is
*homogeneous* when its spatial class is flat or homogeneous or it is
temporally homogeneous.

Costs
^^^^^

Each prediction unit (one half of a 2NxN or Nx2N partition, or a whole 2Nx2N
partition) takes the searched reference with the smaller valid SAD, reference
0 on a tie. Its rate is ``2 + bitlen(|vx - ax|) + bitlen(|vy - ay|)`` with
that reference's vector and anchor. A partition type costs

``C = (sum of its units' SADs) + ((lambda * (h + sum of its units' rates)) >> 4)``

with header ``h`` of 1 for 2Nx2N and 3 for 2NxN and Nx2N, and ``lambda`` from
the picture's row of the per-QP table (an unsigned 12.4 fixed-point value).
The leaf cost of a node is the cost of its 2Nx2N when the node is 8x8 or
homogeneous, and otherwise the least cost of its three types (the earlier type
in the order 2Nx2N, 2NxN, Nx2N on a tie). The tree cost of a node is its leaf
cost when it is 8x8 or homogeneous, and otherwise the lesser of its leaf cost
and the sum of its four children's tree costs.

Quadtree walk
^^^^^^^^^^^^^

The walk starts at the 64x64 node and visits nodes in z-order:

1. An outside node is skipped.
2. A node that is not inside is split, as HEVC requires at the picture edge.
3. A homogeneous node is a leaf.
4. A 64x64 node is split.
5. An 8x8 node is a leaf.
6. Without inter data, the node is split.
7. The node is a leaf when its leaf cost is at most the sum of its children's
   tree costs, and is split otherwise.

Every quadtree therefore covers the in-picture part of its CTU exactly once
with CUs of 64 to 8 samples.

Leaf contents
^^^^^^^^^^^^^

Each leaf reports its classes, its intra shortlist and an inter shortlist
mask of partition types:

* without inter data: empty;
* 8x8 leaf, 64x64 leaf or homogeneous leaf: 2Nx2N only;
* any other leaf: every type whose cost ``C`` is at most ``Cmin + (Cmin >>
  3)``, with ``Cmin`` its leaf cost.

With inter data, the leaf also reports for every partition of its size (five
for 16 and above, one for 8x8) the chosen reference, vector and SAD of that
unit, whether or not its type is in the mask. Without inter data these fields
are 0.

True displacement
-----------------

A clip with known global motion is cut from one still picture at known
offsets, so the true displacement of a picture against its reference 0 is the
difference of the two offsets, and it lies inside the search range. The
true-displacement share is taken over the pictures whose reference 0 is
searched, and within them over the 8x8 blocks that

* lie inside the picture,
* have a textured 8x8 node, and
* lie wholly inside the reference picture when moved by the true
  displacement.

A block whose true match lies partly or wholly outside the reference picture
is left out of both counts, because the clamped reference repeats its edge
samples there and the true vector need not give the least SAD. A counted block
reports the true displacement when its reference-0 vector in the motion field
equals it. The share must be at least 98% on every such clip.
