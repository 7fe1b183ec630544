=======================
Interface specification
=======================

The top level ``zf_slice`` is one slice of the memory-side cache. It sits
between the cluster L2s and a DDR5 memory controller and has four interfaces:
an AXI4 slave toward the L2s (upstream), an AXI4 master toward the memory
controller (downstream), an APB4 register port and one interrupt. Every port is
synchronous to the rising edge of ``clk``, and one synchronous active-low reset
``rst_n`` resets the whole slice. Variants C and U have exactly the same ports
and register offsets and differ only in what the downstream port carries and in
the registers that variant U alone uses.

Addresses are 48-bit byte addresses. The slice caches 128-byte blocks. Bits
[6:0] of an address are the offset in the block, bit 6 selects one of the two
64-byte sectors and bit 5 the 32-byte half of a sector. Data beats are 32 bytes
on both AXI ports, with byte ``k`` of a beat on data bits ``8k+7:8k`` and the
lowest address in byte 0.

This document gives what you see at the ports and registers. The internal
organization is given in the Slice specification and the compressed block
format in the Codec format document.


Parameters
==========

========== ============ ========= ==================================================
Name       Type         Default   Meaning
========== ============ ========= ==================================================
NUM_SETS   int unsigned 1024      Sets of the tag store, a power of two from 64 to
                                  1,024. The full build uses 1,024 (2 MiB data
                                  array) and the layout build 128 (256 KiB).
VARIANT    zf_variant_e VARIANT_C ``VARIANT_C`` (0) or ``VARIANT_U`` (1).
========== ============ ========= ==================================================

Both parameters default to the package values, which come from the defines
``ZF_NUM_SETS`` and ``ZF_VARIANT``. Elaboration stops with an error if a
parameter differs from its define, so you set the build with the defines.


Ports
=====

Clock, reset and interrupt
--------------------------

======= ==== ===== =================================================================
Name    Dir  Width Description
======= ==== ===== =================================================================
clk     in   1     Clock of the whole slice.
rst_n   in   1     Reset, synchronous, active low. Hold it low for at least 4 cycles.
irq     out  1     Interrupt, level, active high (see Interrupts).
======= ==== ===== =================================================================

Upstream AXI4 slave
-------------------

The AXI4 slave has all five channels. It has no user, region or ``wid``
signals.

=============== ==== ===== ===================================================
Name            Dir  Width Description
=============== ==== ===== ===================================================
s_axi_awid      in   6     Write ID
s_axi_awaddr    in   48    Write address
s_axi_awlen     in   8     Beats minus one
s_axi_awsize    in   3     log2 of bytes per beat
s_axi_awburst   in   2     Burst type
s_axi_awlock    in   1     Exclusive access
s_axi_awcache   in   4     Ignored
s_axi_awprot    in   3     Ignored
s_axi_awqos     in   4     Ignored
s_axi_awvalid   in   1     Write address valid
s_axi_awready   out  1     Write address ready
s_axi_wdata     in   256   Write data
s_axi_wstrb     in   32    Byte strobes, any pattern
s_axi_wlast     in   1     Last beat, not checked (see Write data)
s_axi_wvalid    in   1     Write data valid
s_axi_wready    out  1     Write data ready
s_axi_bid       out  6     Response ID
s_axi_bresp     out  2     OKAY (0) or SLVERR (2)
s_axi_bvalid    out  1     Response valid
s_axi_bready    in   1     Response ready
s_axi_arid      in   6     Read ID
s_axi_araddr    in   48    Read address
s_axi_arlen     in   8     Beats minus one
s_axi_arsize    in   3     log2 of bytes per beat
s_axi_arburst   in   2     Burst type
s_axi_arlock    in   1     Exclusive access
s_axi_arcache   in   4     Ignored
s_axi_arprot    in   3     Ignored
s_axi_arqos     in   4     Ignored
s_axi_arvalid   in   1     Read address valid
s_axi_arready   out  1     Read address ready
s_axi_rid       out  6     Read data ID
s_axi_rdata     out  256   Read data
s_axi_rresp     out  2     OKAY (0) or SLVERR (2), per beat
s_axi_rlast     out  1     Last beat of the burst
s_axi_rvalid    out  1     Read data valid
s_axi_rready    in   1     Read data ready
=============== ==== ===== ===================================================

Downstream AXI4 master
----------------------

The AXI4 master has the same signals and widths with the directions reversed.
The columns give the values the slice drives.

=============== ==== ===== ===================================================
Name            Dir  Width Description
=============== ==== ===== ===================================================
m_axi_awid      out  6     Write ID (see Downstream transactions)
m_axi_awaddr    out  48    Write address
m_axi_awlen     out  8     0 to 3
m_axi_awsize    out  3     Always 5 (32 bytes)
m_axi_awburst   out  2     Always INCR (1)
m_axi_awlock    out  1     Always 0
m_axi_awcache   out  4     Always 0x3 (normal, non-cacheable, bufferable)
m_axi_awprot    out  3     Always 0
m_axi_awqos     out  4     Always 0
m_axi_awvalid   out  1     Write address valid
m_axi_awready   in   1     Write address ready
m_axi_wdata     out  256   Write data
m_axi_wstrb     out  32    Always all ones
m_axi_wlast     out  1     Last beat of the burst
m_axi_wvalid    out  1     Write data valid
m_axi_wready    in   1     Write data ready
m_axi_bid       in   6     Response ID
m_axi_bresp     in   2     Write response
m_axi_bvalid    in   1     Response valid
m_axi_bready    out  1     Response ready
m_axi_arid      out  6     Read ID
m_axi_araddr    out  48    Read address
m_axi_arlen     out  8     0 to 3
m_axi_arsize    out  3     Always 5
m_axi_arburst   out  2     Always INCR (1)
m_axi_arlock    out  1     Always 0
m_axi_arcache   out  4     Always 0x3
m_axi_arprot    out  3     Always 0
m_axi_arqos     out  4     Always 0
m_axi_arvalid   out  1     Read address valid
m_axi_arready   in   1     Read address ready
m_axi_rid       in   6     Read data ID
m_axi_rdata     in   256   Read data
m_axi_rresp     in   2     Read response, per beat
m_axi_rlast     in   1     Last beat, not used (beats are counted)
m_axi_rvalid    in   1     Read data valid
m_axi_rready    out  1     Read data ready
=============== ==== ===== ===================================================

APB4 register port
------------------

============ ==== ===== ========================================================
Name         Dir  Width Description
============ ==== ===== ========================================================
apb_psel     in   1     Select
apb_penable  in   1     Access phase
apb_pwrite   in   1     Write transfer
apb_paddr    in   12    Byte offset in the 4 KiB register window
apb_pwdata   in   32    Write data
apb_pstrb    in   4     Write byte strobes
apb_pprot    in   3     Ignored
apb_prdata   out  32    Read data
apb_pready   out  1     Transfer complete
apb_pslverr  out  1     Transfer error, valid with ``apb_pready``
============ ==== ===== ========================================================


Upstream transactions
=====================

Supported requests
------------------

The slice serves 64-byte transactions, one sector of a block each. A request is
supported when its length is 2 beats (``len`` = 1), its beats are 32 bytes
(``size`` = 5) and one of these holds:

=========== ======================= ===================================================
Burst       Address alignment       Beat order
=========== ======================= ===================================================
INCR (1)    64 bytes                beat 0 holds bytes 0 to 31 of the sector, beat 1
                                    bytes 32 to 63
WRAP (2)    32 bytes                beat 0 holds the 32 bytes at the address (the
                                    critical beat), beat 1 the other half of the sector
=========== ======================= ===================================================

A WRAP request at a 64-byte aligned address therefore behaves like INCR. The
same beat order applies to write data. Every other request is unsupported (see
Unsupported requests).

Exclusive requests (``lock`` = 1) are served as normal requests and answered
OKAY. A write updates the block, and the OKAY response tells the master that
the slice has no exclusive monitor. ``cache``, ``prot`` and ``qos`` have no
effect.

Writes may carry any strobe pattern. Bytes whose strobe is low keep their
value. A write whose strobes are all low changes no byte, but it is otherwise
a write: on a miss it allocates the block, and it marks the block dirty.

In variant U the slice can only hold addresses below ``SMT_SIZE`` (see Memory
layout in variant U). A request at or above that address is answered like an
unsupported request.

Write data
----------

A request is accepted at its address handshake. W beats are accepted only
after the AW handshake of their write, never in the same cycle, and in the
order of the AW handshakes. ``s_axi_wready`` stays low while no accepted write
is waiting for data, so a master that presents W before AW waits until the AW
is taken. The slice counts the beats of a write by its ``awlen`` and does not
check ``wlast``. A ``wlast`` on a wrong beat is a protocol error whose outcome
is undefined.

The write response is sent after both beats have arrived and the write has been
performed in the cache.

Responses and ordering
----------------------

Read data and write responses with one ID leave in the order in which their
requests were accepted, separately for reads (R) and writes (B). A read and a
write with one ID are not ordered with each other. Responses with different
IDs can leave in any order.

The two beats of a read burst are never interleaved with beats of another
burst. ``s_axi_rvalid`` can be low for some cycles between them.

Requests to one block are performed in the order in which they are accepted,
whatever their IDs. When an AR and an AW handshake in the same cycle, the read
counts as the older one. The outcomes where requests meet are listed in
Meeting outcomes.

Unsupported requests
--------------------

An unsupported request is any request with a burst type other than INCR or
WRAP, a length other than 2 beats, a beat size other than 32 bytes, or an
address that breaks the alignment above. It gets SLVERR and does not touch the
cache or the counters:

* a read gets ``arlen`` + 1 R beats, all with SLVERR, ``rlast`` on the last
  and ``rdata`` zero;
* a write has all its ``awlen`` + 1 W beats accepted and discarded and gets one
  B response with SLVERR.

Unsupported requests take part in the per-ID response order like any other.

Flow control
------------

The slice holds at most 64 requests at once, reads and writes together, with
any mix of IDs. A request stays held from its address handshake until its last
R beat or its B response has been handshaked. While 64 are held,
``s_axi_arready`` and ``s_axi_awready`` are low. With ``s_axi_rready`` and
``s_axi_bready`` held low, the W beats supplied and ``READY`` set, the slice
accepts 64 requests before it stops.

Every ready of both AXI ports comes from registers. No output of a port
changes with an input of that port in the same cycle, so you can raise or
drop a valid between clock edges without changing a ready. Outside reset a
ready of the upstream port can be low only as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Ready low
     - For how long
   * - ``s_axi_arready`` and ``s_axi_awready`` while ``STATUS.READY`` is 0
     - reset and initialization, ``CTRL.ENABLE`` at 0, the variant U SMT
       clear and a whole-slice maintenance operation
   * - ``s_axi_arready`` and ``s_axi_awready`` while 64 requests are held
     - until the second cycle after the R or B handshake that frees an entry
   * - ``s_axi_arready`` and ``s_axi_awready`` while a maintenance step is
       shown
     - one cycle, while the step takes a free entry
   * - One of ``s_axi_arready`` and ``s_axi_awready`` while one entry is free
     - at most one cycle for a request offered alone (see below)
   * - Both, while an AR and AW pair waits for a second entry
     - at most 16 cycles
   * - ``s_axi_wready``
     - while no accepted write waits for data

While at least two entries are free, ``s_axi_arready`` and ``s_axi_awready``
are both high. While one entry is free, at most one of them is high, and AR
and AW take the last entry in turn. A channel whose valid is high while the
other's is low has the turn from the next cycle, so a request offered alone
waits at most one cycle for the last entry. When one request of an AR and AW
pair takes the last entry, the turn passes to the other channel. When an AR
and an AW have both waited since the cycle before and a second entry is on its
way (a last R beat or a B is offered, or an entry was freed in the cycle
before), both readies stay low for up to 16 cycles, so that the pair can be
taken in one cycle once the second entry frees.

``s_axi_wready`` does not depend on ``READY``, so clearing ``ENABLE`` never
strands a write that is already accepted.

No bound is given on the time from a request's acceptance to its response,
even when the memory answers within its latency. Under capacity pressure a
miss waits for victims to be written back and for free segments, so single
requests can wait many times longer than the mean.


Downstream transactions
=======================

Common rules
------------

Every downstream transaction is an INCR burst of 1 to 4 beats of 32 bytes with
all strobes set, and none crosses a 4 KiB boundary. The slice asserts
``m_axi_wvalid`` for a write no earlier than the cycle in which it first
asserts the write's ``m_axi_awvalid``, and does not wait for
``m_axi_awready`` before it does. W bursts follow the order of the AW
handshakes.

The slice never has two transactions with one ID outstanding in one
direction, so the memory may return R and B responses in any order across IDs.
It may also interleave the R beats of bursts with different IDs.
It never has a read and a write, or two writes, outstanding on overlapping
bytes. A read of an address waits for the B response of every earlier write to
it, and a write to an address waits for the last R beat of every earlier read
of it.

``m_axi_rready`` and ``m_axi_bready`` come from registers and can be low for
short periods, as given for each variant below. The memory must not hold back
a response of one ID for another (this is the usual AXI rule). Their behaviour
around reset is given in Reset.

Variant C
---------

Variant C moves raw 128-byte blocks. Every transaction is a 4-beat INCR burst
(``len`` = 3, ``size`` = 5) at the 128-byte aligned block address.

=========== ====== ====================== ===========================================
Traffic     Chan   ID                     Data
=========== ====== ====================== ===========================================
Fill        AR     {0, MSHR index}        the block, beat ``k`` holding bytes
                                          32k to 32k+31
Write-back  AW, W  {0, write-back table   the dirty block, same beat order
                   index}
=========== ====== ====================== ===========================================

At most 32 fills and 32 write-backs are outstanding. A fill always reads the
whole block, even when only one sector was requested. IDs with bit 5 set are
never used.

An R beat goes straight to the fill buffer when its bank is free, and
otherwise waits in an output register with a skid register behind it.
``m_axi_rready`` is low only while the skid register holds a beat. A beat
waits in the output register while the fill buffer bank it goes to is written
by a write-data merge or by a block from the tag pipeline, and a beat that
arrives meanwhile goes to the skid register. ``m_axi_rready`` is then low from
the next cycle until the cycle after the waiting beat is written, which is one
cycle unless the bank stays busy. Write responses pass through the same pair
of registers, and ``m_axi_bready`` is low only while the B skid register holds
a response. That happens only after a write response with SLVERR or DECERR:
the next response waits in the output register while the error of the failed
write is reported, for one cycle or longer while the fill walker reports an
error of its own, and a third response arriving in that time fills the skid
register.

Variant U
---------

Variant U keeps a compressed copy of the covered memory in DRAM. It moves
blocks as their stored segments and keeps three regions in DRAM, placed by the
layout registers:

* the sector mapping table (SMT), one 64-bit entry per 128-byte block at
  ``SMT_BASE + 8 x (address / 128)``;
* the segment heap from ``HEAP_BASE`` to ``HEAP_LIMIT``, holding runs of 1 to 4
  consecutive 32-byte segments;
* the free-run stacks, ``SMT_SIZE / 4`` bytes from ``STACK_BASE``, whose
  content is internal to the slice.

========== ========== ============================================================
Bits       Field      Meaning
========== ========== ============================================================
[2:0]      size       0 all-zero block, 1 to 3 compressed image, 4 raw
[5:3]      capacity   segments in the block's run (0 no run, 1 to 4)
[7:6]      reserved   zero
[47:8]     run base   first segment of the run, counted in 32-byte segments from
                      ``HEAP_BASE``
[63:48]    reserved   zero
========== ========== ============================================================

An entry of all zeros means an all-zero block with no run. A block of size
``n`` from 1 to 4 is held in the first ``n`` segments of its run at
``HEAP_BASE + 32 x run base``. Sizes 1 to 3 hold the compressed image and size
4 the raw block, in the segment order given in Codec format, section Words and
segments. The entries
of one 32-byte SMT line cover four consecutive blocks, entry ``i`` in bits
``64i+63:64i``.

The slice issues these transactions:

================= ====== ================= ========================================
Traffic           Chan   ID                Burst
================= ====== ================= ========================================
Block read        AR     {0, MSHR index}   ``n`` beats at the start of the run,
                                           ``n`` = size 1 to 4
Block write       AW, W  {0, y}            ``n`` beats at the start of the run,
                                           ``n`` = new size 1 to 4
SMT line read     AR     {1, x}            1 beat, one 32-byte SMT line
SMT line write    AW, W  {1, x}            1 beat, one 32-byte SMT line
Stack refill      AR     {1, x}            1 beat in the stack region
Stack spill       AW, W  {1, x}            1 beat in the stack region
SMT clear         AW, W  {1, x}            1 beat of zeros per SMT line, at enable
================= ====== ================= ========================================

The slice chooses the low bits ``x`` of the metadata IDs and ``y`` of the
block writes. At most 40 block reads and writes are outstanding together, and
at most 16 SMT line reads and 16 SMT line writes. A block of size 0
moves no data: its fill reads only the SMT entry, and its write-back writes
only the SMT entry. A block gets a run of exactly its size the first time it is
written back with data. A later write-back that no longer fits the run frees it
and takes a run of capacity 4. A block keeps its run when its size drops. No
run crosses a 4 KiB boundary.

``m_axi_bready`` is high outside reset. R beats enter the memory-side store
through a register with a skid register behind it, and ``m_axi_rready`` is low
only while the skid register holds a beat.

The heap is full when no run of the needed capacity can be had below
``HEAP_LIMIT``. The write-back then waits, ``STATUS.HEAP_WAIT`` is set, an
error log entry of kind 7 is made and ``IRQ_STATUS.HEAP_EXHAUSTED`` is set.
Raising ``HEAP_LIMIT`` lets the write-back continue. No block takes more than
7 heap segments and a 4 KiB page leaves at most 3 segments unused at its end,
so a heap of 1.8 times the covered memory never runs out.

Downstream errors
-----------------

The responses SLVERR and DECERR are errors. OKAY and EXOKAY are success.

================================ ==========================================================
Failed transaction               Outcome
================================ ==========================================================
Fill or block read (any beat)    Every target of the miss gets SLVERR (both R beats of a
                                 read, the B of a write) and the block is not installed.
                                 Writes among the targets are not performed. Log kind 5.
Write-back or block write        The slice treats the block as written, so an evicted
                                 block is gone and a cleaned block stays clean. Its
                                 memory copy is undefined until the block is written
                                 back again. Log kind 6.
SMT line read (U)                Handled like a failed block read for every fill that
                                 needs the line. A write-back that needs it is dropped
                                 and logged as kind 6.
SMT line write or SMT clear (U)  The line is lost, and the blocks it maps read
                                 undefined data afterwards. Log kind 6.
Stack spill (U)                  The free runs in that beat, and in any beat of the
                                 same stack spilled after it, are lost from the heap.
                                 Log kind 6.
Stack refill (U)                 The free runs in that beat are lost from the heap.
                                 Log kind 5.
================================ ==========================================================

Every failed transaction sets ``IRQ_STATUS.DOWNSTREAM_ERROR``. The slice does
not retry.


Register map
============

Access rules
------------

The registers are 32 bits wide in a 4 KiB window. ``apb_paddr[1:0]`` is
ignored, so every access reaches the whole register. ``apb_pprot`` is ignored.
Each set bit of ``apb_pstrb`` writes one byte of the register. A byte whose
strobe is low keeps its value, and a trigger or clear bit in it has no effect.

A transfer completes with at most 3 wait states, and with at most 8 when its
setup phase falls within the first 4 cycles after ``rst_n`` rises. Registers
can be used from then on, also during initialization.

``apb_pslverr`` is set, and a write has no effect, for:

* a write to a read-only register (RO), whatever its strobes;
* an access to an offset that has no register, which reads zero;
* in variant C, an access to a layout register (0x040 to 0x064), which reads
  zero;
* a write that the register refuses in its present state, as given for
  MAINT_CTRL, MAINT_ADDR and the layout registers below.

A read of a write-only register (WO) returns zero without error. Reserved bits
read as zero and ignore writes.

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO write-only,
W1T write 1 to trigger (reads 0 unless given otherwise).

Register summary
----------------

============ ================ ====== ============ ==================================
Offset       Name             Access Reset        Content
============ ================ ====== ============ ==================================
0x000        ID               RO     0x5A464C43   "ZFLC"
0x004        CONFIG           RO     build        build configuration
0x008        CTRL             RW     0x00000002   enable and compression control
0x00C        STATUS           RO     0x00000000   state of the slice
0x010        IRQ_STATUS       W1C    0x00000000   interrupt causes
0x014        IRQ_ENABLE       RW     0x00000000   interrupt mask
0x020        MAINT_CTRL       RW     0x00000000   maintenance operation
0x024        MAINT_ADDR_LO    RW     0x00000000   block address [31:7]
0x028        MAINT_ADDR_HI    RW     0x00000000   block address [47:32]
0x040        SMT_BASE_LO      RW     0x00000000   SMT base [31:12] (U)
0x044        SMT_BASE_HI      RW     0x00000000   SMT base [47:32] (U)
0x048        SMT_SIZE_LO      RW     0x00000000   covered memory size [31:16] (U)
0x04C        SMT_SIZE_HI      RW     0x00000000   covered memory size [47:32] (U)
0x050        HEAP_BASE_LO     RW     0x00000000   heap base [31:12] (U)
0x054        HEAP_BASE_HI     RW     0x00000000   heap base [47:32] (U)
0x058        HEAP_LIMIT_LO    RW     0x00000000   heap end [31:12] (U)
0x05C        HEAP_LIMIT_HI    RW     0x00000000   heap end [47:32] (U)
0x060        STACK_BASE_LO    RW     0x00000000   stack region base [31:12] (U)
0x064        STACK_BASE_HI    RW     0x00000000   stack region base [47:32] (U)
0x080        ERRLOG_STATUS    RO     0x00000000   error log fill level
0x084        ERRLOG_INFO      RO     0x00000000   head entry kind, source, detail
0x088        ERRLOG_ADDR_LO   RO     0x00000000   head entry address [31:0]
0x08C        ERRLOG_ADDR_HI   RO     0x00000000   head entry address [47:32]
0x090        ERRLOG_POP       WO     0x00000000   removes the head entry
0x100-0x164  counters         RO     0x00000000   see Counters
============ ================ ====== ============ ==================================

Every other offset has no register.

Identification
--------------

``ID`` always reads 0x5A464C43. ``CONFIG`` describes the build:

======= =============== ==========================================================
Bits    Field           Value
======= =============== ==========================================================
[0]     VARIANT         0 variant C, 1 variant U
[3:1]   reserved        0
[7:4]   SETS_LOG2       log2(NUM_SETS) - 6 (4 at 1,024 sets, 1 at 128 sets)
[15:8]  MSHRS           32
[23:16] REQ_ENTRIES     request-table entries divided by 4 (16)
[31:24] reserved        0
======= =============== ==========================================================

CONFIG reads 0x00102040 for variant C at 1,024 sets and 0x00102041 for
variant U.

Control and status
------------------

``CTRL`` (0x008) holds these fields:

====== ============== ====== ===================================================
Bits   Field          Access Meaning
====== ============== ====== ===================================================
[0]    ENABLE         RW     1 lets the slice accept upstream requests
[1]    COMP_ENABLE    RW     1 lets recompression start (reset 1)
[8]    COUNTER_CLEAR  W1T    1 clears the event counters
====== ============== ====== ===================================================

Setting ``ENABLE`` starts operation as given in Enable sequence. Clearing it
stops the acceptance of AR and AW from the cycle after the write completes.
Requests already accepted are completed, including the W beats still to come,
and the cache keeps its contents. Setting it again resumes acceptance without
any initialization. Background work and maintenance go on while ``ENABLE`` is
0.

When ``COMP_ENABLE`` is 0, no recompression starts, and blocks leaving their
pool are neither queued nor counted as dropped. A recompression already started finishes or aborts as
usual. Compressed blocks stay readable. Installs are always raw, whatever the
bit. In variant U the bit does not affect the format of write-backs, which are
always compressed.

Writing 1 to ``COUNTER_CLEAR`` sets every event counter to zero in the cycle
after the write. An event in that cycle can be lost. The pool occupancy
registers are not cleared.

``STATUS`` (0x00C) holds these fields:

====== ================== ===========================================================
Bits   Field              Meaning
====== ================== ===========================================================
[0]    INIT_DONE          the internal initialization after reset has finished
[1]    READY              upstream acceptance is open: INIT_DONE and ENABLE are set,
                          variant U has cleared its SMT, and no whole-slice
                          maintenance operation runs
[2]    MAINT_BUSY         a maintenance operation runs
[3]    HEAP_WAIT          variant U: a write-back waits for heap space
[4]    BACKGROUND_PAUSED  background work (ticks, recompression, reclaim) is paused
                          because the slice is idle
====== ================== ===========================================================

Interrupts
----------

``IRQ_STATUS`` (0x010) and ``IRQ_ENABLE`` (0x014) have one bit per cause:

====== ================ ===========================================================
Bit    Cause            Set when
====== ================ ===========================================================
[0]    UNCORRECTABLE    an uncorrectable error is found (log kinds 1 to 4, 8 to 11)
[1]    DOWNSTREAM_ERROR a downstream response is SLVERR or DECERR (kinds 5, 6)
[2]    HEAP_EXHAUSTED   variant U: a write-back starts waiting for heap space (kind 7)
[3]    MAINT_DONE       a maintenance operation completes
[4]    ERRLOG_OVERFLOW  an error log entry is dropped because the log is full
====== ================ ===========================================================

A cause sets its bit in ``IRQ_STATUS`` whatever ``IRQ_ENABLE`` holds. Writing 1
to a bit of ``IRQ_STATUS`` clears it, and when a cause occurs in the same cycle
the bit stays set. ``irq`` is registered and equals the OR of
``IRQ_STATUS & IRQ_ENABLE`` one cycle later.

Maintenance
-----------

``MAINT_CTRL`` (0x020) holds these fields:

======= ====== ====== ==============================================================
Bits    Field  Access Meaning
======= ====== ====== ==============================================================
[1:0]   OP     RW     1 clean, 2 invalidate, 3 clean-invalidate
[4]     WHOLE  RW     0 the block in MAINT_ADDR, 1 the whole slice
[31]    START  W1T    1 starts the operation given by OP and WHOLE of the same
                      write. With the strobe of byte 0 low, the OP and WHOLE
                      held in the register are used. Reads return MAINT_BUSY.
======= ====== ====== ==============================================================

``MAINT_ADDR_LO`` bits [31:7] hold address bits [31:7] in place, and bits
[6:0] read zero. ``MAINT_ADDR_HI`` bits [15:0] hold address bits [47:32].

======================= ===========================================================
Operation               Effect on a resident block
======================= ===========================================================
Clean                   a dirty block is written back and stays resident, clean
Invalidate              the block is removed without write-back, so a dirty block's
                        writes are lost and later reads return the memory copy
Clean-invalidate        a dirty block is written back, then the block is removed
======================= ===========================================================

A block that is not resident is left alone. The operation completes, and
``MAINT_BUSY`` falls and ``IRQ_STATUS.MAINT_DONE`` is set, only when every
write-back it issued has its B response, so memory holds the data when you see
it done. A failed write-back is logged and the operation still completes.

A whole-slice operation stops upstream acceptance, waits until every accepted
request has been answered and all internal work has drained, applies the
operation to every block, and then reopens acceptance. Its invalidating forms
also rebuild the free lists and the replacement pools, which recovers storage
counted as leaked. In variant U the clean forms of a whole-slice operation
also write back every dirty SMT line, so that afterwards memory holds every
block through the SMT. A by-address operation leaves the SMT line in the
metadata cache.

A write of 1 to ``START`` is refused with ``apb_pslverr`` when:

* ``MAINT_BUSY`` is set (the running operation is not affected);
* the ``OP`` that ``START`` would use is 0;
* ``INIT_DONE`` is 0.

While ``MAINT_BUSY`` is set, every write to ``MAINT_CTRL``, ``MAINT_ADDR_LO`` and
``MAINT_ADDR_HI`` is refused, so the operands stay stable. Maintenance runs
whether ``ENABLE`` is set or not.

Memory layout in variant U
--------------------------

================ ============ ======================================================
Register pair    Granularity  Meaning
================ ============ ======================================================
SMT_BASE         4 KiB        base of the SMT region
SMT_SIZE         64 KiB       size of the covered memory, which holds addresses 0
                              to SMT_SIZE - 1 (the SMT region is SMT_SIZE / 16
                              bytes)
HEAP_BASE        4 KiB        first byte of the segment heap
HEAP_LIMIT       4 KiB        first byte past the heap
STACK_BASE       4 KiB        base of the free-run stack region, SMT_SIZE / 4 bytes
================ ============ ======================================================

Each pair holds a 48-bit byte address or size. The ``_LO`` register holds bits
[31:12] (bits [31:16] for SMT_SIZE) in place, and its lower bits read zero. The
``_HI`` register holds bits [47:32] in [15:0].

The layout registers can be written only while ``ENABLE`` is 0. A write while
``ENABLE`` is 1 is refused, except to the HEAP_LIMIT pair. A write to
``HEAP_LIMIT_LO`` is held until the next write to ``HEAP_LIMIT_HI``, which
updates the whole limit in one cycle. Reads return the limit in use. While
``ENABLE`` is 1 the limit can only be raised, and a write to ``HEAP_LIMIT_HI``
that would lower it is refused and drops the held low half.

The slice does not check the layout. The three regions must not overlap,
``SMT_SIZE`` must not be zero and ``HEAP_LIMIT`` must lie above ``HEAP_BASE``.
Otherwise the results are undefined. The SMT is cleared only at the first
enable after reset, so changing the layout after that makes memory contents
undefined until the next reset.

Error log
---------

The error log is a FIFO of 8 entries. Every uncorrectable error, downstream
error and heap exhaustion makes one entry. Corrected errors and unsupported
upstream requests make none. When the log is full a new entry is dropped, the
oldest entries are kept, ``ERRLOG_STATUS.OVERFLOW`` is set and
``IRQ_STATUS.ERRLOG_OVERFLOW`` is set. ``ERRLOG_STATUS`` (0x080) holds these
fields:

====== ========= ===================================================================
Bits   Field     Meaning
====== ========= ===================================================================
[3:0]  COUNT     entries held, 0 to 8
[8]    OVERFLOW  an entry was dropped since the log was last emptied. A pop that
                 empties the log clears it.
====== ========= ===================================================================

``ERRLOG_INFO`` holds the kind in [3:0], the source in [7:4] and the detail in
[23:8] of the head entry, and ``ERRLOG_ADDR_LO`` and ``ERRLOG_ADDR_HI`` its
address (bits [31:0], and bits [47:32] in [15:0]). An empty log reads zero in
all three. Writing 1 to bit 0 of ``ERRLOG_POP`` removes the head entry. A pop
of an empty log has no effect. New entries go to the tail, so the head stays
stable until you pop it.

Entries are logged in the order in which the units report their errors to the
control unit, which takes every report in the cycle it is made. Reports of one
cycle from several units are logged in a fixed unit order: upstream port, tag
pipeline, allocator, replacement engine, recompression controller, miss
engine, memory-side store, data array. A unit can report an error some cycles
after it detects it, and that delay is not the same in every unit, so two
errors found close together by different units can be logged in either order.

A unit that finds errors faster than the control unit takes its reports holds
them and reports one a cycle. The replacement engine holds the damaged words
found in four cycles, and the memory-side store holds two reports of each kind
of failure and one damaged line behind the line whose entries are being
reported. A report beyond these is dropped and sets ``OVERFLOW`` and
``IRQ_STATUS.ERRLOG_OVERFLOW`` as a full log does, and its error is still
counted.

==== =============================== ======= ==================== =====================
Kind Event                           Source  Address              Detail
==== =============================== ======= ==================== =====================
1    data uncorrectable              1, 2,   block address        segment pointer
                                     5, 6
2    tag entry uncorrectable         2       set index in place   tag ID
3    segment pointer uncorrectable   2       block address        [1:0] pointer index
4    link next pointer uncorrectable 2       set index in place   node index
5    downstream error on a read      6, 7    downstream address   [1:0] response,
                                                                  [3:2] traffic class
6    downstream error on a write     6, 7    downstream address   as kind 5
7    heap exhausted (U)              7       block address        [2:0] capacity needed
8    write-back discarded, damaged   6       block address        0
     data
9    free list or stack              3, 7    0                    list number
     uncorrectable
10   replacement word uncorrectable  4       0                    tag ID
11   metadata-cache entry            7       SMT line address     0
     uncorrectable (U)
==== =============================== ======= ==================== =====================

Kind 0 means no entry. A damaged word found while a dirty block is read for
write-back makes one entry of kind 8 and none of kind 1. The tag pipeline logs
kind 1 for a masked write that leaves a damaged word in place, one entry for
every segment that keeps such a word, and for a compressed block that it
drops, with the first damaged segment (the block's first segment for a format
error). A block dropped with several damaged segment pointers makes one kind 3
entry for each of them, in ascending pointer index, and each counts as one
uncorrectable error. Only the operation that drops the block makes these
entries, so a damaged pointer found by several operations makes one. "In
place" means that the set index sits at address bits [SET_W+6:7] and the other
bits are zero.

Source codes name the unit whose operation found the event: 1 upstream port
(hit data), 2 tag pipeline, 3 allocator, 4 replacement engine, 5 recompression
controller, 6 miss engine and 7 memory-side store. Code 0 belongs to the data
array, which logs no events of its own. Traffic classes are 0 block
data, 1 SMT line, 2 stack and 3 SMT clear. List numbers are 0 to 15 for
the segment free lists of the 16 data banks, 16 to 19 for the node free lists
of the four link banks and 20 to 22 for the free-run stacks of capacity 1 to 3.

Counters
--------

Counters are 32-bit, read-only and wrap. Event counters are cleared by reset
and by ``CTRL.COUNTER_CLEAR``. The four occupancy registers give the current
number of blocks in a pool and are not affected by ``COUNTER_CLEAR``.
Upstream counts are per accepted supported request.

====== ======================= =========================================================
Offset Name                    Counts
====== ======================= =========================================================
0x100  READ_HITS               reads that found the block resident, or merged into a
                               store-back or growth MSHR
0x104  READ_MISSES             reads that opened or merged into a fill MSHR
0x108  WRITE_HITS              writes, counted like READ_HITS
0x10C  WRITE_MISSES            writes, counted like READ_MISSES
0x110  COMPRESSED_READ_HITS    read hits that were served through the decompressor
                               (block size 0 to 3)
0x114  STORE_BACKS             compressed blocks installed raw after a read hit
0x118  GROWTH_INSTALLS         compressed blocks installed raw after a write hit
0x11C  RECOMP_STARTED          recompressions that began reading the block
0x120  RECOMP_COMMITTED        recompressions that committed, including those of size 4
                               that only mark the block incompressible
0x124  RECOMP_ABORTED          recompressions abandoned (block touched, no segments,
                               uncorrectable data)
0x128  RECOMP_SKIPPED          queue entries dropped without a read (block invalid or
                               replaced since the offer, already compressed,
                               incompressible, busy, a pending victim or under
                               recompression by another job)
0x12C  RECOMP_DROPPED          blocks not queued because the queue was full
0x130  EVICTIONS               blocks removed to make room (maintenance not counted)
0x134  WRITE_BACKS             dirty blocks written back, from evictions and maintenance,
                               including size 0 blocks in variant U
0x138  TICK_BACKLOG            ticks that waited behind an earlier tick
0x13C  POOL0_OCCUPANCY         blocks now in pool 0 (occupancy)
0x140  POOL1_OCCUPANCY         blocks now in pool 1 (occupancy)
0x144  POOL2_OCCUPANCY         blocks now in pool 2 (occupancy)
0x148  POOL3_OCCUPANCY         blocks now in pool 3 (occupancy)
0x14C  CORRECTED_ERRORS        single-bit errors corrected, in any protected RAM
0x150  UNCORRECTABLE_ERRORS    uncorrectable errors found, logged or dropped
0x154  LEAKED_SEGMENTS         1 per pointer dropped on a pointer error, 4 per tag entry
                               cleared on a tag entry error
0x158  DROPPED_ORPHAN_TAGS     evictions that found their tag cut off its set chain
0x15C  HEAP_EXHAUSTION_EVENTS  variant U: times a write-back started waiting for heap
0x160  METADATA_CACHE_HITS     variant U: SMT entry lookups that hit (zero in C)
0x164  METADATA_CACHE_MISSES   variant U: SMT entry lookups that missed (zero in C)
====== ======================= =========================================================

Since the last clear, and with no recompression in flight, RECOMP_STARTED
equals RECOMP_COMMITTED plus RECOMP_ABORTED.


Enable sequence
===============

After reset the slice initializes its own tables on its own. To bring it up:

1. Wait until ``STATUS.INIT_DONE`` reads 1. You can program registers before.
2. In variant U, program the layout registers.
3. Set ``CTRL.ENABLE`` (and ``IRQ_ENABLE`` as you need).
4. Wait until ``STATUS.READY`` reads 1, or simply issue requests, which wait
   for ``s_axi_arready`` and ``s_axi_awready``.

You can also set ``ENABLE`` before ``INIT_DONE``. In variant U the first
enable after reset writes zeros over the whole SMT region and empties the heap
before ``READY`` rises, so all covered memory then reads as zero. Later enables
do neither.

========================================= =============================================
Event                                     Bound
========================================= =============================================
INIT_DONE rises                           at most 4 x NUM_SETS + 256 cycles after
                                          ``rst_n`` rises (4,352 at 1,024 sets)
READY rises, variant C                    at most 4 cycles after the later of INIT_DONE
                                          and the APB write that set ENABLE
SMT clear starts, variant U               after the later of INIT_DONE, the ENABLE
                                          write and 256 cycles after ``rst_n`` rises
READY rises, variant U                    at most 16 cycles after the B response of
                                          the last SMT clear write
========================================= =============================================

The SMT clear writes ``SMT_SIZE / 512`` lines.


Reset
=====

The slice has one clock and one reset, so a reset always resets all of it.

While ``rst_n`` is low, every valid and ready output of both AXI ports and
``apb_pready`` are low, so no port accepts or offers a transfer, and ``irq``
is low. These outputs are forced low from the cycle in which ``rst_n`` is low,
not one cycle later.

A reset in mid-traffic drops every request in flight. No response is sent for
any request accepted before the reset, a write whose W beats were incomplete
is abandoned, and the cache contents are lost, including dirty blocks that had
not been written back. The upstream master must be reset with the slice, or
must treat every outstanding transaction as lost and have no write burst in
progress at the reset. The slice counts W beats by ``awlen``, so beats left
over from a cut burst would be taken as the data of the next accepted write. In variant U the memory
contents are lost as well, because the first enable clears the SMT.

Downstream, the slice drives no valid while in reset. From at most 4 cycles
after ``rst_n`` rises until ``INIT_DONE`` is set, and for at least 256 cycles,
it holds ``m_axi_rready`` and ``m_axi_bready`` high and discards every R beat
and B response, which belong to transactions issued before the reset. The
memory and interconnect must be reset together with the slice. A memory that
is not reset is tolerated only if it returns every outstanding response within
that window and no write burst was cut in mid-data, because a cut burst leaves
the downstream W channel expecting beats that never come. After ``INIT_DONE``
a response whose ID has no outstanding transaction is a protocol error with an
undefined outcome.

The first request after a reset is served normally once ``READY`` is set, and
an APB transfer in the first cycle after reset completes as given in Access
rules.


Meeting outcomes
================

This section lists, for every case where requests can meet on one address or
resource, which outcome you see or that the order is free. "Accepted" means
the AR or AW handshake. Hazards are tracked per 128-byte block, so two
requests to the two sectors of one block also meet.

Upstream requests
-----------------

=============================== =======================================================
Case                            Outcome
=============================== =======================================================
Read, then read, one block      Both return the block's value. Their responses follow
                                the per-ID rule only.
Read, then write, one block     The read returns the value before the write.
Write, then read, one block     The read returns the write's bytes, even when its
                                W beats arrive after the read was accepted. The read
                                waits for them.
Write, then write, one block    The younger write's bytes win where strobes overlap.
AR and AW in one cycle, one     The read is older: it returns the value before the
block                           write.
Two sectors of one block        Performed in acceptance order. Their bytes do not
                                overlap, so the result equals any order.
Different blocks of one set     The order is free. Each request is performed whole,
                                one at a time on the set.
Different blocks                The order is free.
Same ID, same direction         Responses in acceptance order.
Same ID, read and write         Not ordered with each other. The data outcome still
                                follows the one-block rules above.
=============================== =======================================================

Misses, recompression and growth
--------------------------------

=============================== =======================================================
Case                            Outcome
=============================== =======================================================
Requests to a block held by an  Up to four requests share one MSHR (the first and up
MSHR (miss, store-back or       to three merged). They are performed on the filled
growth)                         block in acceptance order, and a read returns exactly
                                the writes accepted before it. A fifth request waits
                                until the MSHR has installed the block and is then
                                looked up anew.
Miss to a block whose           The fill is not issued until the write-back has its B
write-back is outstanding       response, so it returns the written-back data.
Read hit on a block under       The read returns the block's value. The recompression
recompression                   is aborted if the read reaches the block before the
                                commit. Otherwise the read is served from the new
                                compressed copy (and counts as a compressed read hit).
Write to a compressed block     The write waits until the block is decompressed and
(growth)                        installed raw with the write merged, which can wait
                                for free segments. Its B follows the install. Later
                                requests to the block merge and see the write.
Read hit on a compressed block  The read is served at once through the decompressor.
                                The block is stored back raw when an MSHR and four
                                free segments are at hand, and later requests merge
                                into that MSHR until the store-back installs.
=============================== =======================================================

Maintenance
-----------

=============================== =======================================================
Case                            Outcome
=============================== =======================================================
By-address operation and        The operation is ordered with requests to its block
upstream requests to its block  like one more request. It takes its place when it
                                enters the ordering logic, which is after the APB
                                write that started it completes. Every request
                                accepted in or before the cycle in which that APB
                                write completes is performed before it. Every request
                                accepted after you have read MAINT_BUSY as 0 (or seen
                                MAINT_DONE) is performed after it. A request accepted
                                in between can fall on either side, but sees the
                                operation whole or not at all.
By-address operation on a block It waits until the miss and its merged requests are
with an open miss               done, and requests accepted after it wait for it.
Whole-slice operation and       Acceptance stops in the cycle after the START write
upstream requests               completes. Requests accepted before are completed and
                                answered first (you must accept their responses). The
                                operation completes before any later request is
                                accepted.
START while busy                Refused with apb_pslverr. The running operation goes
                                on unchanged.
=============================== =======================================================

Downstream
----------

=============================== =======================================================
Case                            Outcome
=============================== =======================================================
Two write-backs of one block    The second is not issued until the first has its B
                                response.
Read and write of one DRAM      A read waits for the B response of every earlier
address (both variants)         write that overlaps it, and a write waits for the last
                                R beat of every earlier read that overlaps it.
Freed run reused (variant U)    A freed run is written again only after its last read
                                has completed.
Responses in any order          Accepted across IDs. Same-ID order does not arise,
                                because an ID is never used twice at once.
=============================== =======================================================

Errors
------

=============================== =======================================================
Case                            Outcome
=============================== =======================================================
Uncorrectable data in a raw     Every R beat holding a byte of the damaged 64-bit word
block, read                     gets SLVERR. Other beats may get OKAY. The word stays
                                damaged.
Uncorrectable data in a raw     Bytes of undamaged words are written. A damaged word
block, write                    that is written with all 8 strobes set is repaired. A
                                damaged word written with some strobes low stays
                                damaged, and the write gets SLVERR.
Uncorrectable data in a         The request gets SLVERR on every beat (or its B) and
compressed block                the block is dropped. A write among them is not
                                performed. Later reads return the memory copy.
Dirty block with damaged data   Not written to memory. Memory keeps its older copy,
written back                    and kind 8 is logged.
Uncorrectable segment pointer   The block is dropped and the request gets SLVERR.
                                Later reads return the memory copy.
Uncorrectable tag entry         The entry is cleared, and the request that found it
                                goes on as if the entry were invalid. A dirty block in
                                it is lost, and reads of it return the memory copy.
Cut set chain                   Blocks beyond the cut are lost as for a tag entry
                                error. Each is counted as a dropped orphan tag when its
                                eviction finds it.
Failed fill                     See Downstream errors.
=============================== =======================================================

Every beat with SLVERR carries undefined data, except for unsupported requests,
whose read data is zero. A damaged data word is never returned with OKAY. A
lost tag entry or a cut chain can make a later read return the older memory
copy with OKAY, and its error log entry is how you learn of it.
