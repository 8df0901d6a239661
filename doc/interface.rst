.. ============================================================================
.. interface.rst
.. Jackstay-CABAC port and register specification
.. ============================================================================

==========================================
Jackstay-CABAC Interface Specification
==========================================

1. Design
=========

Jackstay-CABAC decodes frames coded as in the Jackstay-CABAC Bitstream Format
for up to sixteen channels. Host software places frames, context images and
32-byte descriptors in memory, rings a channel's doorbell, and later reads one
completion entry and the decoded records of each frame from the channel's
output ring. The block reads and writes memory through one AXI4 manager port,
is configured through one AXI4-Lite subordinate port, and signals completions
on one level interrupt.

A frame of S slices (1, 2, 4 or 8) runs on an aligned gang of S slice engines.
Frames of one channel can run on several gangs at once and can finish in any
order, but they become visible to the host in descriptor order.

This document is the reference for everything seen at the ports of jk_cabac.
The Jackstay-CABAC Bitstream Format decides the content of frames and records
and the stream error codes.

2. Parameters and Ports
=======================

2.1 Parameters
--------------

The parameters of jk_cabac are listed below. The largest gang G is the
largest power of two not above NUM_ENGINES.

.. table:: Parameters

   ============  ============  =======  ========================================
   Parameter     Range         Default  Meaning
   ============  ============  =======  ========================================
   NUM_ENGINES   1 to 8        8        slice engines, and so the largest gang G
   NUM_CHANNELS  1 to 16       16       channels, each with a register page
   MAX_WIDTH     1920 to 8192  8192     widest picture, in luma samples
   ============  ============  =======  ========================================

A gang is placed only on an aligned block that lies wholly below
NUM_ENGINES. In a build whose NUM_ENGINES is not a power of two, the engines
above G therefore take only narrower gangs. With NUM_ENGINES = 6, for example,
4-slice gangs run on engines 0 to 3, 2-slice gangs at engines 0, 2 and 4, and
1-slice frames on any engine.

2.2 Ports
---------

The ports of jk_cabac are listed below. Every port is synchronous to clk.
Directions are seen from the block.

.. table:: Ports of jk_cabac

   ===================  =====  =====  =========================================
   Port                 Dir    Width  Description
   ===================  =====  =====  =========================================
   clk                  in     1      clock, 533 MHz
   rst_n                in     1      synchronous reset, active low
   s_axil_awvalid       in     1      register write address valid
   s_axil_awready       out    1      register write address ready
   s_axil_awaddr        in     12     register write byte address
   s_axil_awprot        in     3      ignored
   s_axil_wvalid        in     1      register write data valid
   s_axil_wready        out    1      register write data ready
   s_axil_wdata         in     32     register write data
   s_axil_wstrb         in     4      ignored, every write is a whole word
   s_axil_bvalid        out    1      write response valid
   s_axil_bready        in     1      write response ready
   s_axil_bresp         out    2      OKAY, or SLVERR for an unmapped address
   s_axil_arvalid       in     1      register read address valid
   s_axil_arready       out    1      register read address ready
   s_axil_araddr        in     12     register read byte address
   s_axil_arprot        in     3      ignored
   s_axil_rvalid        out    1      read data valid
   s_axil_rready        in     1      read data ready
   s_axil_rdata         out    32     read data
   s_axil_rresp         out    2      OKAY, or SLVERR for an unmapped address
   m_axi_arvalid        out    1      read address valid
   m_axi_arready        in     1      read address ready
   m_axi_arid           out    4      read ID
   m_axi_araddr         out    40     read byte address
   m_axi_arlen          out    8      0 or 1 (one or two beats)
   m_axi_arsize         out    3      5 (32 bytes)
   m_axi_arburst        out    2      1 (INCR)
   m_axi_arcache        out    4      4'b0011 (normal, non-cacheable, bufferable)
   m_axi_arprot         out    3      3'b000
   m_axi_rvalid         in     1      read data valid
   m_axi_rready         out    1      read data ready, high while the port is
                                      open (section 3.1)
   m_axi_rid            in     4      read data ID
   m_axi_rdata          in     256    read data, byte i at bits 8i+7:8i
   m_axi_rresp          in     2      SLVERR and DECERR poison the beat
   m_axi_rlast          in     1      last beat of a read
   m_axi_awvalid        out    1      write address valid
   m_axi_awready        in     1      write address ready
   m_axi_awid           out    4      write ID (section 4.2)
   m_axi_awaddr         out    40     write byte address
   m_axi_awlen          out    8      0 or 1 (one or two beats)
   m_axi_awsize         out    3      5 (32 bytes)
   m_axi_awburst        out    2      1 (INCR)
   m_axi_awcache        out    4      4'b0011
   m_axi_awprot         out    3      3'b000
   m_axi_wvalid         out    1      write data valid
   m_axi_wready         in     1      write data ready
   m_axi_wdata          out    256    write data, byte i at bits 8i+7:8i
   m_axi_wstrb          out    32     write strobes, bit i for byte i
   m_axi_wlast          out    1      last beat of a write
   m_axi_bvalid         in     1      write response valid
   m_axi_bready         out    1      write response ready
   m_axi_bid            in     4      write response ID
   m_axi_bresp          in     2      SLVERR and DECERR fail the write
   irq                  out    1      level interrupt (section 5.6)
   ===================  =====  =====  =========================================

The AXI4 signals that are not listed (lock, QoS, region, user) are not
driven by the block. The integrator ties them to their defaults.

3. Clock and Reset
==================

The block has one clock domain. Every flip-flop is clocked by clk, and rst_n
is sampled on the rising edge of clk.

While the block is in reset, every channel is disabled, every engine is free,
and all control state returns to the reset values of section 5. RAM contents
are not cleared. Every RAM word is written before it is read, and the valid
bits and pointers that qualify it are control state, so a RAM never gives
stale data after reset.

3.1 Reset Timing
----------------

rst_n is sampled by one register, and every unit takes its reset from a copy
of that register, so the units enter and leave reset two edges after rst_n.
The handshake outputs of both ports are gated by the first register and by
the copy of the unit behind the port. The gated outputs are s_axil_awready,
s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_axi_arvalid,
m_axi_awvalid, m_axi_wvalid, m_axi_rready and m_axi_bready. A port is closed
when all of its gated outputs are low.

The table below gives the reset timing. Edge E is the first rising edge of
clk that samples rst_n low, and edge R is the first later edge that samples
it high. For the shortest pulse, R is E + 1. Edges are counted on clk.

.. table:: Reset timing

   ==================================  ========================================
   Event                               Edge or cycle
   ==================================  ========================================
   shortest reset pulse                rst_n low at one rising edge
   last handshake before reset         can complete at E
   ports closed                        from the cycle after E to the cycle
                                       after R, both included
   control state of every unit reset   at each edge from E + 2 to R + 1
   irq low                             from the cycle after E + 2
   first handshake after reset         can complete at R + 2
   ==================================  ========================================

A port closes in the cycle after E whatever the pulse width, so no handshake
completes at any edge from E + 1 to R + 1. In the cycle after R + 1,
s_axil_awready, s_axil_wready, s_axil_arready and m_axi_rready are high, so a
register read and a register write offered while rst_n rises are both taken
at R + 2. m_axi_rready is high whenever the memory port is open.

3.2 Transfers Across a Reset
----------------------------

A transfer that is in flight across a reset can be neither completed nor
retried. The integrator must therefore reset the AXI4-Lite manager that drives
the register port, the interconnect and the memory subordinates from the same
rst_n as the block, so that they sample it low at the same edge E. A
handshake at E is seen by both sides and discarded by both resets. A write
response or read beat that arrives after reset for a transfer issued before
it is outside this specification.

A transfer that a reset finds half done is dropped as follows.

.. table:: Transfers cut by a reset

   ==============================  ============================================
   Transfer                        Outcome
   ==============================  ============================================
   AXI4 read, address taken        beats not taken by E are not taken, and the
                                   block discards the read at E + 2
   AXI4 write burst, part sent     the remaining beats are not sent, and the
                                   bytes of the whole burst hold either old or
                                   new data in memory
   AXI4 write, response pending    the response is not taken, and the block
                                   discards the write at E + 2
   register write, address or      the missing half is not taken and the
   data taken                      write is not performed
   register write or read,         the response is withdrawn in the cycle
   response offered                after E and is not offered again
   ==============================  ============================================

4. Memory Interface
===================

4.1 Reads
---------

Reads are either one beat of 32 bytes at a 32-byte aligned address, or two
beats of 32 bytes at a 64-byte aligned address. At most 32 reads are
outstanding, and at most two of them share an ID. Read data of different IDs
can return in any order and interleaved. Beats of one ID must return in
request order, as AXI4 requires. m_axi_rready is high whenever the port is
open (section 3.1).

A beat returned with SLVERR or DECERR is poisoned. Every read is checked
against the window of its channel before it is issued (section 5.4). A read
outside the window is not issued, and its data is delivered inside the block
as poisoned.

4.2 Writes
----------

Record and completion writes are combined into 64-byte lines. A whole line is
written as one burst of two beats at a 64-byte aligned address with every
strobe set. A line that is only partly written is sent as single beats
(m_axi_awlen 0), one for each 32-byte half that holds written bytes, with
m_axi_wstrb marking exactly the bytes written.

Records and save writes (section 10.8) of engine e use m_axi_awid e.
Completion entries use m_axi_awid NUM_ENGINES. A write response of SLVERR or
DECERR fails the write. Every write is checked against the window of its
channel and a write outside it is not issued and counts as failed.

The completion entry of a frame is written only after every record write of
the frame has received its write response, and the frame becomes visible
(section 7.4) only after the completion entry's write response.

5. Registers
============

5.1 Register Map
----------------

The register space is 4 KB. The global page is at offset 0x000 and the page of
channel c is at 0x100 + 0x80 x c. Registers are 32 bits wide at word-aligned
offsets, and address bits 1:0 are ignored.

The register port handles one write and one read at a time, each through to
its response. An access to an address outside the map (a global offset above
0x020, a channel offset above 0x06C, a channel page at or above NUM_CHANNELS,
or an offset at or above 0x100 + 0x80 x NUM_CHANNELS) gets SLVERR. Such a read
returns zero and such a write changes nothing. A write to a read-only register
gets OKAY and changes nothing.

The access types used below are as follows.

.. table:: Access types

   ======  ==================================================================
   Access  Meaning
   ======  ==================================================================
   RO      read only, writes ignored
   RW      read and write
   W1C     read, and writing 1 to a bit clears it
   CFG     channel configuration: read and write, but a write is taken only
           while the channel is disabled and idle (section 5.4)
   ======  ==================================================================

5.2 Global Page
---------------

The global page holds the registers below. Bits not listed read as zero and
are ignored on write, so CONTROL bits 31:1 read as zero.

.. table:: Global registers

   ======  =================  ======  ===========  ==================================
   Offset  Name               Access  Reset        Fields
   ======  =================  ======  ===========  ==================================
   0x000   ID                 RO      0x4A4B4342   identification
   0x004   VERSION            RO      0x00010000   interface version 1.0
   0x008   PARAMS             RO      parameters   3:0 NUM_ENGINES, 12:8
                                                   NUM_CHANNELS, 29:16 MAX_WIDTH
   0x00C   CONTROL            RW      0x00000000   0 RUN
   0x010   IRQ_STATUS         W1C     0x00000000   15:0 COMPLETE of channel 0 to
                                                   15, 31:16 ERROR of channel 0
                                                   to 15
   0x014   IRQ_ENABLE         RW      0x00000000   as IRQ_STATUS
   0x018   WATCHDOG_LIMIT     RW      0x00010000   31:0 limit in cycles
   0x01C   ENGINE_BUSY        RO      0x00000000   7:0 engine e owned by a gang
   0x020   PREEMPT_THRESHOLD  RW      0x00100000   31:0 threshold T in engine-cycles
   ======  =================  ======  ===========  ==================================

PARAMS reads 0x20001008 in the default build. Frames are admitted and
resumed only while CONTROL.RUN is 1. Clearing RUN stops admission and
resumes, and lets every running frame finish or complete a suspension that
was requested (section 10.11). Descriptor fetches go on while RUN is 0.

PREEMPT_THRESHOLD holds the threshold T of the suspension policy (section
10.9), an unsigned count of engine-cycles. A write applies from the next
cycle. The reset value and its basis are given in section 10.13.

WATCHDOG_LIMIT is given to each engine of a gang when its frame starts. An
engine fires its dependency watchdog when it has had work and no engine of its
gang has made progress for the limit plus two consecutive cycles, because the
progress of the gang reaches each engine through two registers. An engine makes
progress in a cycle in which it decodes a bin, completes or commits a CTU,
takes or passes a record or a neighbor property, or receives read data. A
slice that waits for the rows of the slices above it therefore does not count
while those slices decode. A limit of zero disables the watchdog.

Bits of IRQ_STATUS and IRQ_ENABLE for channels at or above NUM_CHANNELS read
as zero. ENGINE_BUSY bits at or above NUM_ENGINES read as zero.

5.3 Channel Page
----------------

Each channel page holds the registers below. Offsets are from the page base.
Bits not listed read as zero and are ignored on write.

.. table:: Channel registers

   ======  ==============  ======  ==========  ===================================
   Offset  Name            Access  Reset       Fields
   ======  ==============  ======  ==========  ===================================
   0x00    CONTROL         RW      0x00000000  0 ENABLE, 1 PREEMPT
   0x04    STATUS          RO/W1C  0x00000004  0 ENABLED, 1 BUSY, 2 IDLE,
                                               3 STOPPED (RO), 8 LOCKED,
                                               9 REFUSED, 10 WRITE_FAILED (W1C)
   0x08    WEIGHT          CFG     0x00000001  7:0 weight
   0x0C    BIN_CAP         CFG     0x000FFFFF  19:0 bins per partition per CTU
   0x10    WINDOW_BASE     CFG     0x00000000  27:0 first 4 KB granule (address
                                               bits 39:12)
   0x14    WINDOW_LIMIT    CFG     0x00000000  27:0 last 4 KB granule, inclusive
   0x18    DESC_BASE_LO    CFG     0x00000000  31:5 descriptor ring address bits
                                               31:5, bits 4:0 read as zero
   0x1C    DESC_BASE_HI    CFG     0x00000000  7:0 address bits 39:32
   0x20    DESC_SIZE       CFG     0x00000000  3:0 log2 of ring entries, n
   0x24    DESC_PRODUCER   RW      0x00000000  15:0 producer index (doorbell)
   0x28    DESC_CONSUMER   CFG     0x00000000  15:0 consumer index
   0x2C    OUT_BASE_LO     CFG     0x00000000  31:6 output ring address bits
                                               31:6, bits 5:0 read as zero
   0x30    OUT_BASE_HI     CFG     0x00000000  7:0 address bits 39:32
   0x34    OUT_SIZE        CFG     0x0000000C  4:0 log2 of ring bytes, m
   0x38    OUT_CONSUMER    RW      0x00000000  31:0 consumer index (doorbell)
   0x3C    OUT_PRODUCER    CFG     0x00000000  31:0 producer index
   0x40    FRAMES_LO       RO      0x00000000  retired frames, bits 31:0
   0x44    FRAMES_HI       RO      0x00000000  bits 63:32 (latched)
   0x48    FAILED_LO       RO      0x00000000  retired frames with a status
                                               other than OK, bits 31:0
   0x4C    FAILED_HI       RO      0x00000000  bits 63:32 (latched)
   0x50    BINS_LO         RO      0x00000000  decoded bins, bits 31:0
   0x54    BINS_HI         RO      0x00000000  bits 63:32 (latched)
   0x58    CYCLES_LO       RO      0x00000000  engine-cycles, bits 31:0
   0x5C    CYCLES_HI       RO      0x00000000  bits 63:32 (latched)
   0x60    LAST_TAG        RO      0x00000000  tag of the last reported frame
   0x64    LAST_STATUS     RO      0x00000000  status word of that frame
   0x68    SAVE_BASE       CFG     0x00000000  27:0 first 4 KB granule of the save
                                               area (address bits 39:12)
   0x6C    SUSPENDS        RO      0x00000000  31:0 completed suspensions
   ======  ==============  ======  ==========  ===================================

The STATUS bits mean the following.

.. table:: Channel STATUS bits

   ===  ============  ==========================================================
   Bit  Name          Set when
   ===  ============  ==========================================================
   0    ENABLED       CONTROL.ENABLE is 1
   1    BUSY          the channel has a descriptor fetch in flight, a fetched
                      descriptor in its slots, or a frame not yet visible or
                      discarded
   2    IDLE          neither ENABLED nor BUSY
   3    STOPPED       a completion write failed (section 10.7), until the
                      channel is idle again
   8    LOCKED        a CFG write was ignored because the channel was enabled
                      or busy
   9    REFUSED       a write of CONTROL was refused (section 5.4)
   10   WRITE_FAILED  a completion write of the channel failed for good
   ===  ============  ==========================================================

DESC_CONSUMER and OUT_PRODUCER are advanced by the block. They are CFG
registers so that software can set both rings' positions while the channel is
disabled and idle. A write of OUT_PRODUCER also sets the point from which the
next reservation is made.

LAST_TAG and LAST_STATUS hold the tag and status word (section 8) of the frame
of the channel that last became visible or whose completion write last failed
for good (section 10.7), whichever happened later. An older frame made
visible after the failure therefore replaces the failed one. When both
happen in the same cycle, the failed frame is shown.

FRAMES counts frames that retired, that is frames whose completion entry write
ended, successfully or not. FAILED counts those of them whose status is not
OK, WRITE included. BINS adds, every cycle, the bins decoded by every engine
running a frame of the channel. CYCLES adds, every cycle, the number of
engines that belong to gangs running frames of the channel, which are the
ENGINE_BUSY bits of those gangs. A gang's bits are set from the cycle after
its admission or resume until the cycle in which it is freed. At a frame end
that is the fifth cycle after the write response of the frame's completion
entry (its last attempt), and ENGINE_BUSY shows the engines free from the next
cycle. The admission comes before the gang's header reads, but the wait from
it to their addresses at the port depends on the read arbitration and on
m_axi_arready, and is free. SUSPENDS counts the channel's completed
suspensions (section 10.9). It is a 32-bit count that wraps at 2^32, and a
read of it leaves the high-word latch (section 5.5) unchanged. The counters
are cleared only by reset.

5.4 Configuration and Enable
----------------------------

A CFG register can be written only while the channel is disabled
(CONTROL.ENABLE 0) and not busy (STATUS.BUSY 0). A CFG write at any other
time is ignored, gets OKAY, and sets STATUS.LOCKED. DESC_PRODUCER,
OUT_CONSUMER, CONTROL, STATUS and the global registers are never locked.

A write of CONTROL with ENABLE = 1 to a disabled channel checks the
channel's configuration. When every check below holds, ENABLE and PREEMPT
take the written values. Otherwise neither bit changes, so ENABLE stays 0
and PREEMPT keeps its value, and STATUS.REFUSED is set. The checks are:

* WINDOW_BASE is not above WINDOW_LIMIT;
* the descriptor ring, bytes DESC_BASE to DESC_BASE + 32 x 2^n - 1, lies
  inside the window;
* OUT_SIZE is 12 to 31;
* the output ring, bytes OUT_BASE to OUT_BASE + 2^m - 1, lies inside the
  window;
* STATUS.STOPPED is 0;
* when the written PREEMPT is 1, the save area lies inside the window.

A byte address A lies inside the window when WINDOW_BASE x 4096 <= A <=
WINDOW_LIMIT x 4096 + 4095. A range lies inside when its first and last bytes
do and its end does not pass 2^40. The save area is the three 4 KB granules
SAVE_BASE to SAVE_BASE + 2 (section 10.10). It lies inside the window when
WINDOW_BASE <= SAVE_BASE and SAVE_BASE + 2 <= WINDOW_LIMIT, so its end never
passes 2^40. The checks use the register values at the time of the write.

A write of CONTROL with ENABLE = 1 to an enabled channel leaves ENABLE at 1,
and PREEMPT takes the written bit. A change of PREEMPT from 0 to 1 is taken
only when the save-area check holds. Otherwise PREEMPT stays 0 and
STATUS.REFUSED is set. The CFG registers cannot change while the channel is
enabled, so the save area of an enabled channel with PREEMPT set always lies
inside its window.

A write of CONTROL with ENABLE = 0 disables the channel (section 10.6) and
sets PREEMPT to the written bit without a check. Only frames of an enabled
channel qualify for suspension (section 10.9), so such a PREEMPT bit allows
no suspension.

5.5 Doorbells and Counters
--------------------------

Software writes DESC_PRODUCER after it has written descriptors, and
OUT_CONSUMER after it has read frames from the output ring. Both are taken at
any time and in any state. The block reads them only to decide on its next
fetch or admission.

A 64-bit counter is read low word first. A read of any counter's LO register
returns its bits 31:0 and loads the channel's high-word latch with bits 63:32
of the same counter in the same cycle. A read of any counter's HI register
returns the latch. Software must therefore read LO and then HI of the same
counter, with no read of another counter of that channel in between. The
latch resets to zero.

5.6 Interrupt
-------------

irq is high while any bit of IRQ_STATUS is set together with its bit in
IRQ_ENABLE. It is a registered output and follows a change of IRQ_STATUS or
IRQ_ENABLE one cycle later.

IRQ_STATUS.COMPLETE of channel c is set when the block advances the channel's
OUT_PRODUCER. A software write of OUT_PRODUCER does not set it.
IRQ_STATUS.ERROR of channel c is set when a frame with a status other than OK
becomes visible, and when a completion write of the channel fails for good.
Writing 1 to a bit clears it. When the block sets a bit in the same cycle as
software clears it, the bit stays set.

6. Descriptors
==============

6.1 Descriptor Ring
-------------------

The descriptor ring of a channel holds 2^n entries of 32 bytes at DESC_BASE,
with n in DESC_SIZE (0 to 15). The producer and consumer indices are
free-running 16-bit counts that wrap at 2^16. Entry i lies at DESC_BASE +
32 x (i mod 2^n). The ring holds descriptors from the consumer index up to,
not including, the producer index. Software must keep the producer index no
more than 2^n ahead of the consumer index and must never move it back, except
while the channel is disabled and idle (section 10.7).

The block holds at most two fetched descriptors per channel, in the channel's
head slot and next slot. The head slot always holds the descriptor at the
consumer index and the next slot the one after it. A descriptor is fetched
for an empty slot as soon as the channel is enabled and the ring holds it.
When the head frame is admitted (section 10.1), DESC frames included, the
consumer index advances by one and the next descriptor becomes the head.

6.2 Descriptor Layout
---------------------

A descriptor is eight little-endian 32-bit words, given below. Reserved bits
and words are ignored and should be written as zero.

.. table:: Descriptor words

   ====  =======  ===========================================================
   Word  Bits     Field
   ====  =======  ===========================================================
   0     31:0     bitstream address, bits 31:0 (64-byte aligned)
   1     7:0      bitstream address, bits 39:32
   2     31:0     frame length L in bytes
   3     1:0      log2 of the slice count S
   3     14:8     CTU row count R
   4     31:0     record budget B per CTU row, in bytes
   5     31:0     tag, copied to the completion entry
   6, 7           reserved
   ====  =======  ===========================================================

6.3 Descriptor Checks
---------------------

A fetched descriptor is checked before its frame can be admitted. Every
failure below gives the frame the status DESC. A DESC frame uses no engine,
produces no record, and reserves only the 64 bytes of its completion entry.

.. table:: Descriptor checks

   =========  ================================================================
   Check      Condition for the frame to pass
   =========  ================================================================
   poison     the descriptor read returned its beat unpoisoned
   alignment  the bitstream address is a multiple of 64
   slices     S is at most the largest gang G
   rows       R is 1 to 68
   budget     B is not zero
   length     L is at least 64 + 40 x S (header and length table)
   window     the bitstream, bytes address to address + L - 1, lies inside
              the channel window
   ring       the reservation (section 7.2) is not larger than 2^m
   =========  ================================================================

A reservation larger than the ring could never be admitted, so it is a DESC
error and not a wait. The checks of the frame header and length table belong
to the engines and give HEADER (Bitstream Format, section 2.3).

7. Output Ring
==============

7.1 Indices
-----------

The output ring of a channel holds 2^m bytes at OUT_BASE, with m in OUT_SIZE
(12 to 31). The producer and consumer indices are free-running 32-bit byte
counts that wrap at 2^32. Byte i of the ring lies at OUT_BASE + (i mod 2^m).
The block writes OUT_PRODUCER, and the host writes OUT_CONSUMER. The ring
holds frames from the consumer index up to, not including, the producer index,
and the host must never move the consumer index past the producer index.

7.2 Reservation
---------------

When a frame is admitted, the block reserves space for it at its allocation
point, which starts at OUT_PRODUCER and moves past each reservation. The
reservation of a frame of R rows in S slices with budget B is

.. code-block:: text

   rows(s)   = ceil((R - s) / S)              (0 when s >= R)
   region(s) = 64 x ceil(rows(s) x B / 64)
   size      = 64 + region(0) + region(1) + ... + region(S - 1)

A DESC frame reserves 64 bytes. The reservation is laid out as the 64-byte
completion entry, then the regions of slices 0 to S - 1 in order, each
starting where the one before it ends. A reservation wraps at the end of the
ring like any other byte, so an entry or a region can continue at OUT_BASE.
Every reservation size is a multiple of 64 and the ring is at least 4 KB, so
completion entries never wrap.

A frame is admitted only when its whole reservation fits the free space:

.. code-block:: text

   allocation point - OUT_CONSUMER + size <= 2^m          (modulo 2^32)

Space is released only by the host's consumer index, so the free space counts
every reservation that the host has not yet consumed, whether its frame is
running, retired or visible.

7.3 Records
-----------

Each slice writes its records (Bitstream Format, section 7) in order at
consecutive 8-byte positions from the start of its region, each record a
little-endian 64-bit word. The committed byte count of slice s in the
completion entry gives how many bytes of its region belong to the output.
Bytes of the region after the committed count are undefined, and a slice
never writes outside its region.

7.4 Visibility
--------------

Frames of one channel become visible in admission order. When the oldest
frame of the channel not yet visible has retired (its completion entry is in
memory), OUT_PRODUCER advances past its whole reservation and
IRQ_STATUS.COMPLETE of the channel is set. A frame that retires before an
older frame of its channel waits for it. OUT_PRODUCER therefore always points
at the entry of the oldest frame not yet visible, and it never passes an
entry that has not been written.

The block makes frames visible one at a time, at most one every second cycle
over all channels. Counted from the later of the write response of the frame's
completion entry and those of its older frames, OUT_PRODUCER passes the frame
within 8 + 2k cycles, and IRQ_STATUS.COMPLETE is set one cycle later, where k
is the number of frames made visible ahead of it in that time. Completion
entries are issued at most one every third cycle, so k is at most 3F + 2
(section 10.1) and the bound is at most 205 cycles in every build. Every frame
observed in verification became visible within 100 cycles.

The host reads the completion entry at OUT_CONSUMER, then the records of each
slice, and then advances OUT_CONSUMER by the reservation size given in the
entry.

8. Completion Entry
===================

8.1 Layout
----------

The completion entry is sixteen little-endian 32-bit words at the start of
the frame's reservation. Its words are given below.

.. table:: Completion entry words

   ======  ======================================================================
   Word    Content
   ======  ======================================================================
   0       tag from the descriptor
   1       status word (section 8.2)
   2       15:0 index of the frame's descriptor in the descriptor ring, 31:16
           zero
   3       reservation size in bytes, entry included
   4-11    committed byte count of slice 0 to 7
   12-15   committed CTU count of slice 2k in bits 15:0 and of slice 2k + 1 in
           bits 31:16 of word 12 + k
   ======  ======================================================================

Counts of slices at or above S are zero. For the statuses DESC, HEADER, WRITE,
WATCHDOG and RESTORE every count is zero. For any other status the counts are
those of the Bitstream Format, section 8.2.

The data of a descriptor whose read returned a poisoned beat is undefined, so
its entry takes nothing from it: the tag is 0, the slices field of the status
word is 0, and word 2 still gives the descriptor's index. LAST_TAG reports the
same tag 0.

8.2 Status Word
---------------

The status word holds the fields below.

.. table:: Status word fields

   =====  ==========  ===========================================================
   Bits   Field       Content
   =====  ==========  ===========================================================
   3:0    status      status code (section 9)
   6:4    location    0 to 4 the partition, 5 slice, 6 frame, 7 none
   14:8   row         CTU row of the error
   22:16  column      CTU column of the error
   25:24  slices      log2 S from the descriptor
   29:27  slice       slice of the error
   =====  ==========  ===========================================================

Other bits are zero. The location fields are filled as follows.

.. table:: Location by status

   ==================  ========  ========  ===================================
   Status              Location  Row, col  Slice
   ==================  ========  ========  ===================================
   OK                  7         0, 0      0
   DESC                6         0, 0      0
   HEADER              6         0, 0      0
   WINDOW to BINCAP    p         r, c      r mod S
   BUDGET              5         r, c      r mod S
   WRITE (record)      5         0, 0      the failing slice
   WRITE (save)        5         0, 0      the failing slice
   WATCHDOG            5         0, 0      the failing slice
   WRITE (completion)  6         0, 0      0
   RESTORE             6         0, 0      0
   ==================  ========  ========  ===================================

Here (r, c) is the CTU and p the partition of the frame's first error in the
order of the Bitstream Format, section 8.2. The failing slice of a save write
is the slice of the engine that issued it, which is slice 0 for the
line-buffer block. WRITE of a completion entry is reported only in
LAST_STATUS, because that entry is never made visible.

9. Status Codes
===============

Every status code is listed below. Codes 2 to 9 are the stream errors of the
Bitstream Format, section 8.1.

.. table:: Status codes

   ==========  ====  ==========================================================
   Status      Code  Cause
   ==========  ====  ==========================================================
   OK          0     the frame decoded without error
   DESC        1     a descriptor check of section 6.3 failed
   HEADER      2     frame header or length table (Bitstream Format 2.3)
   WINDOW      3     a consumed bit or the context image was outside the window
   READ        4     a consumed bit or the context image returned SLVERR or
                     DECERR
   SYNTAX      5     Bitstream Format, section 8.1
   OVERRUN     6     Bitstream Format, section 3.7
   TERMINATE   7     Bitstream Format, section 3.5
   BINCAP      8     a partition exceeded BIN_CAP bins in one CTU
   BUDGET      9     a slice's records exceeded its region
   WRITE       10    a record write or save write of the frame failed
   WATCHDOG    11    an engine of the gang fired its dependency watchdog
   RESTORE     12    a read of a resume failed or was refused (section 10.12)
   ==========  ====  ==========================================================

WRITE, WATCHDOG and RESTORE come from a failing memory or an internal fault
at times that the stream does not fix. They replace any other status of the
frame, and the frame reports zero counts in every slice, with the failing
slice as the location of WRITE and WATCHDOG and the frame as the location of
RESTORE, so that the result does not depend on timing and no count covers a
line whose write failed. When several slices fail, the lowest one is
reported. WRITE is reported ahead of RESTORE, and RESTORE ahead of WATCHDOG.
HEADER replaces every stream error.

10. Operation
=============

10.1 Admission
--------------

A channel is ready when all of the following hold: CONTROL.RUN and the
channel's ENABLE are 1, it has not stopped on a failed completion write
(section 10.7), its head slot holds a checked descriptor, its output
ring has room for the reservation (section 7.2), the channel has fewer than
NUM_ENGINES frames in flight (two in a build of one engine, so that a
channel's next frame can wait for the engine while its last one retires),
and a frame slot is available to it. A frame is
in flight from its admission until it becomes visible or is discarded. One
frame is admitted at a time. Admission takes the reservation, advances
DESC_CONSUMER, assigns the gang and starts its engines together.

The block has F frame slots, where F is NUM_CHANNELS + NUM_ENGINES rounded up
to a power of two (32 in the default build). Every channel owns one slot, and
the other F - NUM_CHANNELS slots form a pool shared by all channels. A channel
with no frame in flight always has its own slot. A channel with frames in
flight takes its next slot from the pool, and while the holder of the
head-of-line reservation (section 10.2) has frames in flight, the last free
pool slot is kept for it. Frames that have retired but wait behind an older
frame of their channel therefore hold at most the pool, and every enabled
channel can always start a frame in its own slot.

10.2 Selection and Fairness
---------------------------

Service is counted in engine-cycles. A gang of S engines charges S to its
channel in every cycle from its admission until its engines are freed, and a
head-of-line reservation charges its idle engines to the waiting frame's
channel (see below). The block's rule is deficit round robin by weight.

Each channel has a signed 72-bit deficit, -2^71 to 2^71 - 1 engine-cycles,
which is 0 after reset. The width covers eight engines held idle through the
longest frame that the limits allow. A frame of 68 by 128 CTUs, with five
partitions at the BIN_CAP limit of 2^20 - 1 bins per CTU, holds at most
4.56 x 10^10 bins. At one bin every 2^32 - 1 cycles, the slowest pace that
the largest WATCHDOG_LIMIT lets pass, eight engines cost 1.57 x 10^21
engine-cycles over it, which is less than 2^71. With the watchdog disabled a
frame has no bound. Charges and grants saturate at the ends of the range.

A channel may start a frame that uses engines only while its deficit is
positive. A DESC frame uses no engine and is taken from the head whatever the
deficit. Its channel is charged one quantum when the frame is taken, with its
64-byte completion entry reserved, so that a channel that sends only bad
descriptors loses its credit like any other, at once and not only when the
entry is written. A DESC charge never takes the deficit below
-(WEIGHT x 512). A channel whose deficit is less than one quantum above that
floor is charged only down to it, and a channel at or below the floor is not
charged for the frame. After a long run of bad descriptors a channel
therefore needs at most two grants to start again once its stream is fixed.
The floor does not apply to engine-cycles. The quantum is 512 engine-cycles.
That is less than the engine time of a one-slice frame at the 200-cycle read
latency of the throughput target, because the frame's header read, context
image load and completion write alone take longer. It is a power of two, so
that WEIGHT times the quantum is a shift.

A channel is backlogged while CONTROL.RUN and its ENABLE are 1, it has not
stopped on a failed completion write (section 10.7) and a descriptor is
queued in its ring, being fetched or in its slots, unless its output ring has
no room for its head frame's reservation. A channel is selectable when it
is ready and, while a head-of-line reservation exists, is not the holder and
has a free aligned block of its head frame's size outside the reserved
engines.

A channel holds credit while CONTROL.RUN and its ENABLE are 1, it has not
stopped on a failed completion write, its output ring has room for its head
frame, its deficit is positive and it has one of the following:

* a descriptor queued or being fetched, with no checked head in its slot,
* a head frame that is not DESC and is ready, also while it waits for a free
  block or out another channel's reservation, or while its output-ring check
  has not yet ended (at most NUM_CHANNELS + 4 cycles),
* the head-of-line reservation.

A head held back only by its own channel's frames in flight or by the frame
slots does not hold credit, because it can wait for as long as those frames
run. A channel whose output ring has no room for its head holds no credit and
is not backlogged, because the consumer can stall for any time. Holding credit
only delays grants. It never keeps a channel that still has credit from
starting a frame on free engines, so a channel with credit is kept off free
engines only by the head-of-line reservation. Free engines can still stand
idle while every channel whose head fits them has no credit and waits for a
grant that another channel's hold delays, for at most that hold. Every hold
ends in bounded time: a fetch returns, a ring check ends, a DESC head is taken
and charged, and a wide head reserves its block.

When some channel with a head frame that is not DESC is selectable and no
channel holds credit, every backlogged channel gains WEIGHT x 512. A channel
that is briefly without a ready head therefore keeps its turn. The next grant
is made no sooner than three cycles later. A channel that is not backlogged
keeps at most one quantum: a larger deficit is cut to 512, and charges still
apply. A channel whose WEIGHT is 0 gains nothing, so it starts no frame that
uses engines.

Charges of engine-cycles reach the deficits four cycles after the
engine-cycles that they count, and grants three cycles after their decision.
A DESC charge reaches the deficit three cycles after the frame is taken, and
its floor is applied to the deficit of the cycle of the take. Every channel's
deficit is updated in every cycle, so these fixed delays add no error to the
shares.

A channel is eligible when it is selectable and has a positive deficit or a
DESC head, or when it takes over the reservation (see below). The widest
gang is picked first. Among the eligible channels whose heads use engines,
only those whose head frame has the largest number of slices are
candidates, and every eligible DESC head is a candidate too. A pointer
selects among the candidates. It stays on a channel while that channel is a
candidate and otherwise moves to the next candidate in increasing index
order, wrapping at NUM_CHANNELS. The pointer is always left on the channel
that it selected last, so a wide head picked ahead of narrower ones also
moves the pointer, and the round robin continues from the wide head's
channel. A channel that is not a candidate, for example one whose next
descriptor is still being fetched, never keeps the others from being picked.

The fairness target is that, for each backlogged channel and over every
window of 100 consecutive frames of that channel, its share of the
engine-cycles spent in the window is within 5% (relative) of its weight
divided by the total weight of the backlogged channels.

The frame selected next is the head. When no aligned block of its size is
free, the block reserves an aligned block of that size among the blocks that
lie wholly below NUM_ENGINES. It takes the block with the fewest busy engines
whose frames do not qualify for suspension (section 10.9), then the fewest
busy engines, then the lowest index. When no frame qualifies, this is the
block with the fewest busy engines, the lowest on a tie. The block is chosen
when the reservation is made or taken over and does not otherwise move. At
most one reservation exists at a time. The channel that holds it stays the
head until its frame starts, the reservation is dropped or a wider head takes
it over, and its frame starts whatever its deficit. No other frame is placed
on a reserved engine, and other frames can still be placed outside the block.

The reservation is dropped as soon as its holder can't start for a reason
other than engines. The causes are given below. Each takes effect at the
first clock edge at which jk_sched sees it, so reserve_valid falls in the
next cycle.

.. table:: Causes that drop the reservation

   ==========  ==========================================  ============================
   Cause       Condition                                   Seen by jk_sched
   ==========  ==========================================  ============================
   run         CONTROL.RUN is 0                            in the same cycle
   disable     the holder's ENABLE is 0                    in the same cycle
   stop        the holder's channel has stopped on a       in the cycle STOPPED is set
               failed completion write (section 10.7)
   head        the head frame has left the head slot       in the cycle the slot is
               without starting                            empty
   ring        the holder's output ring has no room for    at the end of the next
               the head frame's reservation                output-ring check, at most
                                                           NUM_CHANNELS + 4 cycles
                                                           later
   ==========  ==========================================  ============================

A holder that waits for engines, for its own channel's frames in flight or
for a frame slot keeps the reservation, because those frames end in bounded
time. The frame slots count here as a wait on the channel's own frames,
because the last free pool slot is kept for the holder (section 10.1). The
next head that finds no free block makes a new reservation. A stalled
consumer therefore never holds engines idle, and a holder whose output ring
is full holds no credit. The room of a holder's output ring can only shrink
when the host moves OUT_CONSUMER back, so in normal operation only the other
causes occur. A holder whose head is a suspended frame keeps the reservation
through the disable, stop, head and ring causes, unless a stop discards the
frame (section 10.11).

A takeover is made by a ready channel other than the holder that has a
positive deficit and a head wider than the reserved block, when no aligned
block of that head's size is free. The holder is selected first whenever it
can start, so a takeover happens only while the holder waits. The taker
becomes the head in the cycle after its selection, and in the next cycle the
reservation moves to the aligned block of the taker's size with the fewest
busy engines, chosen as above. Until then the old block stays reserved. The
former holder's frame stays in its head slot and competes again like any
other. Each takeover widens the reserved block, so a reservation passes at
most three times before its head starts.

A wider aligned block either holds a narrower one or shares no engine with
it. When the taker's block holds the old block, the idle engine-cycles
already charged for the reservation move from the old holder to the taker,
so that the old holder never pays for engines that it did not get. A charge
that moved in an earlier takeover moves again with the rest. The move
reaches both deficits in steps of at most 65,535 engine-cycles a cycle,
the first four cycles after reserve_channel changes. When the taker's block
shares no engine with the old one, the old holder keeps its charge. No
other takeover is made from the change of holder until the move ends.

The head
starts on the lowest free aligned block of its size as soon as one is free, at
most 16 cycles after the last engine of its reserved block is freed while RUN
is 1, so it waits no longer than the longest frame running on that block when
the reservation was made. The engine-cycles that a reservation holds idle are
charged to the waiting frame's channel in the same deficit as its running
cycles, so a frame that reserves a wide block and then fails early still pays
for the idle engines. A head is chosen only after its descriptor check, so a
DESC frame never holds a reservation.

jk_sched shows the head, the reservation and the take of each DESC frame on
the outputs below, which the block leaves unconnected and the testbench
reads. All are registered.

.. table:: Head, reservation and DESC take outputs of jk_sched

   =================  ===============  ==================================================
   Output             Width            Meaning
   =================  ===============  ==================================================
   head_valid         1                a frame that uses engines is the head and has not
                                       started
   head_channel       4                channel of the head, held while head_valid is 0
   head_slices_log2   2                gang size of the head as log2 of its slices
   reserve_valid      1                the head-of-line reservation exists
   reserve_channel    4                holder of the reservation
   reserve_engines    NUM_ENGINES      the aligned block of engines it reserves, 0 while
                                       reserve_valid is 0
   desc_take_valid    1                a DESC frame has been taken from its head slot
                                       with its 64-byte completion entry reserved
   desc_take_channel  4                channel of that frame, held while desc_take_valid
                                       is 0
   =================  ===============  ==================================================

A frame first shows as the head in the cycle after the cycle in which the
scheduler selects it, which is also the cycle in which a frame that finds no
free block claims its reservation. reserve_valid rises one cycle later, with
reserve_channel and reserve_engines. head_valid stays 1, with the same channel
and size, until the frame's admission commits, and falls in the cycle in which
engine_busy shows its gang, together with reserve_valid when the frame holds
the reservation. It also falls when the reservation is dropped, or in the
cycle after an admission that does not commit for a frame without a
reservation. A frame selected while another channel holds the reservation is
not shown, because the holder remains the head, unless it takes the
reservation over. A taker shows as the head in the cycle after its
selection, and reserve_channel and reserve_engines change to the taker and
its block one cycle later, while reserve_valid stays 1. DESC frames are never
shown as the head.

desc_take_valid is 1 for one cycle, the cycle after the admission that takes
the DESC frame. It is the first cycle in which the frame has left its head
slot, DESC_CONSUMER has advanced past it and its completion entry is
reserved. The retire bound of a DESC frame (section 10.4) is counted from
that cycle.

10.3 Gangs
----------

A gang of S engines occupies engines kS to kS + S - 1 for some k, and the
lowest free block of the frame's size is taken, outside the engines that a
head-of-line reservation holds for another channel. Slice s of the frame runs on
engine kS + s. Engine e passes neighbor properties to engine e + 1 of its
gang, and the gang's last engine passes them back to the first engine's line
buffer. No engine belongs to two gangs. An engine is freed only after its
slice has ended or its frame has reached a suspension boundary, all its reads
have been delivered, and all its record and save writes have their
responses, so late data never reaches the next frame.

10.4 Frame End and Retire Bound
-------------------------------

The frame's result is the one of the Bitstream Format, section 8.2. The block
keeps the earliest error reported by the gang's engines, in raster order and
then rank, and broadcasts it to every engine of the gang. The error becomes
final in the cycle in which every engine of the gang has stopped. WRITE,
WATCHDOG and RESTORE stop the gang at once. For an error located at a CTU,
older CTUs of the frame are still decoded before the error becomes final, so
the time from the first error flag to that cycle is not bounded. The gang is
freed once every read of the gang has returned, every write has its response
and the completion entry's write response has been received.

With a memory whose read and write latency is at most 400 cycles, the frame
retires and its gang is freed within 2,000 cycles of the event given below
for its status.

.. table:: Start of the retire bound

   ===========================  ==============================================
   Status                       Counted from
   ===========================  ==============================================
   WRITE                        the failing write response (SLVERR or DECERR)
                                of a record or save write of the frame, or
                                the refusal of such a write outside the
                                window
   WATCHDOG                     the cycle in which an engine of the gang fires
                                its watchdog
   HEADER                       the last beat of the gang's header reads
   WINDOW or READ of the        the poisoned image beat, or the cycle in which
   context image                an image read is refused
   other stream errors          the later of the gang's last read beat and its
                                last record write response
   RESTORE                      the failing read response or the refusal
                                (section 10.12)
   DESC                         the take of the frame (see below)
   ===========================  ==============================================

The testbench reports, for every bad frame, the time from the first error
flag to the cycle in which the error becomes final and from that cycle to the
retire.

A frame whose descriptor check failed still needs the 64 bytes of its
completion entry and is retired without engines, in order with the other
frames of its channel. Its error is detected when it is taken from the head
with those 64 bytes reserved (desc_take_valid, section 10.2), because until
then a disable can still discard it. The take follows the data of the frame's
descriptor read after the descriptor check and the frame's turn at its
channel's head, and the length of that wait is free. In verification, the DESC
frames of a channel that sent only failing descriptors retired within 467
cycles of the return of their descriptor reads.

10.5 Context Load
-----------------

The context image of a frame is read once for its gang, as sixteen 64-byte
reads issued by the gang's first engine. At the gang's start every engine of
the gang clears its load status. The first engine then reads the frame header
and the whole partition length table, checks the header and the entries of
every slice of the frame, works out the slice geometry and requests a turn at
the context staging unit. It reads the header and table one 64-byte line at a
time through the memory interface, in two to six reads (4, 5, 7 or 12 beats of
32 bytes for 1, 2, 4 or 8 slices). Every other engine reads the frame header and
the two beats that hold its own entries, and checks only those. The other
engines start their load with the first image beat. A frame whose header or
length table fails requests no turn and leaves every engine of its gang idle,
unless a beat fails only on the read of an engine other than the first. Each
read has a response of its own, so the first engine's read of that beat can
pass, and the first engine may then have read the image before the frame ends
HEADER.

Turns are given in the order of the requests, the lowest first engine first
for requests made in the same cycle. A load issues its reads only during its
turn, one a cycle, and the memory interface takes them ahead of every other
read. The turn passes to the next load once the last image beat of the load
has returned and the staging FIFOs have room for a whole image, so a load is
written to the banks while the reads of the next load are out. The memory
interface keeps the reads of one load in flight at a time, so the reads of
the next load reach memory as the data of the load ahead returns.

The image is read in the order of the lines below, which gives the banks of
partitions 3 and 2 their data first. Both banks take two contexts a cycle and
the others one. A returned image beat leaves the memory interface ahead of
any stream beat, so the beats of a load reach the staging unit back to back
when memory returns them so.

.. table:: Image read order

   ==========  ======================================  ========================
   Reads       Lines (64 bytes each)                   Banks fed
   ==========  ======================================  ========================
   1 to 8      6, 2, 7, 0, 8, 3, 9, 12                 3, 2, 3, 0, 3, 2, 3, 4
   9 to 13     10, 4, 11, 5, 1                         3, 2, 3, 2, 1
   14 to 16    13, 14, 15                              none
   ==========  ======================================  ========================

The bounds below are measured at the ports of the block's units. A load's
request is its first engine's request to the staging unit, its first read
request is its first image read taken at the memory interface, its first
memory read is the first read of the image on the AXI read address channel,
and the load ends in the cycle from which every engine of the gang reports
its load done.

.. table:: Context load bounds

   ===============================================  ==============================
   Interval                                         Bound
   ===============================================  ==============================
   first memory read to the end of the load         300 cycles at a fixed
                                                    200-cycle read latency, with
                                                    other gangs loading
   request to first read request, no load ahead     2 cycles
   first read request, behind a load ahead          at the latest in the cycle in
                                                    which the load ahead ends
   request to first read request, with k loads      2 + 305 k cycles at a fixed
   ahead                                            200-cycle read latency
   ===============================================  ==============================

A load ahead is one whose request came before this load's request and which
has not ended by then. As built, the write-out of a load ends 48 cycles after
its first image beat reaches the staging unit when the beats arrive back to
back, so a load ends about 250 cycles after its first memory read at a
200-cycle read latency. With no other traffic on the read return, each load
ahead adds about 235 cycles to the wait, because the next load's reads reach
memory only as the data of the load ahead returns. The wait from the gang's
start to the request includes the header and table reads and is reported
separately.

10.6 Disable
------------

A write of 0 to CONTROL.ENABLE stops admission on the channel at once. Both
descriptor slots are emptied, and a descriptor read in flight is discarded
when its data returns. The consumer index is not changed, so the same
descriptor is fetched again when the channel is enabled. A head-of-line
reservation held for the channel is dropped, unless its head is a suspended
frame. Frames already admitted run to completion and become visible as usual,
a suspended frame after it has resumed (section 10.11). The channel reports
IDLE once no frame is in flight, no fetch is in flight and both slots are
empty.

10.7 Completion Write Failure
-----------------------------

A completion entry whose write fails is written again, up to three attempts in
all. When the third attempt fails, the frame retires with status WRITE and is
never made visible, so OUT_PRODUCER stays at its entry. The gang is freed, the
channel's ENABLE is cleared, STATUS.STOPPED and STATUS.WRITE_FAILED are set,
LAST_TAG and LAST_STATUS report the frame with status WRITE, and
IRQ_STATUS.ERROR of the channel is set. Older frames of the channel still
become visible, and each one then replaces the failed frame in LAST_TAG and
LAST_STATUS (section 5.3). Frames of the channel in flight run to completion,
and those younger than the failed one are discarded without becoming visible
(a suspended one without resuming, section 10.11), and both descriptor slots
are emptied as at a disable. When none is left, the allocation point returns
to OUT_PRODUCER, STOPPED is cleared and the channel reports IDLE. A
head-of-line reservation held for the channel is dropped in the cycle after
STOPPED is set (section 10.2).

DESC_CONSUMER counts the discarded frames, and software may already have
reused their ring entries. To submit the failed and discarded frames again
once the channel reports IDLE, software writes their descriptors again from
the failed frame's index, then writes that index to DESC_CONSUMER and enables
the channel. When DESC_PRODUCER is more than 2^n ahead of the failed frame's
index, those descriptors do not fit the ring beside the later ones. Software
then first writes DESC_PRODUCER back to at most the failed frame's index plus
2^n, which is allowed while the channel is disabled and idle because the block
fetches nothing then, and submits the later descriptors again once the ring
has room.

10.8 Suspension and Resume
--------------------------

A running frame of a channel whose CONTROL.PREEMPT is set can be suspended
at a row-group boundary. Its gang saves the state of every slice to the
channel's save area and is freed, and the frame is later resumed on any free
aligned block of its width. The records, completion entry, status, counts
and bins of a frame that was suspended and resumed are exactly those of an
uninterrupted decode.

Row group j of a frame of R rows in S slices holds rows jS to jS + S - 1, one
row of each slice, and the frame has G = ceil(R / S) row groups. A
suspension takes effect at the end of its target group j (section 10.9).
Every partition of every engine of the gang ends its slice's row of group j,
and none begins a CTU of group j + 1. The boundary is reached in the cycle in
which the last engine of the gang has ended its row of group j.

An engine that has ended its row waits until every record of its lane has
been issued and then writes its slice's context block and state block
(section 10.10) through its record lane. The final engine reaches the
boundary last, so the first engine writes the line-buffer block only once
the final engine's last neighbor property of row jS + S - 1 is in its line
buffer. Save writes are combined into 64-byte lines like records (section
4.2) and can be issued in any order. The gang is freed once every write of
the frame has its response and every read of the gang has returned. The
suspension is complete in the cycle in which the gang is freed. The frame is
then suspended, and SUSPENDS of its channel is incremented. The frame keeps
its frame slot and its output-ring reservation, so the order in which the
channel's frames become visible does not change. A suspension and a resume
change no index, interrupt or status bit of the channel, and no counter but
SUSPENDS, BINS and CYCLES.

A resume assigns a gang of S engines to the suspended frame, as a start does.
The gang reads the frame header and length table again and loads the context
image as at a start (section 10.5). Each engine reads its slice's context
block and state block. It sets every context of its banks from the context
block, with the adaptation shifts of the context image, sets every decoder
from the state block without the initial 9-bit read, and continues every
partition's substream at the bit count C of the state block. Its record lane
continues at the slice's committed byte count. The first engine loads its line
buffer from the line-buffer block. The engines then begin row group j + 1 on
the normal wavefront.

The gang of a frame charges S engine-cycles to its channel in every cycle
from its admission or resume until it is freed, so the save and the restore
are charged like decoding. A suspended frame charges nothing while it has no
gang.

10.9 Suspension Policy
----------------------

A channel is suspending from the cycle in which jk_sched requests the
suspension of one of its frames until the request lapses, the suspension is
dropped (section 10.12) or the suspension is complete. It is suspended from
then until the frame is discarded or resumes, in the cycle in which
engine_busy shows its new gang. A save area holds one frame, so a channel has
at most one frame suspending or suspended.

T is the value of PREEMPT_THRESHOLD. A frame qualifies for suspension in a
cycle when all of the following hold:

* its channel's ENABLE and PREEMPT are 1;
* its channel's deficit (section 10.2) is below -T;
* no engine of its gang has flagged an error;
* its channel has no frame suspending or suspended;
* partition 0 of its first engine has begun a CTU since the frame's
  admission or resume;
* no earlier request for the frame has lapsed;
* every partition of the frame has a length L below 2^29 bytes, so that its
  bit count fits word 2 + 2p of the state block (section 10.10).

In every cycle in which the head-of-line reservation exists and its holder
holds credit (section 10.2), jk_sched requests the suspension of the
qualifying frames whose gangs share an engine with the reserved block. It
makes at most one request per channel, for the frame whose gang has the
lowest first engine. Frames of several channels can be requested in the
same cycle. The channel is suspending from the cycle of its request, so no
other frame of it qualifies while the request stands. The reserved block is
chosen, among the blocks that the head could take, with the fewest busy
engines whose frames do not qualify (section 10.2), so a block that
qualifying frames occupy is reserved ahead of one that other frames
occupy.

A request reaches the gang at most four cycles after it is made. The target
group is the group of the row of the last CTU that partition 0 of the gang's
first engine has begun when the request reaches the gang. The end of the
target group j is used as the boundary only when both of the following
hold:

* at least two row groups follow it, that is j <= G - 3;
* the frame's remaining declared bits exceed 60,000 x S.

The remaining declared bits are the sum of 8 x L - C over every partition of
every slice of the frame, where L is the partition's length from the length
table and C its bit count (0 before its first read). The bit counts may be
those of any cycle from the request to the decision. The decision is made
before partition 0 of the first engine begins a CTU of group j + 1, and no
later than the cycle in which that partition ends the last CTU of its row of
group j, or the cycle in which the request reaches the gang if that is
later, so that the engine never waits for it. The limit is what a gang can
consume in the 2,000 cycles of the suspend bound (section 10.13) with each
of its 5 x S decoders at its peak of six bits a cycle, which an LPS
renormalization reads. A frame that is suspended would therefore have run
for longer than its suspend takes.

When the boundary is not used, the request lapses. The frame runs on as if
no request had been made and is not requested again, and its channel is no
longer suspending from the cycle after the decision. A request that has not
lapsed is carried out at the end of its target group, even when the
reservation has since been dropped, taken over or used by its holder, and
whatever the channel's ENABLE, PREEMPT and deficit or CONTROL.RUN have
become. Only an error can then stop it (section 10.12).

A frame that starts or resumes runs at least one whole row group before its
first boundary, because its target group is a group in which partition 0 of
its first engine has already begun a CTU. Every resume therefore makes
progress, and two channels cannot pass a gang back and forth without
decoding.

A suspended frame is its channel's head, ahead of both descriptor slots,
which wait until it has resumed. The rules of sections 10.1 and 10.2 treat
it as given below, and otherwise like any head that uses engines.

.. table:: A suspended frame as its channel's head

   ==================  ========================================================
   Rule                For a channel whose head is a suspended frame
   ==================  ========================================================
   ready               while CONTROL.RUN is 1, whatever ENABLE, STOPPED, the
                       output ring, the frame slots and the frames in flight
   backlogged          while CONTROL.RUN is 1
   holds credit        while CONTROL.RUN is 1 and the deficit is positive,
                       whether the frame waits for a free block, waits out
                       another channel's reservation or holds the reservation
   reservation drop    only by the run cause, or when a stop discards the
                       frame (section 10.11)
   ==================  ========================================================

The suspended frame is selected by deficit like any head. It can take and
hold the reservation and can take over a narrower one. Its resume takes the
lowest free aligned block of its size outside another channel's reserved
engines (section 10.3), and jk_sched shows it on head_valid, reserve_valid
and their fields as it shows a start. A resume makes no output-ring check,
takes no frame slot and leaves DESC_CONSUMER and the allocation point
unchanged.

SUSPENDS counts completed suspensions only. A request that lapses, a
suspension dropped for an error and a save that ends its frame with status
WRITE do not count.

10.10 Save Area
---------------

The save area of a channel is the three 4 KB granules SAVE_BASE to
SAVE_BASE + 2, from byte A = SAVE_BASE x 4096. Its blocks are given below.
Every word is little-endian.

.. table:: Save area blocks

   ===========================  ===================================  ============
   Block                        Bytes from A                         Written by
   ===========================  ===================================  ============
   context block of slice s     1024 s to 1024 s + 1023              engine of
                                                                     slice s
   state block of slice s       8192 + 64 s to 8192 + 64 s + 63      engine of
                                                                     slice s
   line-buffer block            8704 to 8704 + 8 x ceil(MAX_WIDTH /  first
                                64) - 1                              engine
   ===========================  ===================================  ============

Here s is 0 to 7. The whole area takes 8704 + 8 x ceil(MAX_WIDTH / 64) bytes,
which is 9,728 bytes at a MAX_WIDTH of 8192, within the three granules. A
suspension writes the blocks of slices 0 to S - 1 only.

Word i of a context block, at byte 4i, holds the context at image index i of
the Bitstream Format, section 3.1, so context k of partition p lies at word
base + k of that partition. The fields of the word are given below.

.. table:: Context block word

   =====  =====================================================================
   Bits   Field
   =====  =====================================================================
   14:0   estimate p0
   15     zero
   30:16  estimate p1
   31     zero
   =====  =====================================================================

All 256 words of the block are written, and a word of an index that no
context uses is written as zero. The adaptation shifts are not saved,
because the resume takes them from the context image again. The contexts of
a partition of length zero hold the estimates that the slice's start gave
them.

The words of a state block are given below. Bits that are not listed are
zero.

.. table:: State block words

   ======  =====  ================================================================
   Word    Bits   Field
   ======  =====  ================================================================
   0       31:0   committed record bytes of the slice
   1       15:0   committed CTUs of the slice
   1       16     ended, set when the slice owns no row after the boundary
   1       31:24  target group j, whose end is the boundary
   2 + 2p  31:0   bit count C of partition p, from the start of its substream
   3 + 2p  8:0    range R of partition p
   3 + 2p  24:16  offset V of partition p
   12-15          zero
   ======  =====  ================================================================

Here p is 0 to 4, and R, V and C are the decoder state of the Bitstream
Format, section 3.2. The committed counts are those that the completion
entry would report for the records written up to the boundary (section
8.1). A partition of declared length zero, whose decoder never starts, is
saved as R = 510, V = 0 and C = 0, and its decoder is not started at the
resume.

An ended slice has words 2 to 15 of its state block zero, and its context
block is not written. A boundary that the rule of section 10.9 uses is
followed by at least one whole row group, so every slice owns a row after it
and every save that the block makes has ended at 0. The ended slice gives
the layout at the boundaries that the rule does not use.

The line-buffer block holds ceil(MAX_WIDTH / 64) 64-bit words. Byte b of the
block, for b = 0 to ceil(MAX_WIDTH / 8) - 1, holds the neighbor property
(Bitstream Format, section 4.3) of 8x8 column b of the bottom 8x8 row of row
jS + S - 1. These are the top neighbors of the first row of group j + 1. For
a frame of width W, only the first ceil(W / 64) words are written, and the
bytes of the last of them at or past ceil(W / 8) are zero.

Software must not write the save area, the frame or its context image while
the frame is in flight. The resume does not check the saved values. A frame
whose save area was changed while it was suspended has an undefined result,
but every read and write of its gang is still checked against the window.

10.11 Mode Changes
------------------

The effect of each mode change on preemption is given below. A disable and a
stop keep their effects of sections 10.6 and 10.7 on the descriptor slots
and on frames that are not suspending or suspended.

.. table:: Mode changes with preemption

   ============================  ==================================================
   Change                        Outcome
   ============================  ==================================================
   PREEMPT cleared               No new request is made for the channel. A request
                                 already made is carried out, and a suspended frame
                                 resumes and finishes.
   ENABLE cleared (section       No new request is made for the channel. A request
   10.6)                         already made is carried out. The suspended frame
                                 stays the channel's head and keeps a reservation
                                 that it holds, resumes while RUN is 1 and
                                 finishes, and the channel reports IDLE only after
                                 it has retired.
   RUN cleared                   No frame resumes, and the reservation is dropped,
                                 so no new request is made. A request already made
                                 is carried out, and the frame then stays
                                 suspended until RUN is 1 again.
   stop on a failed completion   No new request is made for the channel. A frame
   write (section 10.7), with a  suspending or suspended that is older than the
   frame suspending or           failed one completes its suspension, resumes while
   suspended that is older       RUN is 1, finishes and becomes visible, and keeps
                                 a reservation that it holds.
   same, with a frame            A frame suspending completes its suspension. The
   suspending or suspended that  suspended frame is then discarded without
   is younger                    resuming, its frame slot is freed, and it counts
                                 among the discarded frames. A reservation that it
                                 holds is dropped in the cycle after STOPPED is
                                 set.
   reset                         Every frame is discarded, a suspended one too.
                                 The save areas are left in memory and never read.
   ============================  ==================================================

While RUN is 0 a suspended frame neither resumes nor retires, so its channel
stays busy. To let every frame in flight retire, software clears PREEMPT on
every channel and keeps RUN at 1 until the channels are idle.

10.12 Preemption Errors
-----------------------

An error flagged by any engine of the gang before the boundary is reached
takes precedence over the suspension. The suspension is dropped, the frame
ends as in section 10.4, and its channel is no longer suspending from the
cycle in which the error becomes final. Save writes already issued complete
before the gang is freed. An error in a CTU after the boundary is found
after the resume.

A save write that returns SLVERR or DECERR, or is refused by the window
check, is a write failure of the frame (section 9), whether or not the
suspension was dropped. The frame is not suspended. Its completion entry is
written once every write of the gang has its response, and it retires with
status WRITE.

A read made for a resume fails when it returns SLVERR or DECERR or is
refused by the window check. The reads of a resume are those of the frame
header, the length table, the context image and the save area. A failed
read ends the frame with status RESTORE, as does a header or length table
that fails its checks at the resume (Bitstream Format, section 2.3). The
frame reports zero counts in every slice, with the frame as the location
(section 8.2), and its gang is freed as at any frame end.

Both failures are detected at the failing response, or in the cycle of the
refusal of a refused access, and the frame retires within 2,000 cycles of
it, with a memory whose read and write latency is at most 400 cycles. The
rules of section 5.4 keep the save area of every frame that qualifies inside
the window, and the window cannot change while the channel is busy, so in
normal operation only a failing response ends a frame this way.

At a suspension, the dependency watchdog of an engine does not count from
the cycle in which the engine ends its row of the target group until its
gang is freed. At a resume it does not count until the engine has restored
its state.

10.13 Preemption Bounds
-----------------------

The bounds of preemption are given below. They hold for gangs of every size
and are measured at the top level.

.. table:: Preemption bounds

   ==========  ==================================================================
   Item        Bound
   ==========  ==================================================================
   Suspend     the gang is freed within 2,000 cycles of the boundary, with a
               memory whose write latency is at most 400 cycles
   Resume      within 4,000 cycles of the cycle in which engine_busy shows the
               gang, every engine has restored its banks, decoders and line
               buffer and filled its streams' prefetch buffers, and partition 0
               of the first engine has decoded its first bin of group j + 1, at
               a fixed 200-cycle read latency
   Errors      a failed save write or resume read retires within 2,000 cycles
               (section 10.12)
   Throughput  at least 10 bins per cycle in the throughput scenario below with
               PREEMPT set on every channel and PREEMPT_THRESHOLD at its reset
               value
   ==========  ==================================================================

The reset value of PREEMPT_THRESHOLD is 0x00100000, or 1,048,576
engine-cycles. It is chosen for the throughput scenario of sixteen
backlogged channels of equal weight, each sending 3840x2160 frames in four
slices, at a 200-cycle read latency with 20 % backpressure, which was
measured at 13.53 bins per cycle without preemption. The figures of the
choice are given below.

.. table:: Cost of one suspension in the throughput scenario

   =====================  ===================  ====================================
   Item                   Figure               Basis
   =====================  ===================  ====================================
   frame                  2,040 CTUs, 9 row    60 x 34 CTUs of about 2,300 bins
                          groups, 4.7 x 10^6
                          bins
   CTU-time               1,360 cycles         2,300 bins at 1.69 bins per
                                               engine-cycle (13.53 over 8 engines)
   frame cost             2.8 x 10^6           4.7 x 10^6 bins at 1.69 bins per
                          engine-cycles        engine-cycle
   suspend                8,000 engine-cycles  2,000 cycles on 4 engines
   drain                  16,300               S(S - 1) = 12 CTU-engine-times, the
                          engine-cycles        engines idle while the final one
                                               ends its row
   resume                 16,000               4,000 cycles on 4 engines
                          engine-cycles
   ramp                   16,300               12 CTU-engine-times, the engines
                          engine-cycles        starting two CTUs apart
   one suspension         56,600               sum of the four above
                          engine-cycles
   =====================  ===================  ====================================

A frame starts or resumes only while its channel's deficit is positive, or
as the holder of a reservation that it took with a positive deficit, and it
qualifies only once that deficit is below -T. In between, more than T
engine-cycles are charged to the channel, so every suspension follows at
least T engine-cycles of the channel's own work. In this scenario a gang
frees its four engines together, so a reservation charges its holder almost
no idle engines. With a quantum of 512 engine-cycles, the refills give each
of the sixteen channels 512 engine-cycles for every 8,192 that the eight
engines spend, on average. A channel that runs one frame on four engines
therefore loses 3.5 engine-cycles a cycle and falls below -T about 300,000
cycles after its start or resume, and a 2160p frame is cut at most twice.

The suspensions then cost at most 56,600 / 1,048,576 = 5.4 % of the
engine-cycles, which leaves 13.53 x 0.946 = 12.8 bins per cycle. The target
of 10 bins per cycle allows a loss of 26 % (1 - 10 / 13.53), so it holds for
any T above about 217,000 engine-cycles. The reset value lies about five
times above that and well below the cost of a whole frame. With it, the
largest lag of a channel in a fairness window becomes T plus one row group
(about 330,000 engine-cycles at 2160p in four slices) plus one suspension,
about half of a whole frame. The shorter throughput run, with 3840x512
frames of two row groups, has no usable boundary, so its 12.35 bins per
cycle are not changed by preemption.

11. Concurrent Requests
=======================

The outcome of every case in which two requests meet on one register, index or
resource is given below.

.. table:: Concurrent requests

   ==========================================  ==================================
   Case                                        Outcome
   ==========================================  ==================================
   DESC_PRODUCER written while a descriptor    the fetch in flight is not
   fetch is in flight                          affected, and the new index is
                                               used for the next fetch
   OUT_CONSUMER written during an admission    the admission uses the value from
                                               before the write, and the freed
                                               space counts from the next one
   DESC_CONSUMER written during an admission   cannot happen, because the
                                               channel is enabled, so the write
                                               is ignored and flagged LOCKED
   CFG write to an enabled or busy channel     ignored, OKAY, STATUS.LOCKED set
   enable written in the cycle a completion    the stop wins and ENABLE is 0
   write fails for good
   two frames of one channel retire out of     both become visible in admission
   order on different gangs                    order
   two gangs start their context loads in the  the loads take their turns in
   same cycle                                  order, the lower first engine
                                               first
   two completion entries ready in the same    written in turn, the lower frame
   cycle                                       slot first, each frame's
                                               visibility still in order
   channel disabled with a fetched descriptor  both slots emptied, consumer
                                               index unchanged
   channel disabled with a descriptor read in  the data is discarded on return,
   flight                                      and BUSY stays set until then
   channel disabled with a head-of-line        the reservation is dropped
   reservation
   reserved head and another channel's frame   the reserved head is admitted
   both able to start                          first
   channel disabled while its head is being    the admission is taken if it
   admitted                                    reached its commit cycle before
                                               the disable, otherwise not
   W1C write in the cycle a bit is set         the bit stays set
   counter update in the cycle its LO is read  the LO value and the latched HI
                                               value are from the same cycle
   register read and write in the same cycle   order free: the read returns the
   to one register                             old or the new value
   suspension requested and an error flagged   the suspension is dropped, and the
   before the boundary, in the same row group  frame ends with its error (section
                                               10.12)
   request while partition 0 of the first      order free: the target group is
   engine begins the first CTU of the next     either group, and the boundary
   row group                                   rule applies to the one taken
   request as partition 0 of the first engine  the request lapses whichever group
   ends the frame's second-to-last row group   is the target, because fewer than
                                               two groups follow, and the frame
                                               runs to its end
   ENABLE or PREEMPT cleared in the cycle of   the request stands and is carried
   a request                                   out, and the suspended frame
                                               resumes and finishes
   reservation dropped, or its holder          the request stands and is carried
   started, after a request                    out
   channel disabled while a frame is           the suspension completes, and the
   suspending                                  frame resumes while RUN is 1 and
                                               retires before the channel reports
                                               IDLE
   RUN cleared while a frame is suspending     the suspension completes, and the
                                               frame resumes once RUN is 1 again
   CONTROL written while a request is pending  the request is not affected,
                                               PREEMPT is taken as in section
                                               5.4, and no other frame of the
                                               channel is requested until the
                                               request ends
   SAVE_BASE written while a frame is          ignored, OKAY, STATUS.LOCKED set,
   suspending or suspended                     because the channel is busy
   two qualifying frames of one channel on     only the frame whose gang has the
   the reserved block                          lowest first engine is requested
   completion write fails for good while a     the suspension completes, and the
   younger frame of the channel is suspending  frame is then discarded without
                                               resuming
   save write fails after an error dropped     the frame ends with status WRITE
   the suspension
   ==========================================  ==================================

12. Internal Interfaces
=======================

This section is informative for the users of the block and normative for its
units.

12.1 Scheduler and Registers
----------------------------

jk_regs gives jk_sched every channel's configuration, the doorbell indices,
CONTROL.RUN, each channel's ENABLE and PREEMPT, WATCHDOG_LIMIT and
PREEMPT_THRESHOLD. jk_sched gives jk_regs the block-owned indices, each
channel's BUSY and STOPPED, the owner table for ENGINE_BUSY, and the
following one-cycle events: a frame retired (channel, failed), a frame became
visible (channel, tag, status word), a completion write failed for good
(channel, tag, status word), a suspension completed (channel), and per
channel the bins and engine count of each cycle. A CFG write of DESC_CONSUMER or OUT_PRODUCER
is passed to jk_sched as a one-cycle write with its value.

12.2 Scheduler and Record Writer
--------------------------------

At the start of a frame jk_sched gives jk_rec, for each engine of the gang,
the channel, the ring index of the slice's region and its size. jk_rec writes
each record of engine e at the next 8 bytes of that region and reports, per
engine, that the lane has ended and every write has its response, and whether
any failed. jk_sched hands each completion entry to jk_rec as 64 bytes with
its channel and ring index, and jk_rec answers once the entry's write
response has arrived, with its outcome. jk_rec may accept a new entry before
an older one has been answered, and it answers in order.

The record lane of an engine also carries its save writes and, at a resume,
the committed byte count at which its records continue. The fields below
qualify a lane word.

.. table:: Lane fields of preemption

   ==============  =====  ======================================================
   Field           Bits   Meaning
   ==============  =====  ======================================================
   m_lane_save     1      the word is written as 8 bytes at the address below
                          instead of the next 8 bytes of the region
   m_lane_address  37     address bits 39:3 of a save word
   m_lane_seek     1      the word's bits 31:0 give the offset in the slice's
                          region of the next record, sent first on a resumed
                          lane
   ==============  =====  ======================================================

An engine issues every record before its first save word, so records and
save words never share a 64-byte line. A line that the lane fills only in
part is written with the strobes of its written words, which leaves the other
bytes in memory as they were. jk_rec reports the end of the save writes and
their outcome per engine as it does for records, and the memory interface
checks each save write against the channel's window.

12.3 Scheduler and Slice Engines
--------------------------------

jk_sched starts an engine with the frame's fields and, for preemption, the
two fields below. The suspension of a running frame then takes the signals of
the second table, one field per engine.

.. table:: Start fields of preemption

   ==================  =====  ===================================================
   Field               Bits   Meaning
   ==================  =====  ===================================================
   start_resume        1      the start resumes a suspended frame on a new gang
   start_save_address  40     byte address A of the channel's save area
   ==================  =====  ===================================================

.. table:: Suspension signals

   ====================  ====  ========  ============================================
   Signal                Bits  To        Meaning
   ====================  ====  ========  ============================================
   suspend_ready         1     jk_sched  the first engine's partition 0 has begun a
                                         CTU since the start or resume
   remaining_bits        35    jk_sched  the sum of 8L - C over the engine's
                                         partitions
   suspend_request       1     engine    one-cycle request to the first engine
   suspend_answer_valid  1     jk_sched  the first engine's answer
   suspend_answer_take   1     jk_sched  the boundary is used, or 0 when j > G - 3
                                         and the request lapses
   suspend_answer_group  8     jk_sched  target group j
   suspend_group_valid   1     engine    j sent to every engine of the gang
   suspend_group         8     engine    target group j
   suspend_done          1     jk_sched  the engine's save writes are issued and its
                                         lane has ended
   ====================  ====  ========  ============================================

jk_sched applies the remaining-bits rule of section 10.9 when it makes the
request, from the sum of remaining_bits over the gang, and the first engine
applies the rule on j. The gang is freed once every engine has given
suspend_done and every lane and read of the gang has drained, as at retire.
An error flagged before that drops the suspension, and the engines then end
the frame as in section 10.4, including those that had finished their save.
A resume that fails a read or a header check is reported as an error with
status RESTORE.
