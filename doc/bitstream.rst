.. ============================================================================
.. bitstream.rst
.. Jackstay-CABAC bitstream specification
.. ============================================================================

==================================
Jackstay-CABAC Bitstream Format
==================================

1. Overview
===========

A frame is coded as one frame header, one partition length table and 5 x S
substreams, where S is the frame's slice count (1, 2, 4 or 8). The picture is
divided into 64x64 coding tree units (CTUs) in raster order. CTU row r belongs
to slice r mod S, and each slice is coded as five partitions, each carried in
its own substream by its own binary arithmetic coder. Every syntax element
belongs to exactly one partition. Partitions of one slice are linked by the
descriptors of section 6, and slices by the neighbor properties of section 5.3.

This document decides every disagreement between the encoder, the reference
model and the decoder. All multi-byte fields are little-endian. Bits of a
substream are read most significant bit first within each byte.

2. Frame Layout
===============

2.1 Frame Header
----------------

The frame header occupies the first 64 bytes of the frame. Its fields are
given below. Every reserved bit must be zero.

.. table:: Frame header fields

   ======  =======  ===================================================
   Offset  Bits     Field
   ======  =======  ===================================================
   0       31:0     Magic, 0x4243_4B4A
   4       7:0      Version, 1
   4       9:8      log2 of the slice count S (0 to 3)
   4       15:10    Reserved
   4       22:16    CTU row count R, ceil(height / 64)
   4       31:23    Reserved
   8       15:0     Picture width in luma samples
   8       31:16    Picture height in luma samples
   12      31:0     Context image address, bits 31:0
   16      7:0      Context image address, bits 39:32
   16      31:8     Reserved
   20-63            Reserved
   ======  =======  ===================================================

The width and height must be multiples of 8. The width must lie in 8 to
8192 and must not exceed the decoder's MAX_WIDTH. The height must lie in 8
to 4320. The context image address must be a multiple of 64.

2.2 Partition Length Table
--------------------------

The table starts at byte 64 and holds 5 x S entries of 8 bytes. Entry
5 x s + p describes partition p of slice s. Bits 31:0 of the entry hold the
substream's byte offset from the start of the frame, and bits 63:32 hold its
length L in bytes. A substream with L greater than zero must start at a
multiple of 64 bytes, no lower than 64 + 40 x S, and must end within the
frame's length as given by its descriptor (offset + L no greater than the
frame length, computed without overflow). The offset of a substream with L
equal to zero is ignored. Substreams may be placed in any order and may
overlap. A slice that owns no CTU row (S greater than R) must have L equal to
zero in all five entries.

2.3 Header Checks
-----------------

Every violation of sections 2.1 and 2.2 is a HEADER error, as is a poisoned
beat that holds header or table bytes. A poisoned beat of the header read that
holds neither is ignored. The descriptor's slice count must equal S and the
descriptor's row count must equal R, and R must equal ceil(height / 64). A
frame with a HEADER error produces no records.

3. Arithmetic Coding
====================

3.1 Context State
-----------------

Each context holds two 15-bit probability estimates p0 and p1 of the bin
being 1, in units of 2^-15, and two 4-bit adaptation shifts s0 and s1. The
context image is an array of 256 32-bit words in memory at the header's
context image address. Word w initializes one context: bits 14:0 give the
initial estimate E, bits 19:16 give s0 and bits 23:20 give s1. Other bits are
ignored. At the start of every slice each context of each partition is set to
p0 = p1 = E from its word. Partition p uses the words from its base given
below, and its context index k selects word base + k.

.. table:: Context image layout

   =========  ====  ========
   Partition  Base  Contexts
   =========  ====  ========
   0          0     15
   1          16    7
   2          32    64
   3          96    94
   4          192   15
   =========  ====  ========

3.2 Decoder State
-----------------

The decoder of a partition keeps a 9-bit range R and a 9-bit offset V. It
also keeps the count C of bits consumed from the partition's substream. The
function read_bit returns bit C of the substream and increments C. R always
lies in 256 to 510 and V is always below R.

A partition with L greater than zero is initialized before its first bin in
the slice: R is set to 510 and V to the next 9 bits read. An initial V of 510
or 511 is a SYNTAX error. A partition with L equal to zero is never
initialized.

3.3 Context-Coded Bin
---------------------

A context-coded bin on a context with estimates p0 and p1 is decoded as
follows.

.. code-block:: text

   m     = p0[14:9] + p1[14:9]                  (7 bits, 0 to 126)
   mps   = (m >= 64) ? 1 : 0
   q     = (m >= 64) ? 127 - m : m              (0 to 63)
   rLPS  = (((R >> 3) * (q >> 1)) >> 3) + 4     (4 to 248)
   if V < rLPS:
       bin = 1 - mps ;  R = rLPS
   else:
       bin = mps     ;  V = V - rLPS ;  R = R - rLPS
   while R < 256:
       R = 2 * R ;  V = 2 * V + read_bit()

The least probable symbol takes the bottom rLPS of the range, so the compare
of V with rLPS runs in parallel with the subtraction R - rLPS. For R of 256
or more, rLPS never exceeds R / 2, so an MPS needs at most one
renormalization shift and an LPS at most six.

After the bin is decoded both estimates are updated with their own shift.

.. code-block:: text

   for j in 0, 1:
       if bin == 1:  pj = pj + ((32767 - pj) >> sj)
       else:         pj = pj - (pj >> sj)

The term 32767 - pj is the 15-bit complement of pj, so each update is a
single 15-bit add of a shifted operand. A decoder can compute both possible
updates and their values of m while a bin is being decoded, and select them
with the bin at the end of the cycle.

3.4 Bypass Bin
--------------

A bypass bin is decoded as follows.

.. code-block:: text

   V = 2 * V + read_bit()
   if V >= R:  bin = 1 ;  V = V - R
   else:       bin = 0

Bypass bins that follow each other are decoded in this order, so a group of
up to four can be decoded in one step.

3.5 Terminate Bin
-----------------

A terminate bin is decoded as follows.

.. code-block:: text

   R = R - 2
   if V >= R:  bin = 1                          (no renormalization)
   else:       bin = 0 ;  renormalize as in section 3.3

Each partition with L greater than zero decodes exactly one terminate bin,
after the last syntax element of the slice's last CTU (section 4.4). Its value
must be 1 and C must then satisfy 8 x L - 8 < C <= 8 x L. Any other outcome
is a TERMINATE error at the slice's last CTU. A terminate bin of 0 ends
decoding at once, without the renormalization read, so it is never reported
as OVERRUN or as a poisoned read. A partition with L equal to zero decodes no
terminate bin.

3.6 Encoder Termination
-----------------------

This section is informative. An encoder with a 10-bit low register, the
interval order of section 3.3 (the MPS adds rLPS to low), carry handling by
outstanding bits and suppression of the first output bit ends a partition by
encoding the terminate bin 1 (low = low + R - 2, R = 2), renormalizing (seven
shifts), writing bit 9 of low, and then writing the two bits
((low >> 7) & 3) | 1. The last bit written is then a 1, the number of bits
written equals the decoder's final C, and the substream is padded with zero
bits to a whole byte. Its length L is ceil(C / 8). The smallest nonempty
substream, with no bin before the terminate bin, is 2 bytes long.

3.7 Reading Past the End
------------------------

Any read_bit with C >= 8 x L is an OVERRUN error at the CTU being decoded. A
partition with L equal to zero that has to decode any bin of its syntax
raises OVERRUN at that CTU without reading. A bit whose byte was
returned poisoned by the memory system raises WINDOW or READ (see the
interface specification) at the CTU being decoded, unless the read is already
an OVERRUN.

4. Slice and CTU Structure
==========================

4.1 CTU Order
-------------

The picture of width W and height H holds ceil(W / 64) CTU columns and
R = ceil(H / 64) CTU rows. Slice s owns rows s, s + S, s + 2S and so on, and
decodes them in increasing order, each row from left to right. Every
partition of the slice processes the slice's CTUs in this order. The slice's
last CTU is the last column of its last row.

4.2 Coding Quadtree
-------------------

Each CTU is a 64x64 node of a quadtree whose leaves are coding units (CUs) of
64x64 down to 8x8. A node of size N at picture position (x0, y0) is coded as
follows, starting with N = 64 and depth 0 at the CTU's top-left corner.

.. code-block:: text

   coding_quadtree(x0, y0, N, depth):
       if x0 >= W or y0 >= H:                return          (node outside)
       if N > 8 and x0 + N <= W and y0 + N <= H:
           split = split_cu_flag
       else:
           split = (N > 8)                                    (implicit split)
       if split:
           for (dx, dy) in (0,0), (N/2,0), (0,N/2), (N/2,N/2):
               coding_quadtree(x0 + dx, y0 + dy, N/2, depth + 1)
       else:
           coding_unit(x0, y0, N, depth)

   coding_unit(x0, y0, N, depth):
       cu_skip_flag
       if not cu_skip_flag:  pred_mode_flag                   (1 = intra)

Because W and H are multiples of 8, a node of size 8 is either wholly inside
or wholly outside the picture. An inter CU is a CU with cu_skip_flag 0 and
pred_mode_flag 0. A skip CU is neither inter nor intra.

4.3 Neighbor Properties
-----------------------

Every 8x8 block of the picture has a property of 8 bits: bits 1:0 hold the
depth of the CU that covers it (0 for 64x64 to 3 for 8x8), bit 2 its skip
flag and bit 3 its intra flag, and bits 7:4 are zero. The left neighbor of a
node at (x0, y0) is the block at (x0 - 8, y0) and the above neighbor is the
block at (x0, y0 - 8). A neighbor outside the picture is unavailable and
reads as depth 0, not skip and not intra. Neighbors above the CTU come from
the bottom 8x8 row of the CTU above, which belongs to the previous slice when
S is greater than 1. This is the only dependency between CTU rows.

4.4 Partitions
--------------

The syntax elements are carried as follows.

.. table:: Partition contents

   =========  ====================================  ===========================
   Partition  Content                               Driven by
   =========  ====================================  ===========================
   0          split_cu_flag, cu_skip_flag,          the quadtree and the
              pred_mode_flag                        neighbor properties
   1          merge and motion syntax, intra modes  CUs of partition 0
   2          transform trees, coded-block flags,   CUs of partition 0
              last positions
   3          coded-group flags, significance       coded TUs of partition 2
   4          level flags, remaining levels, signs  coded groups of partition 3
   =========  ====================================  ===========================

Each partition decodes its syntax of a CTU in the order that its driver
produces the CUs, TUs or groups of that CTU. After the slice's last CTU, each
partition with L greater than zero decodes its terminate bin (section 3.5).

5. Syntax
=========

Section 5 uses the following binarizations. All binarizations read bins in
the order given, and a context index k refers to the partition's own bank.

* Flag: one bin.
* TU(cMax): truncated unary. The value v is coded as v bins of 1 followed by
  one bin of 0, and the 0 is omitted when v equals cMax.
* FL(n): n bins, most significant first.
* EGk: Exp-Golomb of order k, all bypass. A prefix of ones ends with a 0, and
  each 1 adds 2^k to the value and then increments k. Then k bins (FL) are
  added. A prefix of more than 15 ones is a SYNTAX error at the sixteenth 1.

5.1 Partition 0: Tree and Modes
-------------------------------

The elements of partition 0, their binarization and their context indices
are given below.

.. table:: Partition 0 syntax

   ==============  =========  ==============================================
   Element         Binarize   Context index
   ==============  =========  ==============================================
   split_cu_flag   Flag       3 x depth + (left depth > depth)
                              + (above depth > depth)              (0 to 8)
   cu_skip_flag    Flag       9 + left skip + above skip           (9 to 11)
   pred_mode_flag  Flag       12 + left intra + above intra        (12 to 14)
   ==============  =========  ==============================================

The neighbors are those of the node being coded. Properties of a CU are set
for all its 8x8 blocks as soon as the CU is decoded, so later nodes of the
same CTU see them.

5.2 Partition 1: Prediction
---------------------------

For each CU, in order, partition 1 decodes the following. At the first CU of
each CTU it first emits the CTU record, and after each CU it emits the CU
record (section 7).

.. code-block:: text

   if skip:
       merge_idx
   else if inter:
       merge_flag
       if merge_flag:  merge_idx
       else:           mvd_coding ; mvp_flag
   else (intra):
       mpm_flag
       if mpm_flag:    mpm_idx
       else:           rem_intra_mode
       chroma_mode

   mvd_coding:
       greater0_x ; greater0_y
       if greater0_x:  greater1_x
       if greater0_y:  greater1_y
       if greater0_x:  { if greater1_x: minus2_x }  sign_x
       if greater0_y:  { if greater1_y: minus2_y }  sign_y

The binarization and context index of each element of partition 1 are
given below.

.. table:: Partition 1 syntax

   ==============  ==========  ==============================================
   Element         Binarize    Context index
   ==============  ==========  ==============================================
   merge_flag      Flag        0
   merge_idx       TU(4)       first bin 1, others bypass
   mvp_flag        Flag        2
   greater0_x/y    Flag        3 (both components)
   greater1_x/y    Flag        4 (both components)
   minus2_x/y      EG1         bypass
   sign_x/y        Flag        bypass (1 is negative)
   mpm_flag        Flag        5
   mpm_idx         TU(2)       bypass
   rem_intra_mode  FL(5)       bypass
   chroma_mode     see below   first bin 6, others bypass
   ==============  ==========  ==============================================

The absolute motion vector difference of a component is 0 when greater0 is
0, 1 when greater1 is 0, and minus2 + 2 otherwise. An absolute value above
32767 is a SYNTAX error at the last bin of minus2. chroma_mode is coded as a
first bin of 0 for mode 4, or a first bin of 1 followed by FL(2) for modes 0
to 3.

5.3 Partition 2: Transform Tree and Last Position
-------------------------------------------------

For each CU that is not a skip CU, in order, partition 2 decodes the
following. Sizes are in luma samples. Chroma is 4:2:0, so a CU of size N has
one Cb and one Cr transform unit (TU) of size N / 2.

.. code-block:: text

   if inter:
       root_cbf
       if not root_cbf:  done
   if N == 64:  transform_tree(each 32x32 quadrant in z order, depth 1)
   else:        transform_tree(the CU, depth 0)
   cbf_cb ; cbf_cr
   if cbf_cb:   last_position(Cb, N / 2) ; emit the Cb TU
   if cbf_cr:   last_position(Cr, N / 2) ; emit the Cr TU

   transform_tree(node of size T, depth):
       if T > 4:  split = split_transform_flag
       else:      split = 0
       if split:  transform_tree(each quadrant in z order, depth + 1)
       else:
           cbf_luma
           if cbf_luma:  last_position(luma, T) ; emit the luma TU

   last_position(component, T):
       prefix_x ; prefix_y ; suffix_x ; suffix_y

The binarization and context index of each element of partition 2 are
given below.

.. table:: Partition 2 syntax

   ====================  ============  ========================================
   Element               Binarize      Context index
   ====================  ============  ========================================
   root_cbf              Flag          0
   split_transform_flag  Flag          1 + log2(T) - 3                (1 to 3)
   cbf_luma              Flag          4 + (depth == 0)               (4, 5)
   cbf_cb                Flag          6
   cbf_cr                Flag          7
   prefix_x              TU(log2 T)    base + offset(T) + bin index
   prefix_y              TU(log2 T)    base + offset(T) + bin index
   suffix_x/y            FL            bypass
   ====================  ============  ========================================

The base of prefix_x is 8 for luma and 36 for chroma, and of prefix_y 22 for
luma and 50 for chroma. The offset is 0, 2, 5 and 9 for T of 4, 8, 16 and
32. A prefix g gives the coordinate g when g is below 2. Otherwise the suffix
holds g - 1 bins, and the coordinate is 2^(g - 1) plus the suffix. The last
position (last_x, last_y) is the position of the last significant
coefficient in the scan of section 5.4, with x the column.

5.4 Scans
---------

Coefficients of a T x T TU are grouped in 4x4 coefficient groups. Groups are
visited in the up-right diagonal order of the (T / 4) x (T / 4) grid, and the
16 positions of a group in the up-right diagonal order of a 4x4 grid. The
up-right diagonal order of an n x n grid lists, for d from 0 to 2n - 2, the
positions (x, y) with x + y = d, y running from min(d, n - 1) down to
max(0, d - n + 1). It starts (0,0), (0,1), (1,0), (0,2), (1,1), (2,0). The
scan position of a coefficient in group g at position i of that group is
16 g + i. Decoding runs backwards from the last position.

5.5 Partition 3: Significance
-----------------------------

For each coded TU, in order, with the last position in group Gl at position
Pl of that group, partition 3 decodes the following.

.. code-block:: text

   for g from Gl down to 0:
       (gx, gy) = position of group g
       nbr = coded(gx + 1, gy) or coded(gx, gy + 1)     (0 outside the TU)
       if g == Gl or g == 0:  coded(gx, gy) = 1
       else:                  coded(gx, gy) = coded_group_flag
       if coded(gx, gy):
           map = 0
           if g == Gl:  map[Pl] = 1 ;  first = Pl - 1
           else:        first = 15
           for i from first down to 0:
               map[i] = sig_flag(i)
           if g != Gl and g != 0 and map == 0:  SYNTAX error
           pass (g, map) to partition 4

The two elements of partition 3 are binarized and given contexts as below.

.. table:: Partition 3 syntax

   ================  ======  ==================================================
   Element           Binar.  Context index
   ================  ======  ==================================================
   coded_group_flag  Flag    2 x chroma + nbr                          (0 to 3)
   sig_flag          Flag    4 + 18 x set + 6 x region + 3 x nbr + min(cnt, 2)
   ================  ======  ==================================================

For sig_flag at position i = (x, y) of its group, cnt is the number of
significant positions among (x + 2, y), (x, y + 2) and (x + 1, y + 1) of the
same group's map as decoded so far, positions outside the group counting 0.
These positions all lie two diagonals above (x, y), so the context of a
significance bin never depends on the bin decoded just before it. The region
is 0 in group 0 when x + y < 2, 1 elsewhere in group 0, and 2 in every other
group. The set is 0 for a luma 4x4 TU, 1 for luma 8x8, 2 for luma 16x16 and
32x32, 3 for a chroma 4x4 TU and 4 for larger chroma TUs. chroma is 1 for Cb
and Cr. The SYNTAX error in the code above is located at the last sig_flag of
the group. A 4x4 TU has a single group, so sets 0 and 3 never use region 2
or nbr = 1, and the contexts 7 to 9, 13 to 21, 61 to 63 and 67 to 75 are
never selected. They keep their places in the image.

5.6 Partition 4: Levels and Signs
---------------------------------

For each group (g, map) passed by partition 3, partition 4 takes the n
significant positions of the map in decreasing position order c0 to cn-1
and decodes the following.

.. code-block:: text

   for j from 0 to min(n, 8) - 1:  greater1[j]
   first = lowest j below 8 with greater1[j] == 1, if any
   if first exists:                greater2
   for j from 0 to n - 1:          sign[j]
   k = 0
   for j from 0 to n - 1:
       if j >= 8:                          base = 1 ; coded = yes
       else if greater1[j] == 0:           level = 1 ; coded = no
       else if j != first:                 base = 2 ; coded = yes
       else if greater2 == 0:              level = 2 ; coded = no
       else:                               base = 3 ; coded = yes
       if coded:
           level = base + remaining(k)
           if level > 32767:  SYNTAX error
           if level > 3 x 2^k:  k = min(k + 1, 4)
       coefficient cj = sign[j] ? -level : level

   remaining(k):
       u = number of leading 1 bins, reading at most four bins
       if u < 4:  value = u x 2^k + FL(k)
       else:      value = 4 x 2^k + EG(k + 1)

The binarization and context index of each element of partition 4 are
given below.

.. table:: Partition 4 syntax

   ==========  ==========  ================================================
   Element     Binarize    Context index
   ==========  ==========  ================================================
   greater1    Flag        4 x set + min(j, 3)                     (0 to 11)
   greater2    Flag        12 + set                                (12 to 14)
   sign        Flag        bypass (1 is negative)
   remaining   see above   bypass
   ==========  ==========  ================================================

The set is 0 for a luma group 0, 1 for other luma groups and 2 for chroma.
A SYNTAX error of a level is located at the last bin of its remaining value.
The unary part of remaining reads a 0 bin only when u is below 4, so a value
of 4 x 2^k or more starts with four 1 bins followed directly by the EG(k + 1)
prefix.

6. Data Between Partitions and Rows
===================================

The partitions of a slice exchange only the data below. A decoder may run
them concurrently on different CTUs, subject to these dependencies.

.. table:: Data crossing partitions

   ===============  ========  =================================================
   Item             From, to  Content
   ===============  ========  =================================================
   CU descriptor    0 to 1,   position of the CU in the CTU (8x8 units), size,
                    0 to 2    skip and intra flags, last CU of the CTU
   TU descriptor    2 to 3,   the TU record (component, size, position, last
                    3 to 4    position)
   group            3 to 4    group index and its 16-bit significance map,
                              for every coded group, group 0 included
   end of CTU       2 to 3,   marks the end of each CTU, also of a CTU with no
                    3 to 4    coded TU
   ===============  ========  =================================================

Between CTU rows only the neighbor properties of section 4.3 cross, 8 bits
for each 8x8 column of the row above.

7. Records
==========

7.1 Record Order
----------------

The decoder's output for a CTU is a sequence of 64-bit records: the CTU
record, the CU records in quadtree order, then for each coded TU in the order
of section 5.3 its TU record followed by its run-level records in decreasing
scan position. Bits 63:60 of a record give its type. All fields not listed
are zero, and signed fields are two's complement.

7.2 Record Layouts
------------------

The CTU record has type 1. Bits 59:53 hold the CTU row and bits 52:46 the
CTU column.

The CU record has type 2 and the following fields.

.. table:: CU record fields

   =======  ============================================================
   Bits     Field
   =======  ============================================================
   59:57    x of the CU in the CTU, in 8-sample units
   56:54    y of the CU in the CTU, in 8-sample units
   53:52    size, log2(N) - 3
   51       skip
   50       intra
   49       merge_flag (1 for a skip CU)
   48:46    merge_idx (skip and merged inter CUs)
   45       mvp_flag (inter CUs that are not merged)
   44:29    motion vector difference x, signed
   28:13    motion vector difference y, signed
   12       mpm_flag (intra)
   11:10    mpm_idx (intra with mpm_flag 1)
   9:5      rem_intra_mode (intra with mpm_flag 0)
   4:2      chroma_mode (intra)
   =======  ============================================================

The TU record has type 3 and the following fields.

.. table:: TU record fields

   =======  ============================================================
   Bits     Field
   =======  ============================================================
   59:58    component (0 luma, 1 Cb, 2 Cr)
   57:56    size, log2(T) - 2
   55:52    x of the TU in the CTU, in 4-sample units of its component
   51:48    y of the TU in the CTU, in 4-sample units of its component
   47:43    last_x
   42:38    last_y
   =======  ============================================================

The run-level record has type 4. Bits 58:49 hold the scan position of the
coefficient, bits 48:39 the run of zero coefficients between it and the
previous run-level record of the TU (0 for the TU's first record, which is at
the last position), and bits 38:23 the level, signed and nonzero.

8. Errors
=========

8.1 Status Codes
----------------

The stream errors, their codes and their locations are given below. The
interface specification adds the codes that come from descriptors, memory
and the watchdog (DESC 1, WRITE 10, WATCHDOG 11).

.. table:: Stream errors

   ===========  ====  =========================================  ============
   Status       Code  Cause                                      Location
   ===========  ====  =========================================  ============
   HEADER       2     section 2.3                                frame
   WINDOW       3     a consumed bit, or the context image, was  CTU,
                      refused by the channel window              partition
   READ         4     a consumed bit, or the context image,      CTU,
                      returned SLVERR or DECERR                  partition
   SYNTAX       5     initial offset of 510 or 511, an EG        CTU,
                      prefix of more than 15 ones, an absolute   partition
                      motion vector difference or a level above
                      32767, or a coded group with no
                      significant coefficient
   OVERRUN      6     section 3.7                                CTU,
                                                                 partition
   TERMINATE    7     section 3.5                                last CTU of
                                                                 the slice
   BINCAP       8     a partition decodes more bins in one CTU   CTU,
                      than the channel's bin cap                 partition
   BUDGET       9     a slice's records up to and including the  CTU, slice
                      CTU exceed the slice's region
   ===========  ====  =========================================  ============

Every bin counts toward the bin cap (context, bypass and terminate bins, not
the initialization). Bin number cap + 1 of a partition in a CTU raises BINCAP
before it is decoded, so a partition's error in a CTU is always the first in
its own bin order. BINCAP also comes before the OVERRUN of a partition with L
equal to zero. An error in the context image (any of its 64-byte reads
refused by the window gives WINDOW, else any poisoned beat gives READ) is
located at CTU (0, 0), partition 0, and comes before every stream error. The
initialization of a partition belongs to the slice's first CTU.

8.2 Result of a Bad Frame
-------------------------

A frame's result is defined as if the frame were decoded CTU by CTU in
raster order and stopped at the first erroneous CTU. Errors are ordered by
CTU row, then CTU column, then rank, where the rank of a partition error is
its partition index and the rank of BUDGET is 5. The first error gives the
frame's status and location. Each slice's output then holds the records of
all its CTUs that precede the erroneous CTU in raster order, and nothing of
the erroneous CTU or later ones. A HEADER error gives no records in any
slice.

The committed byte count of a slice is 8 times its number of output records,
and its committed CTU count is the number of its CTUs in the output. For a
frame without error the output holds every record of every CTU, and the
status is OK.
