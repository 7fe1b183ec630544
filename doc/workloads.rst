Target workloads
================

The slice has five measured targets: read-hit latency, decompression share,
DRAM traffic of variant U, idle power and the recompression rate. Each target is measured on one of
the workloads below, and each workload is fixed here with its
generator, seeds, footprint, access pattern, read and write mix, length and
warm-up. The generators are in ``dv/cpp/workload``, so the top-level testbench
and the transaction model draw exactly the same requests. The workloads and
their shares were fixed before any figure was computed, and they are not
changed to meet a target.

Addresses in this document are upstream byte addresses starting at 0. Every
request is one 64-byte sector (a 64-byte INCR burst or a 2-beat WRAP of
32-byte beats), and every write carries full byte strobes unless stated
otherwise.

Data kinds
----------

The mixed workloads fill memory with five kinds of data. Every 4 KiB page
holds one kind. Each kind takes an equal share of the pages (a fifth each,
the first kinds in the table taking the remainder when the page count is not
a multiple of five), and the pages are shuffled with the workload's data seed
(Fisher-Yates with the generator below).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Contents of a 128-byte block
   * - Zero pages
     - All zero.
   * - Integer arrays
     - The integer pages take three forms in turn, in ascending page order:
       32-bit values from 0 to 15 (counts and flags); 32-bit ascending
       indices, where the element at page byte offset ``4e`` holds
       ``base + stride x e`` with a per-page base below 2^20 and a stride of
       1 to 4; 64-bit values below 2^20.
   * - Pointer structures
     - Four 32-byte nodes of four 64-bit fields: next pointer, child pointer
       (null one time in four), key below 2^24, value pointer. Pointers are
       8-byte aligned into a 1 GiB heap at ``0x00007F3A00000000``, so their
       upper 32 bits are common.
   * - Floats
     - Sixteen doubles of a smooth field. The element at page byte offset
       ``8x`` of page ``y`` holds
       ``300 + 20 sin(0.02 x + 0.001 v + phase(y)) cos(0.03 y)``, where ``v``
       is the block version.
   * - Random data
     - Uniformly random bytes.

A block's contents depend only on the data seed, its address and a version.
Version 0 is the initial image. Every write of the mixed request stream takes
the next version number (1, 2, ...) and writes the addressed sector of that
version of the block, so a written block keeps its kind.

The random numbers come from xoshiro256** seeded through splitmix64. A number
below a bound ``b`` is the next output modulo ``b``. Each block draws from its
own generator, seeded from the data seed, the block address and the version.

Request pattern
---------------

The mixed workloads issue requests in runs of 16. A run is one of these two
forms, each chosen with probability one half:

* a sequential stream of 16 sectors (1 KiB) from a uniformly chosen
  1 KiB-aligned address of the footprint;
* 16 scattered sectors, each at a uniformly chosen 64-byte-aligned address of
  the footprint.

Each request is a write with probability one quarter and a read otherwise,
unless the workload is read-only. The order of draws from the stream
generator is fixed by ``RequestStream`` in ``dv/cpp/workload``.

Every mixed workload starts with a write pass. It writes every block of the
footprint in ascending address order, sector 0 and then sector 1, with the
version 0 contents. Variant U memory reads as all zero after the enable bit is
set, so the write pass is what places the data in DRAM through the slice, and
both variants run it to stay comparable.

Read-hit latency
----------------

This is a directed measurement in variant C with compression enabled. Every
request is issued alone and completes before the next one starts. The DRAM
model is preloaded, so no write is needed to install a block. ``N`` is
NUM_SETS, and ``A(t, s) = (t x N + s) x 128`` is the block with tag ``t`` in
set ``s``.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Requests
   * - 1
     - Preload ``A(40, 6)`` with a compressible block (every word equal to
       ``0x12345678``, size 1), and ``A(t, 5)`` for ``t`` = 1 to 32 and
       ``A(41, 7)`` with random data (``make_block`` of kind random, seed 5,
       version 0).
   * - 2
     - Read sector 0 of ``A(40, 6)`` (miss), then sector 1 (raw hit, which sets
       its reference bit).
   * - 3
     - Read sector 0 of ``A(41, 7)``. The miss ticks the pools, the head of
       pool 0 is ``A(40, 6)`` with its reference bit set, so it moves to pool 1
       and is recompressed to size 1. Poll the recompression-committed counter
       until it reads 1.
   * - 4
     - Read sector 0 of ``A(t, 5)`` for ``t`` = 1 to 32 (32 misses). Blocks 1
       to 16 take primary ways 0 to 15. Block 17 takes a new node, block 18
       the free slot of that node, block 19 the next new node, which is
       linked at the chain head, and so on. The chain then holds, from the
       head, nodes with blocks (31, 32), (29, 30) ... (17, 18).
   * - 5
     - Measure one read of sector 0 of each block: ``A(1, 5)`` (raw, no
       chain), ``A(33 - 2k, 5)`` for ``k`` = 1 to 8 (raw, ``k`` links walked,
       its node at chain position ``k``), and ``A(40, 6)`` (compressed, primary
       way).

The latency is the number of cycles from the AR handshake to the first R
beat. The targets are 12 cycles for ``A(1, 5)``, ``12 + k`` for the block at
chain position ``k``, and the latency of ``A(1, 5)`` plus 6 for ``A(40, 6)``.
The tags 1 to 32 are below 256, so the partial tag of each (the XOR of its
8-bit groups) is the tag itself, and no two of them share one. A miss of step
4 therefore finds no partial match and walks no node, and each read of step 5
matches exactly one chained slot, so the block at chain position ``k`` is
reached by a walk of ``k`` nodes. None of the 32 blocks in set 5 is referenced
before step 5, so the ticks of step 4 leave them in pool 0 and raw.

Decompression share
-------------------

The working set is 1 MiB, half of the data array. The workload runs in
variant C with compression enabled, one request at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Footprint
     - 1 MiB from address 0 (256 pages, five data kinds in equal shares)
   * - Seeds
     - data seed 3, stream seed 4
   * - Warm-up
     - the write pass (16,384 writes), then 131,072 requests of the request
       pattern
   * - Measured
     - the next 262,144 requests of the same stream
   * - Mix
     - reads only after the write pass
   * - Figure
     - compressed read hits / read hits over the measured requests, from the
       counters cleared at the start of the measurement
   * - Target
     - at most 0.05

A size 0 block is read through the decompressor and so counts as a compressed
read hit.

The RTL measurement (``make test-top-full``, variant C at 1,024 sets) runs
this workload with a shorter warm-up and measured window: after the write pass,
16,384 requests of warm-up and the next 32,768 requests measured, an eighth of
the lengths in the table. At the full lengths the run would take more than 20
minutes of simulation. Footprint, seeds, mix and the single outstanding request
are unchanged. The ``test-top`` suite also runs a copy on 128 KiB at 128 sets
with 2,048 and 4,096 requests (``c_decompression_share``), which is a quick
check and not a measurement of the target.

Decompression share with cold misses
------------------------------------

The working set of the decompression share fits the array raw, so its
window has no miss, no tick moves a block and nothing is recompressed. This
second workload keeps the same working set, reuses part of it more often than
the rest, and sends a share of the reads to a cold region. The misses of the
cold reads tick the pools, so blocks change pool and are recompressed, and
hot blocks that were demoted and recompressed come back as compressed read
hits. The workload runs in both variants with compression enabled, one
request at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Footprint
     - the 1 MiB working set of the decompression share from address 0, and a
       cold region of 8 MiB from address 8 MiB that is never written, so it
       reads as zero in both variants
   * - Seeds
     - data seed 3 (the working set's contents), stream seed 9
   * - Warm-up
     - the write pass of the working set (16,384 writes), then 32,768 reads
       of the stream
   * - Measured
     - the next 32,768 reads of the same stream
   * - Pattern
     - every read is one sector at a uniformly chosen 64-byte-aligned
       address of its region. One read in eight goes to the cold region. Of
       the others, three in four go to the first 128 KiB of the working set
       and one in four to the whole working set
   * - Mix
     - reads only after the write pass
   * - Figure
     - compressed read hits / read hits over the measured reads, from the
       counters cleared at the start of the measurement, reported with the
       read misses, committed recompressions, store-backs and tick demotions
       of the same window
   * - Target
     - at most 0.05

Each read draws from the stream generator in this order: a number below 8,
which sends the read to the cold region when it is 0, then for a read of the
working set a number below 4, which picks the first 128 KiB when it is below
3, then the sector number within the chosen region. The generator is
``SkewedStream`` in ``dv/cpp/workload``, which the top-level cases
``c_decompression_share_skewed_full`` and ``u_decompression_share_skewed_full``
(``make test-top-full``, 1,024 sets) and ``traffic_estimate skew`` both use.
The lengths in the table are those of the RTL run, chosen so that each variant
finishes in about 20 minutes of simulation.

DRAM traffic
------------

The mixed workload runs once in variant U with compression enabled and once
in variant C with compression disabled (CTRL.COMP_ENABLE clear), which is the
uncompressed reference. The request stream is the same in both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Footprint
     - 16 MiB from address 0 (4,096 pages, 819 or 820 of each data kind),
       eight times the data array
   * - Seeds
     - data seed 1, stream seed 2
   * - Warm-up
     - the write pass (262,144 writes), then 262,144 requests of the request
       pattern
   * - Measured
     - the next 1,048,576 requests of the same stream
   * - Mix
     - a quarter writes, three quarters reads
   * - Figure
     - DRAM read bytes per upstream read, with every byte counted: block data,
       SMT lines and free-run stack beats. Fills caused by write misses are
       included. The ratio is the variant U figure over the variant C figure.
   * - Target
     - at most 0.7

The RTL measurement (``make test-top``) runs on the 128-set builds of both
variants. The footprint stays at eight times the data array, which is
2 MiB at 128 sets, and the warm-up and measured windows shrink with the array
to 32,768 and 131,072 requests after the write pass of 32,768 writes. Seeds,
mix, request pattern and the counting of bytes are as in the table. Upstream
requests are issued on random IDs with up to 64 outstanding, and the DRAM model
answers in 60 to 200 cycles. Variant C runs first and leaves its figure for
variant U, which also reads every block's stored size through the SMT after a
whole-slice clean.

Idle power
----------

This run follows a miss stream that leaves the recompression queue full. It
uses variant C with compression enabled and a DRAM latency of 100 cycles.

1. Preload the 64 blocks at ``128 i`` (``i`` = 0 to 63) with pointer
   structures (``make_block`` of kind pointer, seed 6, version 0) and the 64
   blocks at ``1 MiB + 128 i`` with random data of the same seed. One
   request at a time, read sector 0 of each of the first 64 blocks (64
   misses), then sector 1 of each (64 raw hits). The misses find only
   unreferenced heads, so every one of the 64 blocks is then in pool 0, raw,
   with its reference bit set.
2. Issue reads of sector 0 of the 64 blocks at ``1 MiB + 128 i`` back to back,
   with up to 64 in flight on IDs 0 to 63. Every miss ticks the pools and
   promotes one referenced block out of pool 0, which is offered to the
   recompression queue. The misses are expected to arrive faster than the
   compressor takes blocks, and the run checks that the queue did fill: the
   recompression-dropped counter must be nonzero at the end.
3. After the last R beat, keep both AXI ports and APB idle. From idle cycle 64
   to idle cycle 128, no datapath flop may toggle and no SRAM macro may be
   enabled.

Memory-side store rate
----------------------

This measurement drives the variant U memory-side store alone in its unit
testbench (``make test-mem_store``, case ``metadata_hit_rate``). The testbench
stands in for the miss engine on the block-transfer interface and for DRAM on
the downstream port. Every SMT line of the footprint is resident in the
metadata cache, so the figure is the rate of the store when its metadata hits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Footprint
     - blocks 0 to 255 (32 KiB), 64 SMT lines, half of the metadata cache
   * - DRAM
     - fixed latency of 58 cycles (100 ns at 575 MHz) for every read and
       write, all channels always ready, responses in any order
   * - Data
     - raw blocks (size 4) of random literals, drawn with seed 21
   * - Warm-up
     - one write-back of every block in ascending order, which gives each
       block a run of capacity 4, then one fill of every block
   * - Measured
     - 2,048 operations, each a fill or a write-back with probability one
       half, of a block drawn uniformly from the footprint with seed 22.
       A block with an operation still open is not drawn, and at most 32
       fills and 8 write-backs are open at once
   * - Figure
     - cycles from the first request handshake of the measured operations to
       the last read beat or write response, divided by 2,048
   * - Target
     - at most 4 cycles per block

Every write-back of the measured part fits its capacity-4 run, so no run is
allocated or freed. The testbench sends a write-back as its request followed
by its four data beats, so a write-back takes at least five cycles of the
block-transfer interface and the mix of fills and write-backs is what lets
the interface carry one block every 4 cycles.

Memory-side store rate with metadata misses
-------------------------------------------

This measurement drives the store alone in its unit testbench as above
(``make test-mem_store``, case ``metadata_miss_rate``). The footprint covers
twice as many SMT lines as the metadata cache holds, so about half of the
lookups miss, and it shows how far line misses overlap with each other and
with hits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Footprint
     - blocks 0 to 1,023 (128 KiB), 256 SMT lines, twice the metadata cache
   * - DRAM
     - fixed latency of 58 cycles for every read and write, all channels
       always ready, responses in any order
   * - Data
     - raw blocks (size 4) of random literals, drawn with seed 41
   * - Warm-up
     - one write-back of every block in ascending order, which gives each
       block a run of capacity 4
   * - Measured
     - 4,096 operations, each a fill or a write-back with probability one
       half, of a block drawn uniformly from the footprint with seed 42.
       A block with an operation still open is not drawn, and at most 32
       fills and 8 write-backs are open at once
   * - Figure
     - cycles from the first request handshake of the measured operations to
       the last read beat or write response, divided by 4,096, and the
       largest number of SMT line reads open at once
   * - Target
     - none set by the requirements

Miss fill rate
--------------

The miss engine must install fills as fast as the downstream data bus brings
them, 32 bytes per cycle, in variant C and in variant U. This is measured in
the miss engine's unit testbench (case fill install rate of ``make
test-miss``), where the engine alone sets the rate.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Build
     - unit testbench with ``NUM_SETS`` = 128, variant C and variant U
   * - Requests
     - 384 read misses of distinct blocks at consecutive block addresses from
       byte address ``0x2000000``, sector 0 and sector 1 in turn, one target
       per MSHR. A request ID is reused once its miss is answered.
   * - Issue
     - one MSHR open every three cycles. An open refused for want of an MSHR
       is retried at once.
   * - Memory
     - 58 cycles from the request to the first data beat, one 32-byte beat
       per cycle, no back-pressure. In variant U every block is read raw
       (size 4).
   * - Other sides
     - the allocator grants each reservation in a round trip of three
       cycles, as the allocator RTL does. Data port B, the install channel to
       the tag pipeline and the upstream port are always ready, and no
       install is replayed.
   * - Figure
     - bytes written through data port B per cycle over the middle half of
       the 1,536 port B writes (write 384 to write 1,152)
   * - Target
     - at least 32 bytes per cycle

Variant U runs the case a second time with compressed fills, so that every
block passes the fill decompressor. The requests start at byte address
``0x3000000``, and the blocks take two shapes in turn: a few random 32-bit
words among zeros, and runs of eight equal words. Before the run the engine
writes back one block of each shape, and the images its compressor makes
(one segment each) are what the memory side returns for every block of that
shape. Everything else is as in the table, and the target is the same.

The same rate is measured at the slice's ports by the top-level tests
``c_miss_bandwidth_58``, ``c_miss_bandwidth_200``, ``u_miss_bandwidth_58``
and ``u_miss_bandwidth_200`` (``make test-top``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Build
     - top-level testbench with ``NUM_SETS`` = 128, variants C and U,
       compression enabled
   * - Requests
     - 1,024 reads of sector 0 of distinct blocks at consecutive block
       addresses from ``0x100000``, on IDs 0 to 63 in turn, pushed at once
       into an empty cache
   * - Warm-up, variant U
     - both sectors of every block written with random data, then a
       whole-slice clean and invalidate, so that every block is stored raw
       (size 4) in its own run. Variant U moves no data for a block that was
       never written.
   * - Memory
     - fixed DRAM latency of 58 cycles, and of 200 cycles in the second
       test, responses in order, no back-pressure on either port
   * - Figure
     - DRAM read bytes of block data per cycle between the cycles at which a
       quarter and three quarters of the 128 KiB of fill data have arrived.
       SMT line reads are not counted.
   * - Target
     - at least 32 bytes per cycle at 58 cycles. The figure at 200 cycles is
       reported only.

Recompression rate
------------------

This is a directed measurement on the recompression controller alone, in its
unit testbench (``make test-recomp``). The tag pipeline, data port C and the
allocator are stand-ins that never hold back a request. The tag pipeline
answers a start or a commit 3 cycles after accepting it, and data port C
answers a segment command 3 cycles after accepting it and takes one command
per cycle. A reservation is granted in the cycle after it is accepted, and
free segments never run out.

1. With background work paused, offer 16 tag IDs, so that the queue is full.
   Each names a raw block whose four segments hold one of the worked examples
   of the Codec specification, in this rotation: array of 64-bit integers
   (size 3), alternating pair (size 2), mixed types (size 1), largest
   compressed image (size 3), all words equal (size 1) and one nonzero word
   (size 1).
2. Lift the pause. Every job must commit with its own tag, pointers and image.
3. The rate is the number of cycles from the first to the sixteenth commit
   answer, divided by 15.

A second run repeats steps 1 to 3 with the largest compressed image in all 16
blocks, which gives data port C its highest load (four reads and three writes
per block). The target for both runs is one block per 8 cycles, the rate at
which the compressor takes blocks.

Expected figures
----------------

The figures below are expected values, computed with the C++ transaction
model and the C++ codec before the memory-side store RTL exists. You can
reproduce them with ``make traffic-estimate``, which builds the model,
runs the workloads above and prints every table of this section. The model
serves one request at a time and finishes all background work (recompression
queue, reclaim to the low watermark) before the next request, so these are
figures for single-outstanding traffic. The model keeps at least 128 free
segments (its low watermark) and replaces metadata-cache lines by the tree
pseudo-LRU of the Slice specification. The SMT clear at enable comes before
the write pass and only writes, so it is not counted. No RTL measurement had
been run when these figures were computed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Expected (transaction model, make traffic-estimate)
     - Target value
   * - DRAM traffic ratio, variant U over variant C without compression
     - 0.960 (not met)
     - at most 0.7
   * - Decompression share, 1 MiB working set, variant C
     - 0.0000 (0 of 262,144 read hits)
     - at most 0.05
   * - Decompression share, 1 MiB working set, variant U
     - 0.0000 (0 of 262,144 read hits)
     - at most 0.05
   * - Decompression share with cold misses, variants C and U
     - 0.0466 (1,359 of 29,141 read hits)
     - at most 0.05

The read-hit latency and idle power targets depend on the pipeline and are
measured on the RTL only. The model checks that their directed sequences
produce the intended states: a raw hit at each chain position 0 to 8, a
compressed hit of size 1, and 64 referenced blocks promoted by the idle-power
miss stream.

The decompression share is zero because the working set fits the data array
raw. After the warm-up no request misses, so the pools never tick, no block
changes pool, and nothing is recompressed. The blocks compressed during the
warm-up were read then and stored back raw, so the measured reads find no
compressed block.

With cold misses the model gives the same figures in both variants. Over the
measured window 3,627 of the 4,002 cold reads miss, each miss demotes one
block, 3,889 recompressions commit and 1,359 compressed blocks are read
back and stored back raw. No block is evicted in the window, because the
working set and the cold blocks read so far still fit the array.
``traffic_estimate skew`` runs only this workload.

Block sizes
~~~~~~~~~~~

The codec sizes of the 131,072 blocks of the mixed workload's initial image
are:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Kind
     - Size 0
     - Size 1
     - Size 2
     - Size 3
     - Size 4
     - Mean segments
   * - Zero pages
     - 26,240
     - 0
     - 0
     - 0
     - 0
     - 0.00
   * - Integer arrays
     - 0
     - 0
     - 727
     - 16,745
     - 8,736
     - 3.31
   * - Pointer structures
     - 0
     - 0
     - 0
     - 26,208
     - 0
     - 3.00
   * - Floats
     - 0
     - 0
     - 0
     - 11
     - 26,197
     - 4.00
   * - Random data
     - 0
     - 0
     - 0
     - 0
     - 26,208
     - 4.00
   * - All
     - 26,240
     - 0
     - 727
     - 42,964
     - 61,141
     - 2.86

Note that a word-granular code finds nothing to share in doubles of a smooth
field or in ascending indices, because every word differs from every other
word of the block. The ascending-index third of the integer pages is stored
raw for that reason.

Traffic by build and kind
~~~~~~~~~~~~~~~~~~~~~~~~~

Over the 1,048,576 measured requests (786,927 reads), the four builds move
these DRAM read bytes per upstream read:

.. list-table::
   :header-rows: 1
   :widths: 32 12 12 12 12 12

   * - Build
     - Read hit rate
     - Block data
     - SMT
     - Free-run stacks
     - Total
   * - Variant U, compression on
     - 0.3517
     - 79.02
     - 28.56
     - 0.00
     - 107.58
   * - Variant C, compression off (reference)
     - 0.3431
     - 112.00
     - 0
     - 0
     - 112.00
   * - Variant U, compression off
     - 0.3431
     - 80.04
     - 28.85
     - 0.00
     - 108.89
   * - Variant C, compression on
     - 0.3517
     - 110.54
     - 0
     - 0
     - 110.54

By data kind, in bytes per upstream read of that kind:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12

   * - Kind
     - Variant C, compression off
     - Variant U data
     - Variant U SMT
     - Variant U total
     - Ratio
   * - Zero pages
     - 112.09
     - 0.00
     - 28.46
     - 28.46
     - 0.254
   * - Integer arrays
     - 111.78
     - 91.13
     - 28.53
     - 119.65
     - 1.070
   * - Pointer structures
     - 112.22
     - 83.08
     - 28.68
     - 111.76
     - 0.996
   * - Floats
     - 112.63
     - 111.22
     - 28.80
     - 140.02
     - 1.243
   * - Random data
     - 111.31
     - 109.88
     - 28.35
     - 138.23
     - 1.242

The expected ratio is 0.960, so the traffic target is not met on the stated
workload. Two effects add up:

* SMT lines cost 28.56 bytes per read, a quarter of a raw block. The metadata
  cache covers 512 blocks (64 KiB), and half of the runs scatter over a
  footprint 256 times larger, so 702,436 of the 912,433 SMT lookups (one per
  fill and one per write-back) miss and read a 32-byte line.
* Block data alone gives a ratio of 0.705. Floats, random data and the
  ascending integer arrays stay raw, and compression in the slice raises the
  read hit rate only from 0.3431 to 0.3517. Blocks are installed raw, and
  more than half of them leave the slice without ever being recompressed
  (293,355 recompression starts against 679,419 evictions).

Since the data bytes alone exceed 0.7 of the reference, no change to the
metadata cache or the SMT layout can meet the target on this workload by
itself. Meeting it needs both a metadata path that avoids most SMT line reads
on fills and write-backs and more compression of the data itself, for example
the base-delta codec listed as later work in the requirements.

Measured figures
----------------

The figures below were measured on the RTL with the workloads above. Each
measuring case prints a line ``figure: <name> = <value> (target <target>)``
and fails when its figure misses the target or cannot be measured.

.. list-table::
   :header-rows: 1
   :widths: 26 22 14 20 18

   * - Figure
     - Measured
     - Target
     - Make target
     - Size
   * - Decompression share
     - 0 (0 compressed of 32,768 read hits, no read miss in the window)
     - at most 0.05
     - ``test-top-full``
     - 1,024 sets, 1 MiB working set, windows shortened as stated above
   * - Decompression share with cold misses, variants C and U
     - 0.0466 in both (1,359 compressed of 29,141 read hits, 3,627 read
       misses, 3,889 recompressions committed, 1,359 store-backs, 3,627 tick
       demotions)
     - at most 0.05
     - ``test-top-full``
     - 1,024 sets, the stated workload
   * - DRAM traffic ratio, variant U over variant C without compression
     - above the target (figures in the README, Results)
     - at most 0.7
     - ``test-top``
     - 128 sets, footprint of eight arrays (2 MiB)

The decompression share agrees with the expected figure and for the same
reason: after the write pass every request of the window hits, so no tick moves
a block and nothing is recompressed.

With cold misses, both variants give exactly the figures of the
transaction model. The window has misses, every miss demotes one block, and
1,359 hot blocks that had been recompressed were read back through the
decompressor, so the figure measures the recompression policy. The runs
(``c_decompression_share_skewed_full`` and
``u_decompression_share_skewed_full``) took 1,272 s and 686 s of wall-clock
time on a machine with a load average between 30 and 47.

The DRAM traffic ratio misses its target on the RTL by about as much as the
transaction model expects. The RTL figures come from ``c_dram_traffic`` and
``u_dram_traffic`` (``make test-top``, suite's seeds, 128 sets), and the
README gives their DRAM read bytes per upstream read and the ratio under
Results. For the model's figures you run
``build/model_cpp/traffic_estimate 128`` after ``make traffic-estimate``.
Given a set count, the program runs the same requests at that size, one at
a time. Over the 98,221 measured reads the model gives:

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Model, 128 sets
     - Bytes per upstream read
   * - Variant C without compression, block data
     - 111.81
   * - Variant U, block data
     - 78.93
   * - Variant U, SMT lines
     - 27.95
   * - Variant U, free-run stack beats
     - 0.00
   * - Ratio
     - 0.956

Block data alone gives a ratio of 0.700 on the RTL, so the SMT line reads
decide the miss, as in the model. In ``u_dram_traffic`` the metadata cache
hits 14,025 of 120,014 SMT lookups. After the run a whole-slice clean
leaves every block readable through the SMT with the sizes of the codec.

The read hit rates of the RTL are below the model's:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Read hit rate
     - RTL
     - Model, 128 sets
   * - Variant C without compression
     - 0.1673
     - 0.346
   * - Variant U
     - 0.1803
     - 0.354

``c_dram_traffic`` and ``traffic_estimate`` count the two reasons for this
in variant C.

* The model serves one request at a time, so the second sector of a block in
  a sequential run hits the block that the first sector has just filled. In
  variant C, 21,551 of its 33,953 read hits (0.219 of the reads) come within
  64 requests of a miss of their block, nearly all from the very next
  request. The RTL case keeps up to 64 requests in flight, and 16,370 of its
  reads and 1,891 of its writes are accepted behind a miss of their block,
  while an earlier request to the block is still unanswered. Counted as
  hits, those reads would give a read hit rate of 0.3339. The counters
  show 17,642 misses beyond the fills, which are the requests that merged
  into an open MSHR and were counted as misses, as the Interface
  specification states for ``READ_MISSES`` and ``WRITE_MISSES``
  (``c_merge_counts`` checks it). The others were counted as hits. A request
  that finds the MSHR after its port B write has started is retried after
  the install and hits (Slice specification, Miss), which is the likely path
  but was not traced. Merges move no DRAM bytes.
* Variant C makes 92,869 fills in the RTL against 85,796 in the model, 8.2 %
  more, the same excess as in its block data bytes per read. No fill
  followed a fill of the same block within 64 requests, and 2,021 of
  the 2,048 raw blocks that fit the array are resident at the end, so
  neither quick re-fetches nor a smaller cache account for them. With one
  request at a time the design and the model fetch the same blocks (see
  Verification plan, Ticks, MSHR lifetimes and store answers), so the excess
  comes from requests in flight together. On a shorter run of the same
  workload the same section traces the excess to the order in which the
  slice accepts reads and writes, which the model in push order does not
  follow. ``c_dram_traffic`` does not run the model in handshake order.

In ``u_dram_traffic``, 18,507 reads (0.1884) are accepted behind an
unanswered request to their block. Its fills cannot be told apart at the
pins, because a fill of a size-0 block reads only its SMT line. The ratio of
the two variants agrees with the model's all the same.
