===================
Slice specification
===================

Zofingen-LLC is one slice of a compressed memory-side cache. It sits between
the cluster L2s and a DDR5 controller and holds 128-byte blocks in a data array
of 32-byte segments. Every resident block has one tag, and the tag reaches the
block's 0 to 4 segments through four segment pointers. A set has 16 primary
tags and can grow by chaining up to eight link nodes of two tags each, so it
holds up to 32 blocks. Blocks are installed raw and compressed with the
word-granular code of the Codec format when they leave their replacement pool,
so the array holds more data than its size while recently touched blocks are
read without decompression.

The whole slice runs on one clock (575 MHz target) with one synchronous
active-low reset. Two variants are built from the same RTL. Variant C moves raw
blocks over the downstream port. Variant U adds a memory-side store that keeps
a sector mapping table (SMT) in DRAM and moves compressed blocks as segments.
The ports, the AXI subset and the registers are given in the Interface
specification. Here you find what happens inside: the units, the storage
formats, the operations and their order, errors, reset, maintenance and the
memory-side store. Sizes are given for the full build (``NUM_SETS`` = 1,024)
and follow from ``NUM_SETS`` as listed in Sizes.


Block diagram
=============

::

      upstream AXI4 slave (256-bit data, 6-bit ID)              APB4
               |      ^                                           |
               v      | R, B                                      v
      +--------------------+    by-address maintenance   +--------------+
      |     zf_up_port     |<--------------------------->|   zf_ctrl    |
      | request table,     |                             | registers,   |
      | read/write buffers |                             | maintenance, |
      +--------------------+                             | counters,    |
          | lookups    ^ read data                       | error log    |
          v            |                                 +--------------+
  +----------+   +--------------------+  references, ticks,  +-----------+
  | zf_alloc |<->|    zf_tag_pipe     |  inserts, removals   |  zf_repl  |
  | segment  |   | set RAM, link RAM, |<-------------------->| 4 pools,  |
  | and node |   | pointer RAM,       |   global victims     | victims   |
  | lists    |   | walkers            |                      +-----------+
  +----------+   +--------------------+                          | pool
       ^           | hit   ^ installs, evictions,                 | changes
       |           | data  | recompression start/commit           v
       |           v       |                               +-------------+
       |   +--------------------------------+   port C     |  zf_recomp  |
       |   |         zf_data_array          |<------------>|  queue and  |
       |   | 16 segment banks, SECDED,      |              |  compressor |
       |   | ports A hit, B install,        |              +-------------+
       |   | C recompression, D eviction    |
       |   +--------------------------------+
       |     | A              ^ B        | D
       |     v                |          v
       |   read-path     +------------------------------------+
       |   decompressor  |              zf_miss               |
       |   (to read      | 32 MSHRs, fill buffers, write-back |
       |    buffer and   | buffer and address table, second   |
       |    fill buffer) | decompressor, U: two compressors   |
       |                 +------------------------------------+
       +----------------------------- | block transfers (0..4 segments)
         reservations, releases       v
                        variant C: adapter in zf_miss
                        variant U: zf_mem_store (SMT, metadata cache, heap)
                                      |
                      downstream AXI4 master (256-bit data, 6-bit ID)


Units and data flow
===================

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Module
     - Job
   * - Upstream port
     - ``zf_up_port``
     - AXI4 slave, 64-entry request table, per-ID response order, same-block
       hazards, read and write data buffers (one 64-byte slot per entry)
   * - Tag pipeline
     - ``zf_tag_pipe``
     - Set lookup, chain walks, installs and removals, pointer reads, dirty
       and size updates, busy and pending-victim checks, data commands
   * - Allocator
     - ``zf_alloc``
     - Free lists of segments (one per bank) and of link nodes (one per link
       bank), reservations, the release fence, reclaim requests
   * - Replacement engine
     - ``zf_repl``
     - Four pool FIFOs over all tag IDs, reference bits, ticks, global victim
       search, pending-victim table
   * - Recompression controller
     - ``zf_recomp``
     - 16-entry queue of blocks that changed pool, start, abort and commit
   * - Compressor
     - ``zf_compressor``
     - 16 bytes per cycle in, image and size out. One instance serves
       recompression, and in variant U two more serve write-backs
   * - Decompressor
     - ``zf_decompressor``
     - 32 bytes per cycle out, critical sector first. One instance on the
       read path, one on the downstream side (variant C write-backs,
       variant U fills)
   * - Miss engine
     - ``zf_miss``
     - 32 MSHRs with up to four targets each, fill buffers, install
       sequencing, 8 write-back data slots, 32-entry write-back address
       table, variant C downstream adapter
   * - Memory-side store
     - ``zf_mem_store``
     - Variant U only. SMT with a 512-entry metadata cache, run allocation
       in the DRAM heap, compressed block transfers
   * - Data array
     - ``zf_data_array``
     - 16 segment banks with SECDED, ports A to D, masked-write
       read-modify-write, bank enables only on access
   * - Control
     - ``zf_ctrl``
     - APB4 registers, initialization sequencing, maintenance sequencer,
       counters, error log, interrupt

Every connection between units is a SystemVerilog interface with modports and
valid/ready handshakes. Sizes, enums and records are in the package ``zf_pkg``.

A read request enters the request table and is looked up in the tag pipeline.
A raw hit reads its sector from the data array into the read buffer. A
compressed hit passes the block's segments through the read-path decompressor,
which writes the requested sector first. A miss opens an MSHR in the miss
engine, which reads the block downstream into its fill buffer, answers the
merged requests from there and installs the block raw through the tag pipeline
and data port B. Write data waits in the write buffer until its request is
performed on the data array or merged into a fill buffer. Evictions read their
block through port D into a write-back slot, from which the miss engine writes
it downstream, directly in variant C and through the memory-side store in
variant U. The replacement engine and the recompression controller run beside
this path and reach tag state only through the tag pipeline.


Storage
=======

Address split
-------------

Addresses are 48-bit byte addresses.

================ ====================== ===================================
Field            Bits (full)            Use
================ ====================== ===================================
Block offset     [6:0]                  bit 6 selects the sector, bits
                                        [6:5] the segment of a raw block
Set index        [SET_W+6:7] = [16:7]   selects the set
Tag              [47:SET_W+7] = [47:17] stored in the tag entry (``TAG_W``
                                        = 31 bits)
================ ====================== ===================================

Set rows and link nodes are held in four banks selected by set index bits
[1:0].

Tag IDs
-------

Every tag has a ``TAG_ID_W``-bit ID (15 bits at full size), which indexes the
pointer RAM and the replacement state.

=========== ======================== =======================================
Kind        ID                       Range
=========== ======================== =======================================
Primary     ``{0, set, way[3:0]}``   ``NUM_SETS`` x 16
Chained     ``{1, node, slot}``      ``NUM_NODES`` x 2, node of ``NODE_W``
                                     bits
=========== ======================== =======================================

A chained ID does not contain the set. A command by tag ID on a chained tag
reads the node first and takes the set from it.

Tag entry
---------

A tag entry is the same in the set row and in a link node. Its code covers the
whole entry. An all-zero entry is invalid, so an all-zero row is an empty set.

================= ============== ==============================================
Bits              Field          Meaning
================= ============== ==============================================
[TAG_W-1:0]       tag            address bits [47:SET_W+7]
[TAG_W]           valid          the entry holds a block
[TAG_W+1]         dirty          the block differs from memory
[TAG_W+4:TAG_W+2] size           0 all zero (no segment), 1 to 3 compressed
                                 segments, 4 raw
[TAG_W+5]         incompressible the last recompression gave size 4
================= ============== ==============================================

The entry is 37 data bits with a (44,37) code at full size and 40 bits with a
(47,40) code at 128 sets.

Set row
-------

One row of the set RAM holds a whole set. A row is always read and written
whole.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Field
     - Bits (full)
     - Meaning
   * - entry[0..15]
     - 16 x 44
     - The primary tag entries, each with its own code
   * - head
     - 13
     - Node index of the first node of the chain
   * - length
     - 4
     - Nodes in the chain, 0 to 8
   * - victim
     - 5
     - Rotating victim pointer over the 32 entries (see Set-local victim)
   * - chain_valid[0..15]
     - 16
     - Valid bit of every chained slot, in chain order
   * - partial[0..15]
     - 16 x 8
     - Partial tag of every chained slot, in chain order
   * - header code
     - 9
     - One (175,166) code over head, length, victim, chain_valid and partial
   * - total
     - 879
     -

Chain order numbers the chained slots from the head: node ``k`` of the chain
(``k`` = 0 at the head) has positions ``2k`` (slot 0) and ``2k+1`` (slot 1).
When a node is linked at the head or unlinked, the valid bits and partial tags
move with their nodes. The partial tag is the XOR of the tag's 8-bit groups,
starting from bit 0 and padding the top group with zeros. The row has no tail
index, because the length bounds every walk and victim choice does not need
the tail.

Link node
---------

The link RAM holds ``NUM_NODES`` nodes in four banks. A set takes nodes only
from the bank of its own set index, and each link bank has its own walker and
its own node free list. A node number is ``{row, bank[1:0]}`` with the link
bank in the low two bits, so these bits equal bits [1:0] of the node's set.

============= ============ =================================================
Field         Bits (full)  Meaning
============= ============ =================================================
entry[0..1]   2 x 44       chained tag entries of slots 0 and 1
set           10           the set this node belongs to
next          13           next node of the chain, ignored in the last node
link code     6            (29,23) code over set and next
total         117
============= ============ =================================================

The row's ``chain_valid`` and ``partial`` fields mirror the node entries. Every
operation that writes a node entry writes both in the same pass.

Pointer RAM
-----------

The pointer RAM has one word per tag ID. A word holds four segment pointers,
each with its own (22,16) code, so that a double error names one pointer.
Pointer ``k`` sits in bits ``22k+21 : 22k``. A segment pointer is
``{row, bank[3:0]}`` with the bank in the low four bits.

Only pointers 0 to size - 1 of a valid tag are meaningful, and only those are
decoded. An install writes all four pointers and writes zero to the unused
ones. The pointer RAM is read only after a hit or by a command that needs the
pointers, never during the lookup itself.

Replacement state
-----------------

The replacement engine keeps, per tag ID, a next link and a previous link
(each with its own code, in two RAMs of four banks selected by the tag ID's
low two bits) and a state word {member, pool[1:0], referenced} with an (8,4)
code. The member bit is set while the tag is in a pool, and a cleared word
names no pool. A picked victim and a removed tag get a cleared word, so a
later operation on a tag that is in no pool never follows its stale links.

Each pool has a 4-bit generation, which advances whenever the pool is cut at
a damaged word (see Errors). Every append writes the previous link together
with the generation of the pool it enters, even into an empty pool, and so
does the relink of a removal. A tag whose state word names a pool is listed
in it when it is one of the IDs held behind the head, the tail, or carries
the pool's current generation. A member lost behind a cut carries an older
one.

Because the generation would come round to a lost member's again after 16
cuts, each pool also has a floor, the oldest generation that its members can
carry. When a pool's generation is eight or more ahead of its floor, the
engine sweeps out the lost members:

#. It holds the sequencer and the refills, and lets the refills and
   references in flight land.
#. It reads the state word and previous link of every tag ID in turn on the
   slow read port, one tag ID per cycle.
#. A member that a removal would not take as listed gets a cleared state
   word, so from then on it is a tag in no pool. A member held in the
   lookahead or at the tail whose link carries an older generation is given
   the current one, because a later cut can lose it.
#. Every floor moves up to its pool's generation.

A damaged word is left as it is and is not counted, because the sweep also
reads words that were never written. A generation can run at most 13 ahead of
its floor (eight, one more from a cycle with two cuts, two in the cycle that
asks for the sweep and two from the refills in flight), so it never comes
round to a generation that a lost member carries, however many cuts there
are. A sweep takes one cycle per tag ID (32,768 at full size) and runs only
after damaged pool words. Operations wait in the queue while it runs, and the
engine does not report drained.

The engine also keeps the tag bits of every tag ID with their own SECDED code,
in two RAMs with one read and one write port each, selected by the tag ID's
low bit. An insert or a replace writes them when the engine carries it out,
and a victim pick or an offer reads them. A victim pick takes its RAM in the
cycle of the pick, and the two oldest offers read in the same cycle from the
RAMs left over, in queue order, so offers leave at one per cycle beside the
picks. The heads and tails of the four pools, their occupancies and the next
two IDs behind every head are held in flops. These IDs are refilled by
reading the next link of the last one held, so a removal or a replacement that
takes the last held ID puts that tag's next link in its place. A tag is in
exactly one of three places: a pool list, the pending-victim table (8
entries), or nowhere (invalid).

Free lists
----------

Each data bank has a free list of its rows and each link bank a free list of
its nodes. A free list is a stack in a RAM plus a fill counter. After reset
every list is empty and a per-list counter hands out the never-used entries in
ascending order until it reaches the end, so the lists need no initialization.
Released entries are pushed onto the stack and taken before any never-used
one. A whole-slice invalidate resets the lists and counters the same way.

Codes
-----

Every RAM that holds state is protected by a SECDED code in which an all-zero
word is a valid all-zero codeword, so a cleared RAM reads as clean.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - RAM
     - Code (full)
     - Unit of protection
   * - Data banks
     - four (72,64) per segment
     - 64-bit word (block bytes 8i to 8i+7)
   * - Set RAM
     - (44,37) per entry, (175,166) header
     - tag entry, row header
   * - Link RAM
     - (44,37) per entry, (29,23) link
     - tag entry, {set, next}
   * - Pointer RAM
     - (22,16) per pointer
     - one pointer
   * - Pool next RAM
     - (21,15)
     - one link
   * - Pool prev RAM
     - (25,19)
     - {generation, link}
   * - Pool state RAM
     - (8,4)
     - {member, pool, referenced}
   * - Segment free lists
     - (18,12)
     - one row index
   * - Node free lists
     - (16,11)
     - node index within its link bank
   * - Metadata cache data (U)
     - four (72,64) per line
     - 64-bit SMT entry
   * - Metadata cache tags (U)
     - (41,34) per way
     - SMT line tag (valid and dirty bits are flops)

The request, fill and write-back buffers hold data only for the life of one
request and carry no code.


Operations
==========

Tag pipeline
------------

Every operation that reads or changes tag state passes through the tag
pipeline. It takes one new operation per cycle from these sources, in this
priority order: replays from its own write stage, installs from the miss
engine, evictions, recompression commits and starts, and lookups from the
upstream port. Installs and evictions take turns when both can go, so that
reclaim keeps up with a stream of fills. Maintenance steps come as lookups,
because the control unit hands them to the upstream port's request table (see
Maintenance).

An operation is issued only when no other operation on its set is between the
set read and the write stage, walks included. A younger operation on a busy
set waits at the issue stage, while operations on other sets pass it, also
those of the same link bank. The stages are:

====== ========== ===========================================================
Cycle  Stage      Work
====== ========== ===========================================================
0      Issue      source picked, set RAM read
1      Set read   row decoded and corrected, then registered, MSHR query sent
2      Compare    primary and partial tag compare, walk start with the head
                  node read
3      Search     searches over the 32 positions, set-local victim, error
                  cut, busy and pending checks, pointer read of a primary
                  hit
4      Write      decisions, row and node edits, busy marks, raw read hit
                  sent to port A
5      RAM write  row, node and pointer writes, pointer reads of the write
                  stage
====== ========== ===========================================================

The row, node and pointer RAM accesses of the write stage are made one cycle
later from registers. Completions decided by the write stage, or by the
pointer stage of a hit whose pointers were read early, also enter the
completion queue one cycle later from registers, and so do the replays and
error events of the write stage. The hit latencies that
``c_read_hit_latency`` measures in ``test-top`` did not change with this
register. The search stage registers its results, so that the write stage
starts its edits from flops. The issue stage compares the set of every source
with the sets in the set read, compare, search and write stages and in the
busy walkers. It does not
read a set RAM bank in the cycle in which the registered row write takes that
bank.

Each link bank has one walker, which walks the chains of the bank's sets and
holds the operations parked there. The issue stage hands the walker's token
to an operation when the walker is idle and nothing else can claim it first:
no other token holder is in the set read, compare, search or write stage, no
operation without a token is in the compare stage, and none that may park is
in the search or write stage. The banks of these operations are kept in flops
that are decoded one stage ahead, so that the pick starts from them. Maintenance steps wait at the issue stage for the token.
Installs, evictions, commits and starts take it when it is free, and read and
write lookups never take it. An operation without a token may still start a walk at the
compare stage, or park at the write stage, when the walker is idle and no
token holder or waiting replay needs it. Otherwise it passes the write stage
without effect and goes to the replay queue. A replay waits for the token of
its bank, and no other operation takes that token meanwhile. Once that walker
is idle, other operations on the bank wait at the issue stage as well, so the
stages empty and the replay gets the token.

The MSHR query is sent from the set read stage's registers. The miss engine
answers it exactly three cycles later, which is the write stage of an
operation that does not walk.

A partial match hands the operation to the walker of its link bank. The walker
reads the head node in the compare cycle and then one node per cycle, each
address taken from the next field of the node read in the cycle before. A
lookup stops at the first node that holds a partial match. A fill stops at the
first node with an empty slot, or, on a full chain, at the node that the
victim pointer names. It does not walk at all when the victim pointer names a
way or a new node can be linked at the head. If the victim lies further along
because the named position is busy or a pending victim, the write stage sends
the fill on along the chain, or back through the replay queue to walk the
whole chain. Any other operation walks the whole chain. The walker keeps the row, the nodes it read
and the MSHR answer that arrived during the walk, and hands the operation to
the search stage in the cycle after the last node arrives. A walk that ends
on the head enters the search stage one cycle before its MSHR answer arrives,
and the search stage then takes the answer along. A walk that ends on
node ``k`` (``k`` = 0 at the head) therefore reaches the write stage ``k + 1``
cycles later than an operation that does not walk. If the full tags of that
node do not match, the write stage sends the operation back to the walker,
which goes on to the next node with a partial match.

The walked operation keeps its set busy from the set read to its write stage,
so the row read at the compare stage is still the row in the set RAM when the
walk ends. A finished walk, or a park whose last answer arrives, takes the
search stage in any cycle in which the compare stage does not pass an
operation on. While one waits, the issue stage starts nothing in the cycles in
which both the set read and the compare stage are occupied, so a gap reaches
the compare stage within two cycles. The issue stage also starts nothing in
the cycle after the miss engine takes a write-back open. The miss engine
answers two cycles after taking it, and the parked operation then enters
through the gap one cycle after the answer. The open is registered before
the issue stage uses it, because it arrives late in the cycle. The walker never
passes the issue stage again. If it did, an eviction that waits there for the
set the walker keeps busy would stop the pipeline (see the Ordering models,
section Counterexamples).

A lookup that hits a primary way reads the tag's pointers at the search
stage, and so does a walk that ends on a node with exactly one partial match.
A raw read hit with these pointers is recognised from registered compare and
search results, so its first port A command leaves in the write stage's own
cycle. In every other case, and when an earlier write stage or the issue
stage uses the pointer RAM in that cycle, the pointers are read in cycle 5,
the hit job enters the job queue in cycle 6 and reaches port A in cycle 7.
It waits that cycle in the queue so that the pointer RAM's error flags stay
off port A's command valid.

The early raw hit sends the stored pointer uncorrected, and it is taken only
when both pointer words of its sector have a zero syndrome. That check
arrives too late for the command valid, so the first read is sent before the
check is known. If the check fails, the response of that read is dropped and
the hit goes through the job queue with the corrected pointers, one cycle
later. The dropped read still counts a corrected data error in the segment
it reads, so such an error can be counted twice.

Every queue of the tag pipeline keeps its head entry in a register. The
register is loaded one cycle ahead, from the entry behind the head or from
the first push into an empty queue, so a head that leaves the unit comes
from a flop and no handshake changes. The open queue, and the job queue for
the jobs of open answers, still hand a push to an empty queue in the same
cycle.

The write stage is the point at which an operation takes effect: it writes the
row and the node, marks or clears busy, reports removals and inserts to the
replacement engine and issues data commands. Every check that takes a
resource, changes state or sends the operation away to wait for a wake-up is
made at the write stage, against the tables as they are in that cycle. These
are the free MSHRs, the write-back address table, the tag bits of a command
by ID and the abort flag. The marking of busy is done in the same cycle. The
search stage checks busy and the pending-victim table for every position of
the set one cycle earlier, and the write stage acts on its registered
results. No other operation on the set can mark one of its blocks busy in
between. The block that the write stage may take (the set-local victim, or
the block of a maintenance step) is reported busy to the victim search in the
write stage's cycle, and the search stage skips the head that the victim
search examines in its own cycle, so no global victim is picked in between. The compare stage takes only the tag match and the
block-address match against the MSHRs, which the set-busy rule keeps valid up
to the write stage. A check made at compare can be overtaken in the cycles
before the write stage: two misses can both take the last free MSHR, a miss
can wait for a write response that has already arrived, and an install can
evict a block just picked as a global victim (see the Ordering models, section
Counterexamples).

An operation that cannot finish leaves the pipeline and is retried by its
owner on a wake-up event (see Flow control). The pipeline never holds a stage
for one operation.

Lookup outcomes
---------------

A lookup whose block is held by an MSHR merges into that MSHR as a new target,
whatever the tags say, as long as the MSHR still takes targets (see Miss).
Otherwise the tag compare decides.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - Read, raw block
     - Raw read hit
   * - Read, size 0 to 3
     - Compressed read hit, store-back when possible
   * - Write, raw block
     - Raw write hit
   * - Write, size 0 to 3
     - Growth MSHR
   * - No tag
     - Primary miss, new MSHR
   * - Block held by an MSHR
     - Merge (at most four targets per MSHR, and only until its port B write
       starts)

Every lookup whose tag compare hits sends a reference to the replacement
engine, merged or not. A read or write hit that reaches the write stage before
the commit of a recompression of its block aborts that recompression.

Raw read hit
------------

The pipeline reads the tag's pointers and reads the two segments of the
requested sector through data port A, the critical 32 bytes first, into the
read buffer. The block is busy until both segments have been read. For a
request that finds no other request in flight, the first R beat leaves no more
than 12 cycles after the AR handshake when the tag is a primary way, plus one
cycle for every node the walker reads.

Compressed read hit
-------------------

The pipeline reads all ``size`` segments through port A into the read-path
decompressor, which returns the requested sector first. A size-0 block reads no
segment. The first R beat leaves at most 6 cycles later than it would for a raw
hit on the same tag.

If an MSHR is free, the hit also opens a store-back MSHR for the block. The decompressor then writes the whole block into that MSHR's
fill buffer as well, and the miss engine installs the block raw (see
Store-back and growth). If no MSHR is free, or the allocator cannot give the
store-back four segments at once, the block stays compressed and the read is
still answered.

The segment reads do not wait for the miss engine's answer to the open. The
decompressor command and the first segment read leave together in the cycle
in which the hit job reaches port A. The answers come back in the order of the
opens and are kept in a queue of eight, and the block's first decompressed beat
waits only if its answer has not arrived by then.

The decompressor ranks the type map as segment 0 arrives and resolves the
block in the cycle its last segment arrives, so the first beat leaves its
output register two cycles after the last segment (three for size 1, four
after the command for size 0). The segment reads take turns with the other
ports in each data bank, so a read that meets a store-back install or another
port in its bank leaves one cycle later, and the first beat with it.

Raw write hit
-------------

The write data goes from the write buffer through port A to the two segments of
its sector. A 64-bit word whose eight strobes are all set is written directly.
A word with some strobes low is read, merged and written back inside the data
array, because the macros have no write mask and the code spans 64 bits. The
write sets dirty and clears incompressible. Its B response is sent when the
data array has written both segments.

Store-back and growth
---------------------

Both bring a compressed block back to raw form through an MSHR. A store-back
follows a compressed read hit. Growth follows a write hit on a block of size 0
to 3. The write waits in the MSHR as its first target while the block's
segments are read through port A and decompressed into the fill buffer.

The MSHR records the pointers it read, reserves four segments and walks its
targets in acceptance order on the fill buffer, as for a miss. It starts from
the tag's dirty bit as read when it opens, and sets it when a write target
merges. Its install goes through the tag pipeline and checks that the tag is
still valid, holds the same block and holds the recorded pointers (damaged
pointers aside, see Errors). If so it writes the four new pointers, size 4 and
the MSHR's dirty bit, and releases exactly the recorded pointers. If not, the
install writes nothing to the old tag and installs the fill buffer as a new
block, as a miss install would. While the MSHR holds the block it is busy, so
only a tag entry error can cause this. A growth or store-back MSHR does not
tick the pools and leaves the tag at its place in its pool.

A store-back asks for its segments without a hold, because it would
otherwise wait for reclaim long after the hit has been answered. If the
allocator refuses it, the MSHR gives up its install, answers the reads that
merged into it from the fill buffer and frees once the whole block has
arrived. The block stays compressed. Requests that arrive after the refusal
do not merge and are looked up again when the MSHR frees. A write that merged
before the refusal needs the install, so the MSHR then asks again with a hold,
as a growth does, and the write is answered after the install.

The tag pipeline keeps the block busy for a store-back or growth MSHR until
its install passes the write stage. An MSHR that frees without an install,
refused or failed, ends this hold through ``mshr_free_valid``, which the miss
engine raises for one cycle in the cycle after every MSHR free. An open of the
same MSHR sets its hold later than that.

Miss
----

A primary miss opens an MSHR and ticks the replacement engine. The tick is
sent by the lookup's first pass that misses. A lookup that is sent round
again for want of an MSHR carries the fact that its tick was sent, so the
replacement engine sees exactly one tick per primary miss whatever the number
of passes. The tag pipeline marks the request's index when it sends the tick,
and clears the mark when the request's completion leaves with an outcome
other than a retry. The MSHR reads the block downstream into its fill buffer
and reserves four segments at the same time. If the block address is in the write-back address table, the
downstream read is held until that write-back has its response.

When the fill data has arrived the MSHR walks its targets in acceptance order:
a read is answered from the fill buffer, and a write is merged into it. A read
therefore sees exactly the writes accepted before it. A target that merges
after the fill has arrived is walked when it merges. When the reservation is
granted the install runs (see Install), the data is written through port B,
the tag is inserted at the tail of pool 0 with its reference bit clear, and the
MSHR frees.

The MSHR takes new targets only until its port B write starts. A lookup that
finds the MSHR after that point leaves the pipeline and is retried when the
MSHR frees, and it then hits the installed block. A write that merged later
would not reach the block written through port B and would be lost (see the
Ordering models, section Counterexamples). Write targets get their B responses
when the install has written the block. A block with a merged write is
installed dirty.

A write miss fetches the block like a read miss, because a request covers only
half of the block. A fifth request to a block whose MSHR already has four
targets replays and is served after the install.

Miss engine pipeline
--------------------

The miss engine keeps up with fills arriving at one 32-byte segment per cycle
while the targets of other MSHRs are walked and their blocks are installed.
The target is measured by ``make test-miss`` on the workload given in the
Target workloads, section Miss fill rate.

The fill buffer holds four segments for every MSHR in two banks, one for each
half of a sector, so a whole sector is read in one access. Each bank has its
own write port. Merged writes go first, then blocks from the read-path
decompressor, then fill segments. Fill data is written as it arrives. In
variant U a compressed fill first passes the fill decompressor, which writes
the critical sector first, and a raw fill (size 4) goes straight into the
fill buffer because it has nothing to decompress. The memory may interleave
the beats of fills with different IDs, so the segments of a compressed fill
are written to a segment buffer of four segments per MSHR as they arrive.
When a fill's first segment arrives while no other fill is waiting or being
read and the decompressor can take a command, the fill is streamed: its
command goes out in the next cycle and each segment is read from the buffer
one cycle after it was written, so its last segment enters the decompressor
two cycles after it arrives. Every other fill enters the decompressor once
its last segment is in, with completed fills taken in the order they
completed behind the streamed one.

The walker starts at most one target per cycle, taken from any MSHR whose fill
has arrived. A read target reads its sector in one access and is sent upstream
as two beats in consecutive cycles, so read targets of different MSHRs
overlap. Write targets of up to four MSHRs are merged at once beside the reads:
each reads its sector, the walker asks the upstream port's write buffer for the
two beats of each write in turn, merges the beats as they return and writes the
oldest merged sector back. When a write target and a read target both could
take the fill buffer's read port, they take it in turns. Only one
target of an MSHR is in the walker at a time, and it stays there until its last
action is taken: a read until its answer is sent, a write until the merged
sector is written back. Targets are therefore walked in acceptance order, and
every read is answered before a younger write of the same MSHR is merged.

The port B write of an MSHR starts once its reservation is granted and every
write target is merged. Read targets do not change the block, so they may
still be answered while the install runs, and the MSHR frees only when the
install is done and every target is answered.

A sector read is answered in two beats, while its install writes four
segments through port B and then passes the tag pipeline, where an install
that evicts a dirty victim waits for a free write-back slot. Slots free only
as earlier write-backs leave for memory, so unpaced answers of a read miss
stream would run far ahead of the installs. The walker therefore paces them.
A read miss is counted from the start of its first target (a read) until its
port B write starts in variant C, and until its install is answered in
variant U, unless its fill has failed. In variant C the rest of the install
either ends within the idle window or keeps the last answer held (see
Background work). In variant U a dirty victim makes the memory-side store
look up its metadata, which can take an SMT line read at the memory's
latency, so the count runs until the install is answered. The first target
of another read miss does not start while the count has reached the limit,
which is the number of write-back slots that are free and not claimed by an
eviction waiting for a slot, and at most 5. It also does not start while the
miss waits for its reservation. The hold is registered, so a first target
that starts counts towards the hold of the next cycle, and first targets of
two misses start in consecutive cycles whenever the second still fits under
the limit. The count therefore never exceeds the limit. A stream of raw read
misses at the DRAM rate keeps about four misses answered ahead of their
installs in variant U, so a limit of 4 would hold its first targets, and 5
does not.

Only the count, the free slots and the reservation decide what is held, and
everything that is counted can finish without the held MSHRs, so the pacing
never waits on itself. A held MSHR is released when its own count ends, so it
is answered at once and frees as early as it would unpaced. Targets after the
first go on, so a partly answered MSHR is never held. An MSHR whose first
target is a write is neither held nor counted, because its install waits for
that merge. Store-back and growth MSHRs and failed fills are not counted. A
miss with reads of both sectors is answered in four beats, as fast as its
install is written through port B.

The port B writer reads a block as two sectors and writes it through port B at
one segment per cycle. It starts the next block as soon as the last sector of
the previous one is read, and counts the write answers per MSHR. It has the
fill buffer's read port before the walker, because it needs at most two reads
in four cycles and the walker gets the other cycles. Installs and write-backs
take their segments from the same bank rotation, so a port B stream and a port
D stream that fall into step would meet in the same bank on every segment. To
avoid this, the writer sends the second segment of a sector first when the
first one's bank is the bank of the port D command of that cycle. The choice is
made only for a new command, and a command that waits keeps it.

Write-back slots read their segments through port D at one per cycle in the
order they were opened. In variant C one slot reads at a time, and the next
slot's reads follow the last read of the previous one. In variant U the reads
run in two lanes, each with its own write-back compressor. A slot takes a free
lane in open order, a lane issues at most every other cycle, and two busy
lanes take turns. The responses of two blocks therefore interleave, and each
compressor takes its block at its own rate of half a segment per cycle. A raw
block is copied into its slot as its compressor takes it. Each compressor
finishes its blocks in the order they entered it, and the two write their
images into an image buffer beside the slot buffer, one segment per cycle and
a started image to its end. The W beats of an image are read from the image
buffer, and all other blocks from the slot buffer. Two write-backs of one
block are never in the slots at the same time, because the address table
refuses the second (see Eviction and write-back), so the two compressors
cannot reorder the writes of a block. Complete slots send their write
requests in turn. The W beats of
requested slots follow each other at one per cycle, so the next request can be
taken while the previous block's beats are still being sent. The unit target
of 32 bytes per cycle of write data is measured by ``make test-miss`` on
streaming write-backs of raw blocks with DRAM at 58 cycles. In variant U the
same test also streams raw blocks that compress to every size and measures
32 bytes per cycle of raw blocks taken.

The miss engine's datapath registers sit behind clock gates (``zf_clock_gate``)
in five groups: the walker's read answers, the walker's write merges, the port
B writer's sector staging, the write-back slots with their W beat register,
and in variant U the hold register of each compressor lane. A gate is open
only in a cycle in which its group loads. The compressors and decompressors
gate their own stages. The fill buffer, the slot buffer and the image buffer
are enabled only for a read or a write.

An install that the tag pipeline replays is resent only after a retry event:
the tag pipeline's install wake-up, an MSHR free, the end of a write-back's
port D read, a freed write-back slot or a write response. An event that
arrives while the install is still in the pipeline counts as well, so no
wake-up is lost. The engine never resends an install on a timer.

MSHR match
----------

The tag pipeline matches every lookup against the MSHRs and the write-back
address table. It reads the answer in its compare cycle, so the match has a
fixed latency and no ready in either direction.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Rule
   * - ``query_valid``
     - A strobe, at most one query per cycle. The miss engine takes every
       query.
   * - ``query_resp_valid``
     - A strobe exactly three cycles after each query, never at another time
   * - ``query_resp``
     - Valid in the cycle of the strobe. The compare sees the MSHRs and table
       entries as they are in the cycle after the query.

The interface checker asserts that the answer comes exactly three cycles after
each query and at no other time.

Install
-------

An install picks a slot in its set in this order:

1. the lowest invalid primary way;
2. the first empty slot, in chain order, of a node already on the chain;
3. a new node, linked at the head, while the chain is shorter than eight and
   the link bank's free list is not empty;
4. a set-local victim.

A new node's slot 0 takes the block and its slot 1 is written invalid. The
install writes the tag entry (valid, size 4, dirty as above), the four
pointers, the row and the node in one write stage.

Set-local victim
----------------

The row's victim pointer ``v`` ranges over 32 positions: 0 to 15 are the
primary ways and 16 to 31 the chained slots in chain order. The set-local
victim is the first position at or after ``v``, wrapping from 31 to 0, that is
valid, not busy and not a pending global victim. The pointer then moves to the
position after the victim. If no position qualifies the install replays, and
the pointer stays.

Checking a chained position needs its tag ID, so when the choice can reach a
chained position the walker reads the chain, one node per cycle, up to the
node needed. The victim is evicted by the same write stage that installs the
new block in its slot, and busy and the pending-victim table are checked
there as they stand in that cycle. A fill into a full set reads the pointers
of the position that the victim pointer names one cycle ahead of its write
stage. If that position is the victim and it is clean, the fill replaces it in
its first pass. Otherwise the install first parks in its walker while the
victim's pointers are read and, for a dirty victim, a write-back slot is
opened. During that time the victim counts as busy, so the global victim
search rotates it instead of picking it. If a clean victim has become busy or
a pending victim by the second pass, the install replays. A dirty victim whose
write-back slot was granted is evicted in any case, because the slot releases
its segments. The replacement engine receives this as one
operation, in which the victim leaves its pool and the same tag ID enters the
tail of pool 0. If the victim is dirty it needs a write-back slot and an
address-table entry as for any eviction, and the install replays when it cannot
have them.

Replacement pools and ticks
---------------------------

The replacement engine keeps every valid tag that is not a pending victim in
one of four FIFO pools, kept as doubly linked lists. An install enters pool 0
at the tail. A hit sets the tag's reference bit.

Every primary miss is one tick. A tick takes the heads of the four pools as
they stand and then moves them in pool order 0 to 3:

=============================== =============================================
Head                            Move
=============================== =============================================
referenced, pool 0 to 2         to the tail of the next higher pool,
                                reference cleared
referenced, pool 3              to the tail of pool 3, reference cleared
not referenced, pool 1 to 3     to the tail of the next lower pool
not referenced, pool 0          stays
=============================== =============================================

A block moved by a tick is not moved again by the same tick. Busy blocks move
like any other. Every block that lands in a different pool is offered to the
recompression queue. The engine sustains one tick, one insert and one global
victim every four cycles when the victims are found at the pool heads. Ticks
that arrive while an earlier one is pending wait in a counter of up to 255 and
are counted in ``TICK_BACKLOG``.

The engine applies its operations strictly in arrival order, ticks included,
so an insert, reference or removal waits behind every tick that arrived before
it. A global victim search waits only for the ticks that were already waiting
when the allocator asked for it, so the tick of a miss always comes before the
searches that its own reservation causes, and later ticks wait behind the
search. Once started, a search runs to its end before any other operation
continues.

A reference sets the tag's bit at once if the tag is a head or one of the IDs
held behind a head, then reads the tag's state word and writes it back with the bit set, so
references follow each other at one per cycle and the operations behind them
go on while they are in flight. A reference drops its write when another
operation writes the same state word in the meantime, because that operation
already saw the bit. A refill that reads the state word of a tag with a
reference in flight takes the bit from the reference. A reference to a word
whose earlier write still waits is held back until that write is done. In the
cycle in which a reference writes its word, the other operations use only one
of the two state write ports, and no removal or replacement is carried out.

A removal or a replacement needs the tag's state word and both links. These
words are read while the operation is one of the two oldest in the queue, and
a word is read again when another operation writes it meanwhile, so the
operation itself takes one cycle. Once it is the next operation and its words
are in, the refills of all pools are held. It waits for a refill in flight
that reads the link to its tag from outside the IDs held behind the head, and
for every refill when one of its words is damaged. A tag among the held IDs is
removed while their refills are in flight. A refill lands behind the shifted
IDs, and a state read of the removed tag is dropped. Replacements of the
members of pool 0 in the order they came in, as misses into full sets without
hits can send them, therefore take each head without waiting for the refills
that the previous replacement started.

The engine never drops an offer. It holds its list changes while its own offer
queue is nearly full, so the offers wait instead. Only the recompression queue
drops offers, and ``RECOMP_DROPPED`` counts those.

Global victim search
--------------------

The allocator asks for a global victim when free segments run low (see
Segment allocation). Its request stays raised for the whole search, and the
engine ends it when the search ends, with or without a victim. A victim is
handed to the tag pipeline for eviction. A search sweeps the pools from pool 0
up. In each pool it
looks at the head:

* a busy head is rotated to the tail of its own pool, reference unchanged;
* else a referenced head is promoted as in a tick (to the next higher pool, or
  the tail of pool 3), reference cleared, and offered to the recompression
  queue if its pool changed;
* else the head is the victim.

A pool is left after 8 promotions or 97 rotations, whichever comes first, or
when it is empty, and the sweep goes on with the next pool. 97 is one more than
the number of blocks that can be busy at once (64 request-table entries and 32
MSHRs), so a pool that still holds an idle block gives it up within the bound.
A sweep therefore takes at most 420 head steps. If a sweep ends without a
victim but promoted at least one block, a new sweep starts at once, because
the promotions changed the heads. Every such sweep has cleared at least one
reference bit, so the search ends. A sweep that promoted nothing ends the
search without a victim. The allocator asks again after the next tick or when
a busy block becomes idle. While a search runs or is asked for, set-local
choice also skips the head that the search examines, because the search can
pick it in the cycle in which an install decides. While background work is paused, the engine ends a
waiting request at once without a search, so the allocator can acknowledge
the pause too.

A picked victim leaves its pool and waits in the pending-victim table until its
eviction passes the tag pipeline. It enters the table in the cycle of the pick
and is handed on one cycle later, once its tag bits have been read. A removal
or replacement of the same tag that the engine carries out in between
releases the entry, and the victim is not handed on. Set-local victim choice and recompression
starts skip pending victims. The eviction carries the victim's tag bits, and
the write stage drops it if the entry is invalid or holds another block. A
refused eviction (busy victim, no write-back slot, full table, address in the
table) returns the victim to the tail of its pool.

Segment allocation
------------------

An install reserves its four segments before it enters the tag pipeline. The
allocator grants reservations in the order they were asked for, and only when
it holds enough free segments, so an install never waits inside the pipeline.
Segments are taken one at a time, round-robin from the banks that now hold
allocated segments, starting at the bank after the one used last. The lowest
bank with none is opened only when those banks have no free row.

The allocator has two kinds of client. The miss engine and the recompression
controller reserve and release through ``zf_alloc_if``. The miss engine asks
for four segments with a hold for every miss and growth MSHR and without one
for a store-back (see Store-back and growth). The recompression controller
asks for the size of its result without a hold, so that it is refused rather
than kept waiting. The tag pipeline never
reserves, because installs and growth bring segments that the miss engine has
already reserved. It only releases the segments of the blocks that it removes
or shrinks, through the release-only interface ``zf_release_if``.

Released segments pass a fence. They return to their free list only after every
data-array read issued before the release has completed. A read counts against
the fence from the write stage that decides it, even when its port issues it
some cycles later.

Reclaim runs while the free segments not reserved, plus those in the fence,
are fewer than 128 (four for each MSHR). It asks the replacement engine for
global victims, at most 8 pending at once. Recompression takes
segments without a reservation and only while no reservation is waiting.

In variant C, once no request has been offered or taken on the upstream port
for 32 cycles, reclaim asks for a victim only while a waiting reservation
needs more segments than the free lists hold. The refill of the reserve waits for the
next request, because its victims are often dirty, and their write-backs read
the data array and occupy the downstream write channel for up to four cycles
each, long after background work has paused. A request already raised runs to
its end. The count includes offers, because a full request table holds
requests back without a handshake, and it is longer than the 16 cycles of the
pause, because a master that waits for its own responses can leave gaps of
that length within a stream. Variant U refills the reserve while quiet as
well.

Recompression
-------------

The recompression queue holds 16 tag IDs. An offer names the tag ID and the
tag bits that the replacement engine holds for it. A block offered while the queue is
full stays raw and is counted in ``RECOMP_DROPPED``. While
``CTRL.COMP_ENABLE`` is 0, or a whole-slice maintenance operation runs,
nothing is queued and nothing is counted. Entries popped while
``COMP_ENABLE`` is 0 are discarded without a start and are not counted.

The controller runs up to eight jobs at once (``RECOMP_JOBS``). A job takes
the entry at the head of the queue and sends a start through the tag pipeline,
with its job number in the slot field of the start, the commit and both
answers. Starts and commits wait for the pipeline in queues of two entries.
An entry is loaded on the controller's own decision, so the pipeline's ready
moves only the read side of these queues. The start carries the tag ID and the tag bits of the offer. It is
skipped (``RECOMP_SKIPPED``) unless the entry is valid and holds the block
with these tag bits, raw, not incompressible, not busy, not a pending victim
and not under recompression by another job. Otherwise the pipeline records the
job's tag ID, answers with the block address and the pointers, and the block
is under recompression (``RECOMP_STARTED``).

No job starts while the miss engine has a filled block waiting for its port B
write, or once no AR or AW handshake has been seen for 16 cycles. Installs and
recompression often share a data bank, because segments are taken from the
banks already in use, and a job would take every other cycle of that bank
from the installs that keep the MSHRs open. Jobs already started go on until
background work pauses, and the queue keeps its entries.

Once background work pauses, a started job ends early unless its result has
already been granted segments. A job whose segment reads have not begun is
passed over at the read step, and a result that would need segments is dropped
without a reservation. Both jobs send a cancelled commit (``RECOMP_ABORTED``)
and their blocks stay raw. Jobs past the reservation write their image and
commit as usual.

The tag bits make the start skip an entry whose block was evicted after the
offer and whose tag ID now holds another block. The controller reads the
pointers and the address given in the answer, the commit carries that block's
tag and old pointers, and any hit, write, eviction or invalidation of the
entry between start and commit aborts the commit.

Started jobs pass the steps below in start order. Each step serves one job
at a time, and the steps of different jobs overlap, so that the compressor
takes a new block every 8 cycles on a full queue of compressible blocks (Target
workloads, section Recompression rate, measured by ``make test-recomp``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Work
   * - Read
     - The four raw segments are read through port C into a buffer of four
       segments. A read is issued only while the buffer has room for its
       data, so the controller takes every port C answer in the cycle it
       arrives.
   * - Compress
     - The compressor takes the buffer at two beats per segment. Its result
       is moved at once into a result register, so the next block does not
       wait for the reservation and image writes of this one.
   * - Reserve and write
     - For a size of 1 to 3 the controller takes that many segments from the
       allocator and writes the image through port C. Raw reads go to port C
       ahead of image writes.
   * - Commit
     - Once every image write of the job has been answered, the job sends a
       commit through the tag pipeline. Commits can leave in another order
       than the starts, for example when a size-0 job passes one that still
       waits for its writes.

The tag pipeline keeps an active flag, an abort flag and the tag ID for every
job. A hit, write, eviction or invalidation that reaches the write stage sets
the abort flag of every active job on the block's tag ID, and the commit of a
job reads only its own flags.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Commit, size 0 to 3, not aborted
     - New pointers and size written, the raw segments released
       (``RECOMP_COMMITTED``)
   * - Commit, size 4, not aborted
     - Only incompressible is set, nothing is taken or released
       (``RECOMP_COMMITTED``)
   * - A hit, write, eviction or invalidation of the block reached the write
       stage before the commit
     - The operation set the abort flag, and the commit releases the new
       segments instead and leaves the block raw (``RECOMP_ABORTED``)
   * - No free segments, or a reservation waiting
     - Aborted, block stays raw (``RECOMP_ABORTED``)
   * - Uncorrectable word in a raw segment
     - Aborted, block stays raw, kind 1 logged (``RECOMP_ABORTED``)

An operation that reaches the write stage after the commit sees the compressed
block. A recompressed block stays in its pool at its place. A clean does not
set the abort flag, because it leaves the block's data as it is.

The controller counts ``RECOMP_STARTED``, ``RECOMP_SKIPPED``,
``RECOMP_COMMITTED`` and ``RECOMP_ABORTED`` from the answers it takes, one
event for each answer and none for a start answered as dropped. A commit that
the controller cancels itself (no segments, uncorrectable data) is answered
like any other and counted as aborted, so once no job is in flight the started
count equals the committed count plus the aborted count.

Eviction and write-back
-----------------------

An eviction (global victim, set-local victim or maintenance) reads the victim's
entry and pointers. An eviction of a chained tag first walks its set's chain.
If the tag is no longer on the chain (the chain was cut by an error, see
Errors), the tag is dropped without write-back, its storage is released from
its intact entry, and it is counted in ``DROPPED_ORPHAN_TAGS``.

At the write stage the eviction invalidates the tag, unlinks and frees its node
if both slots are now empty (the walk has found the predecessor), and reports
the removal to the replacement engine. A clean block needs nothing more. A
dirty block takes a write-back data slot and enters its address in the
write-back address table in the same write stage. When every slot is busy, the
eviction waits in a queue of four for the next slot to free, in open order, and
its address enters the table at once. The eviction is refused when every slot
is busy and the queue is full, when the table is full, or when the block's
address is already in the table. The last case arises when a block was cleaned, written
again and is now cleaned or evicted before the first write-back has its
response. The refused eviction is retried when that response arrives, so at
most one write-back per block is outstanding and two write-backs of one block
cannot reach DRAM out of order.

The eviction hands the block's pointers to its write-back slot at its write
stage. A global victim asks for its slot one cycle after its first write
stage with the pointers read at its issue, and parks in its walker only until
the answer arrives. The slot reads the segments through port D and releases them through
the fence once that read has completed. In variant C a compressed block passes
the downstream-side decompressor on the way. In variant U a raw block passes
one of the two write-back compressors (see Miss engine pipeline). The
downstream write starts only when the whole block
is in the slot and checked. The slot frees when its last W beat is read from
the slot into the W register, which holds the beat until the downstream side
takes it. A block of size 0 in variant U frees its slot when its request is
taken. The address stays in the table until the write response. In
variant U that response is the store's answer (see Order in the store).

The write-back address table has 32 entries. A miss whose address is in the
table holds its downstream read until that entry's response arrives. The
table is also the source of the downstream write IDs (see the Interface
specification, section Downstream transactions).

Order of operations
-------------------

* Same-block requests are performed in acceptance order. An AR and an AW that
  handshake in the same cycle count as read first.
* A younger request to a block waits until the older one has finished its
  pipeline pass and data commands, or has been parked in an MSHR, in which
  case the younger one merges while the MSHR still takes targets.
* Inside an MSHR, targets are performed in acceptance order, and every read is
  answered before a younger write is merged.
* A recompression, an eviction and any touch of a block are ordered by their
  write stages.
* A store-back or growth install succeeds only if the tag still holds the
  pointers its MSHR read.

The outcomes seen at the ports are listed in the Interface specification,
section Meeting outcomes. The cycle-level ordering rules are checked in the
Ordering models.


Hazards
=======

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Hazard
     - Rule
   * - Same block
     - Tracked per 128-byte block by the upstream port, so the two sectors of
       a block also meet. A by-address maintenance operation takes part like a
       request. A miss to a block in the write-back address table waits for
       the write response.
   * - Same set
     - At most one operation per set between set read and write stage, walks
       included. This prevents lost updates of the row.
   * - Same ID
     - R and B leave in acceptance order per ID and direction. Every entry
       owns a response slot and records its predecessor with the same ID, so
       no completion blocks another. R bursts are never interleaved.
   * - Busy
     - A block is busy while a request that hit it has data commands
       outstanding, while a clean reads it through port D, or while an MSHR
       holds it. Evictions, set-local victims and recompression starts skip
       or refuse busy blocks.
   * - Pending victim
     - A picked global victim is out of every pool. Set-local choice and
       recompression starts skip it, and its eviction is dropped if its entry
       has changed.


Flow control
============

The upstream port accepts a request when a request-table entry is free and
``STATUS.READY`` is set, and W beats only for writes already accepted. R and B
wait in their response slots while the master holds ready low, without
blocking other entries.

The AR and AW readies are decided from registers only, never from the valids
of the same cycle. While two entries are free both are high. While one entry
is free only the channel whose turn it is sees ready. A channel that is valid
while the other is not takes the turn for the next cycle, so an AR or AW
offered alone waits at most one cycle for the last entry, and after one
request of a pair takes it the turn passes to the other channel. When an AR
and an AW have both waited since the cycle before, the port holds both for up
to 16 cycles, so that the pair can be taken in one cycle once a second entry
frees. It holds them only while a second entry is on its way: a last R beat or
a B is offered, or an entry freed in the cycle before is not yet free for a
new request.

An R burst starts when its entry has been answered (its pipeline pass is done,
or its MSHR has answered it) and its critical beat is in the read buffer. A
burst or B that would leave no request open can wait longer, as described under
Background work. The port itself adds three cycles to a read that finds the
table empty. The lookup goes to the tag pipeline in the cycle after the AR
handshake, and the first R beat is offered two cycles after the later of the
answer and the critical beat, because the beat is read from the buffer into the
R register. The raw hit latency given under Raw read hit includes these cycles.
The port's share is checked by the ``test-up_port`` case ``hit_latency`` and
the whole by ``c_read_hit_latency``. Downstream, every read has its buffer
space reserved before it is issued, and R beats and B responses enter through
an output register and a skid register, so both readies come from registers.
The Interface specification (Downstream transactions) gives when each can be
low.

Inside the slice no unit waits in a shared stage. An operation that cannot go
on leaves the tag pipeline and waits for its wake-up event.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Cause
     - Retried when
   * - No free MSHR
     - an MSHR frees
   * - MSHR has four targets, or has started its port B write
     - that MSHR frees
   * - No write-back slot, or the address table is full
     - a slot frees, or a response arrives
   * - Block address in the write-back table (eviction, clean)
     - that write response arrives
   * - Set-local choice finds no candidate
     - a block of the set stops being busy, or a pending victim of the set
       resolves
   * - No segments for a reservation
     - waits in the reservation queue while reclaim runs
   * - Global victim search found none
     - the next tick, or a busy block becomes idle

A set busy at the issue stage is not a replay. The operation waits at issue
for a few cycles while other sets pass.

The tag pipeline raises ``install_wake`` toward the miss engine for one cycle
after a hit releases its block, an MSHR hold ends, or a pending victim leaves
the table. The miss engine resends a replayed install on this pulse. A freed
write-back slot and an arriving write response are seen by the miss engine
itself.


Errors
======

Upstream
--------

The supported requests and the SLVERR answers for everything else are given in
the Interface specification, section Upstream transactions. An unsupported
request never reaches the tag pipeline. In variant U an address at or above
``SMT_SIZE`` is unsupported.

Downstream
----------

A failed fill answers every target of the MSHR with SLVERR, performs none of
its writes and installs nothing. The reservation is returned. If it has not
been granted yet when the targets are answered, the MSHR stays busy until the
grant arrives and then returns the segments. A failed
write-back is logged. The block has already left the cache, so its memory copy
is undefined until it is written again. The outcome of every failed transaction
and the kinds logged are given in the Interface specification, section
Downstream errors. In variant C the miss engine logs failed fills and
write-backs with the response and traffic class 0 in the detail. In variant U
the memory-side store logs every failed transaction it makes, and the miss
engine adds no entry when the store answers it with an error.

Single and double errors
------------------------

A single-bit error in any protected RAM is corrected on the way and counted in
``CORRECTED_ERRORS``. The corrected value is written back only when the
operation writes that word anyway. A double error is never followed. It is
counted, logged with the kind below and raises ``IRQ_STATUS.UNCORRECTABLE``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Where
     - Kind
     - Outcome
   * - Data word, read hit on a raw block
     - 1
     - Beats holding a byte of the word get SLVERR. The block stays, and the
       word stays damaged. The upstream port logs one entry for every beat
       read with a damaged word, with the segment pointer of that beat.
   * - Data word, compressed block (hit, store-back, growth)
     - 1
     - Every target gets SLVERR, no write is performed, and the block is
       dropped: invalidated, segments released, no write-back. A dirty block's
       data is lost and later reads return the memory copy.
   * - Data word, masked write
     - 1
     - Undamaged words are written. A damaged word written with all strobes
       set is repaired. A damaged word with some strobes low is written back
       with its merged data and a poisoned code (check bits 0 and 1 inverted),
       so it stays uncorrectable, and the write gets SLVERR. The tag pipeline
       logs one entry for every segment written with such a word, with the
       segment pointer.
   * - Data word, recompression
     - 1
     - The recompression aborts and the block stays raw.
   * - Data word, write-back
     - 8
     - The block is not written downstream. Its address leaves the table at
       once and its memory copy keeps the older value. This loss is a stated
       limitation.
   * - Decompressor format error
     - 1 or 8
     - Handled as a damaged data word found on the same path: kind 1 on a
       hit, store-back or growth, kind 8 on a write-back.
   * - Tag entry
     - 2
     - Valid and size cannot be trusted. The entry is cleared (and its chain
       slot in the row), it leaves its pool, nothing is released, and
       ``LEAKED_SEGMENTS`` grows by 4. The operation that found it replays.
   * - Segment pointer
     - 3
     - The block is dropped and its undamaged pointers are released. Every
       damaged pointer is one uncorrectable error, with an entry of its own
       that names its index, and grows ``LEAKED_SEGMENTS`` by 1. The
       operation that removes the block makes these entries, so a pointer
       that several operations find before the block is gone is reported
       once. A read or write gets SLVERR, and a drop queued behind it
       removes the block. An eviction, a replacement, a maintenance step or
       a recompression start that finds the damage drops the block in the
       same way, without a write-back. The start is answered as dropped.
       A store-back or growth install, or a commit, that finds damaged
       pointers in its tag drops them in the same way and writes its new
       block in place of the old one. A commit of an incompressible result
       drops the block and is answered as aborted.
   * - Row header, or link {set, next}
     - 4
     - The chain is cut at the last good node: length is set to the nodes
       before it and their row fields are kept. Nodes behind the cut are lost
       until a whole-slice invalidate, and their tags are dropped as orphans
       when an eviction finds them. A header error cuts the whole chain.
   * - Free-list entry
     - 9
     - The entry is discarded (its segment or node is leaked).
   * - Pool link or state
     - 10
     - The link is not followed. A refill that reads a damaged word ends the
       pool at its last good member. A removal or replacement whose own
       state word, or whose previous or next link that it needs, is damaged
       ends the pool before the tag, or at the IDs held behind the head when
       the tag is not among them. A damaged state word ends every pool so,
       because its pool is unknown. The tag itself is then handled as a tag
       in no pool, so a replacement puts the new block at the tail of pool 0.
       Every cut advances the pool's generation, and the pool
       count keeps only the members before the cut. Members behind a cut
       stay resident and are served, but are no longer ticked or picked as
       global victims until a whole-slice invalidate. Their set-local
       eviction, replacement or reference leaves the pools untouched, and
       the sweep of the pool's generation clears their state words (see
       Replacement state). A refill's cut in the cycle of a removal is
       applied first, so a removal whose tag the cut loses handles it as a
       tag in no pool. Only
       the words that an operation uses are judged and counted, because a
       tail's next link can be a word never written.
   * - Pool tag bits
     - 10
     - The victim or offer leaves with the damaged bits. The write stage
       drops such a victim, and the block stays resident in no pool. Its state
       word names no pool, so a later eviction, reference or replacement of
       the block leaves the lists untouched, and a replacement puts the new
       block at the tail of pool 0.
   * - Metadata cache line (U)
     - 11
     - Every damaged entry of the line makes one log entry with the line
       address. A clean line is dropped and read again. A dirty line is written back
       with bit 63 set in each entry that has the error, and the other
       entries keep their values. Such entries are invalid, so a fill of
       those blocks gets SLVERR and logs kind 11 until the block is written
       again or the SMT is cleared.

A dirty block lost to a tag entry, pointer or compressed-data error is a stated
limitation: later reads return the older memory copy. A whole-slice invalidate
rebuilds the free lists and pools and so recovers everything counted as
leaked.


Reset and initialization
========================

The slice has one clock domain and one synchronous active-low reset ``rst_n``,
so a reset always resets the whole slice. While ``rst_n`` is low no port
accepts or offers a transfer. A reset:

* empties the request table, the MSHRs, the write-back slots and table, the
  recompression queue, the pending-victim table and the tick counter;
* empties the pools and the free lists (their never-used counters start at 0);
* in variant U empties the stack caches and invalidates the metadata cache;
* clears the registers, counters and error log to their reset values;
* drops every request in flight without a response, including dirty data
  not yet written back.

RAM contents are not reset. After ``rst_n`` rises the slice writes zero to every
set RAM row (an empty set) and, in variant U, every metadata-cache tag. The
four set RAM banks are cleared in parallel, one row per cycle, and
``STATUS.INIT_DONE`` then rises. Nothing else needs clearing, because every
other RAM word is read only after it was written since reset.

During initialization the upstream port accepts nothing. It stays closed until
``INIT_DONE`` and ``CTRL.ENABLE`` are set and, in variant U, the SMT has been
cleared. The APB registers, whose logic is out of reset, answer from the first
cycle after reset. The downstream port issues nothing and only drains
responses left from before the reset. The bounds on these times, the handling
of downstream responses that arrive after a reset, and the APB behaviour are
given in the Interface specification, sections Enable sequence and Reset.

The first request after reset is served normally as soon as it is accepted.
It finds an empty cache, so it misses.


Background work
===============

Background work is tick processing, recompression and reclaim. It pauses when
all of these hold:

* no AR or AW handshake for 16 cycles;
* the request table and the MSHRs are empty;
* no reservation is waiting;
* no maintenance operation is active.

Pausing finishes the operations in flight (a tick, the eviction of a picked
victim) and keeps the backlog in place. Started recompressions end as described
in Recompression. A victim search in flight stops at its next head step without
a victim.
``STATUS.BACKGROUND_PAUSED`` is set once the replacement engine, the
recompression controller and the allocator have each reported that their work
in flight has ended. Work resumes at the next AR or AW
handshake or when any condition above stops holding. A slice that waits for
segments, for MSHRs or for a maintenance drain therefore never pauses the tick
processing and reclaim that free them. Recompression starts are held back as
described in Recompression, also while a reservation waits for segments.

Together with clock gates on every datapath register group and bank enables
only on access, the pause makes the slice idle: once 64 cycles have passed
with no upstream request outstanding or offered, no datapath flop toggles and
no SRAM macro is enabled until the next request. This holds while the
downstream port takes the write-backs already on their way.

Foreground work can outlast the last answer by more than 64 cycles, because a
victim waits for a write-back slot and the memory-side store reads SMT lines at
the memory's latency. The upstream port therefore holds back the answer that
would leave no request open while control reports work left that could not
end within the idle window, and the idle count starts only once the rest can.
A request is open until its first R beat or its B is offered, and the hold
acts at exactly these two points, never within a burst. Control raises the
hold one cycle after either of these:

* the miss engine has more fills that have neither installed nor failed than
  it may leave behind, a failed MSHR whose targets are answered but whose
  segments are not yet returned, or a victim still to be read from the data
  array or waiting for a write-back slot (in variant U, also a victim not yet
  taken by the store);
* in variant U, the memory-side store has an operation that will still reach
  the metadata cache, an SMT line read not yet answered, an SMT line write
  not yet sent or not yet answered by its write response, heap or run work,
  or an SMT clear.

In variant C the miss engine may leave up to four installs behind, and no
more than there are write-back slots free and not claimed, so that each can
evict a dirty victim without waiting for memory. Four installs end within the
idle window even when each walks a full chain for its victim in the tag
pipeline. In variant U it leaves none, because a dirty victim of an install
left behind makes the store look up its metadata, which can take an SMT line
read at the memory's latency.

Block writes that wait only for their write responses are not counted. They
are the write-backs already on their way, which the downstream port takes
while the slice is idle.

The hold never waits on an upstream answer, so an open MSHR does not count, and
background work ends through the pause above instead. The operations in flight
in the tag pipeline and the data array end within a few cycles and are not
waited for, so a lone raw hit keeps its latency. In variant C a lone read miss
keeps its latency as well, because its install may be left behind. A
store-back is not counted,
so a lone compressed hit keeps its latency too. The store-back never waits for
segments, so its install ends soon after the answer. A growth answers its
write only after its install. Answers that leave another request open are
never held, so a stream keeps its rate and only its last answer can wait. An
AR, AW or maintenance step offered in cycle ``t`` releases the held answer,
which is then offered in cycle ``t + 2``. If a read and a write could both be
answered in one cycle and would together leave nothing open, the B goes and the
R burst waits. Once the work left can end within the window, the held answer
is offered three cycles later.


Timing and idle power
=====================

The slice is designed for 575 MHz at the slow ASAP7 corner, a period of
1,739 ps, and the constraints give each port 20% of the period. Paths that
were too deep for this period are cut by registers at these places:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Place
     - Register and its cost
   * - Upstream port, same-block links
     - The 64 block compares of a new entry run in the cycle after
       insertion, from registered copies of the new blocks. For that cycle
       the new entry is held if the table holds a tail or an unresolved entry
       that could precede it. A request into a table without such entries is
       not held, so the latency of an unloaded read is unchanged.
   * - Upstream port, free entries
     - The two entries that the next AR (or maintenance step) and AW take
       are picked a cycle ahead, into registers, for each of the four ways
       in which this cycle's picks can be taken. The handshakes only select
       one of the four. An entry freed by a response handshake in cycle
       ``t`` can be taken by a new request in cycle ``t + 2``, so a full
       table still takes one request for every entry freed.
   * - Upstream port, same-ID links
     - A new request is linked behind the youngest earlier request of its
       ID and direction one cycle after insertion, from registered indices.
       If that request frees in the same cycle, the new request is released
       at once. Whether a new request has such a predecessor is decided
       from the ID on its channel before the handshake, so the acceptance
       logic only selects the entry.
   * - Upstream port, answer hold
     - The hold, the offers and the counts of open reads, writes and
       maintenance steps (up to three) are registered a cycle ahead, and
       that cycle's R start, B load and maintenance answer correct the
       counts. The hold reaches the R start and the B load as the last gate,
       so the read buffer's pop and the R and B registers keep their paths.
       A held answer leaves one cycle later than without the register.
   * - Control unit, maintenance steps
     - The step's valid comes from a flop, so the upstream port closes AR
       from registers in the cycles in which a step is shown.
   * - Control unit, error log
     - A write to ``ERRLOG_POP`` pops the head one cycle after its APB
       transfer completes, from a register, so the shift of the log does not
       start at the APB select and enable pins. The next read of the log
       comes at least two cycles later and already sees the new head. The
       place of each event among those of its cycle is registered with the
       events as one bit, and the log keeps its count one-hot beside the
       binary count, so each entry finds its event with an AND-OR and no
       add. The interrupt causes are decoded from the offered events before
       the register, so no compare reads an entry register that was never
       loaded.
   * - Upstream port, issue pick
     - The round-robin pointer moves past a pick in the cycle in which its
       lookup is first shown, not when the tag pipeline takes it, because the
       lock holds a shown pick until it is taken. The pointer therefore does
       not wait for the pipeline's ready.
   * - Data array, write data
     - A bank's write data register holds the data and poison flags of a
       segment unencoded, and the SECDED encoder sits between this register
       and the RAM. The encoder is off the arbitration path, at no cost in
       cycles.
   * - Data array, command ready
     - Each lane keeps a flag beside its credit count that is set while an
       entry is left, so a request is the AND of the valid and a flop. A
       bank decodes from its priority register which ports rank ahead of
       each port and grants the eligible port with no eligible port ahead
       of it, so no priority chain lies between a request and the ready.
       No cycle is added.
   * - Data array, responses
     - Each response FIFO keeps a copy of its head entry in a register. A
       pop loads it with the next entry, and a push loads it when the new
       entry becomes the head. The response leaves from this register and
       not through the head multiplexer. No cycle is added.
   * - Allocator, free stacks
     - A row spilled from the flop cache is written to the stack RAM one
       cycle later, from a register. A read-back word is registered before
       it is checked and inserted into the cache, two cycles after its read.
       A read-back is issued while the cached and returning rows of the
       stack are fewer than the spill level (4), and the cache has two slots
       above that level for the rows that return while pushes fill it. The
       spill is decided from the registered count and the pop alone: the
       bottom row spills when more than 4 rows stay cached after the pop.
       Inserts and pushes only steer the slot multiplexers. The push slot
       is decoded from the registered count for each case of pop and
       insert, and the pop and insert only select one of them. The free
       count and the per-bank use counts select among sums taken from their
       registers. The top is read through a multiplexer over the counts 1 to
       6, so an empty cache reads slot 0, which is never popped.
   * - Allocator, release fence
     - Every fence entry compares its read snapshot with the answered reads
       of each port in every cycle, and the head pointer selects only the
       result, so that the head pointer does not pass through a subtract.
   * - Tag pipeline walker
     - Busy, walking and waiting come from flops. The stop flag and the
       partial-match pair of a node are decided when its read is issued. A
       walk stopped only by a damaged link enters the write stage one cycle
       later than a clean stop.
   * - Tag pipeline search and write stages
     - Each of the two stages keeps the walk of its operation's link bank in
       a register of its own (932 bits at full size). The register loads in
       every cycle from the walkers' next walks, selected by the bank of the
       operation that the stage holds in the next cycle, so it equals the
       walker's walk whenever the stage reads it. The bank select of the
       walkers is then off the search and write paths. The set-local victim
       is found by two priority searches side by side, one over the
       positions at or after the victim pointer and one over all positions,
       with no rotation and no add.
   * - Tag pipeline replay queue
     - Pushes are registered before they are written. A replay can be
       issued two cycles after the write stage that sent it, at the
       earliest.
   * - Replacement engine, room checks
     - The room in the link and state RAM write queues, in the offer queue
       and in the pending-victim table is judged on the next fill and
       registered. The registered room equals the room that the current
       fill gives, so no operation waits longer. A reference writes its
       referenced bit when its state read returns, past the room check, so
       each state RAM write queue has four more entries than a link queue
       for the references already taken.

Queues whose storage is larger than 4,096 bits keep their entries in RAM
banks behind the RAM wrapper and only their two oldest entries in flops. The
banks have one write port each and at least one bank per push port, so
consecutive pushes never share a bank. The replay queue (16 entries) is the only one at
the full size.

A macro is enabled only in a cycle in which it is read or written. The
datapath register groups listed below sit behind a clock gate
(``zf_clock_gate``), one gate for each group. A gate's enable is the condition
under which its group loads. Where that condition comes late in the cycle, the
enable is a state kept in registers in which the group can load, so the gate
opens somewhat more often than the group loads. Every register of a group
still loads only under its own condition, so a gate never changes what a
register holds, and every gate is closed in the idle state described in
Background work.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Gated register group
     - Gate open when
   * - Upstream port
     - Request table fields, the links of the new entries and the youngest
       entry of each ID
     - a request or maintenance step is inserted
   * - Upstream port
     - Same-block and same-ID successor indices
     - in the cycle after an insertion
   * - Upstream port
     - Write response register
     - a response is loaded
   * - Upstream port
     - Burst position and R register
     - the R register is free or taken, and a burst is open or an entry is
       ready to start one
   * - Upstream port
     - Queue of writes waiting for data
     - an AW is accepted
   * - Upstream port
     - Write-buffer words held for the tag pipeline and the miss engine
     - a word arrives from the buffer or is held
   * - Upstream port, recompression controller, allocator
     - Error report of the unit
     - a report is loaded
   * - Tag pipeline
     - Walker registers
     - the walker is busy, or is being started or parked
   * - Data array
     - Access and write data registers of each bank
     - a port requests the bank, or a write-back
   * - Data array
     - Command register of each port
     - the port offers a command
   * - Data array
     - Read, check and merged-row registers of each port, and the entries
       of its response FIFO
     - the stage takes a command, or a response is pushed
   * - Data array
     - Head copy of each response FIFO
     - a response is pushed or popped
   * - Compressor
     - Capture, compare, classify, pack and result registers
     - the stage takes a beat or a block
   * - Decompressor
     - Command, fill, rank, hold, output and skid registers
     - the stage takes a command, a segment or a beat
   * - Recompression controller
     - Queue entries, segment buffer, answer registers, start queue entries,
       job records with the read order, and result image
     - the group takes an entry, an answer, a start or a result. The job
       records open for a start, a start answer, damaged data, and while the
       result unit holds a result, so their gate does not wait for the grant
       and write handshakes
   * - Recompression controller
     - Image write pointers and write position
     - the result waits for its grant or writes its image
   * - Allocator
     - Flop cache of each free stack, staged segment pointers, fenced groups
       and the node grant register
     - a row is inserted or pushed or the cache is above its spill level, a
       pointer is picked, a group is accepted, or a node is taken
   * - Replacement engine
     - Write stage of each link and state RAM group
     - a write arrives
   * - Replacement engine
     - Write queues of each link and state RAM group
     - a write is staged or drains
   * - Replacement engine
     - Offer queues, pending-victim entries, fetched link and state words
       and the IDs of references in flight
     - the group takes or drops an entry
   * - Miss engine
     - Five groups, listed in section Miss engine pipeline
     - the group loads
   * - Memory-side store (variant U)
     - Seven groups, listed in section Variant U memory-side store, Clock
       gates
     - the group can load
   * - Control unit
     - Each event counter with its step sum, the error log entries and the
       offered error events
     - the counter has a step, a clear or the reset, or the log takes, drops
       or shifts an entry

Valid bits, state machines, pointers and occupancy counts are control state.
They are reset and stay ungated. The event counters are control state as well,
but each loads only for an event, a clear or the reset, so each has a gate of
its own. Registers of a few bits that load with an enable (the request table's
lock index, the write buffer's read request, the recompression commit
registers and a data-array port's corrected count) stay ungated, because a
gate costs more than it saves there.

The synthesis lint keeps the latch and AND gate of ``zf_clock_gate`` in a cell
(``zf_clock_gate_cell``) with the pin names of a clock gating cell. Under
these names it takes the enable as latched, and so reports no race between
the registers that produce the enable and the registers behind the gate.

Maintenance
===========

The operations (clean, invalidate, clean-invalidate, by address or whole slice)
and their registers are given in the Interface specification, section
Maintenance.

By address
----------

A by-address operation enters the same-block ordering like a request and passes
the tag pipeline like an eviction. If an MSHR holds the block, the operation
waits until the MSHR has freed. A clean of a dirty block writes it back and
clears dirty, and the block stays where it is in its pool. An invalidate
removes the block without write-back. A clean-invalidate does both. A dirty
block whose address is in the write-back table is refused and retried after
that response. The operation completes when every write-back it issued, and
any write-back of the block that was outstanding when it started, has its
response. Requests to the block accepted after the operation wait behind it in
the same-block ordering until it completes, so no write reaches the block while
its write-back slot reads it through port D.

The operation is one entry of the request table, and it passes the tag
pipeline as often as needed. Every pass ends with done or with a retry, after
which the upstream port issues the entry again on the wake-up of the retry
reason (see Flow control). A pass that needs the block's pointers or a
write-back slot parks in the walker of its link bank, like an eviction, and
finishes in a second write stage. While it is parked the block counts as busy
for the victim search. The write stage decides as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Block at the write stage
     - Action and answer
   * - Held by an MSHR
     - Retry on an MSHR free
   * - Not resident, or clean under a clean
     - Done, or retry on a write response while the address is in the
       write-back table
   * - Busy (data commands in flight, an MSHR hold) or a pending victim
     - Retry at once
   * - Dirty under a clean form, address in the write-back table
     - Retry on a write response
   * - Dirty under a clean form
     - Write-back slot opened with the pointers. A clean clears dirty, a
       clean-invalidate removes the block and leaves its segments to the slot.
       Retry on a write response
   * - Under an invalidate, or clean under a clean-invalidate
     - Block removed and its segments released, retry at once
   * - No write-back slot or table entry free
     - Retry on a write response or a freed slot, block unchanged

A removal reports the tag to the replacement engine and aborts a recompression
of the block in flight. A clean does neither.

Whole slice
-----------

A whole-slice operation:

1. stops upstream acceptance and discards the recompression queue;
2. waits until the request table, the MSHRs, the tick backlog, the
   recompressions in flight, the pending victims, the write-back reads and the
   release fence are all empty, with background work running throughout
   because the MSHRs may need reclaim to finish;
3. stops reclaim, then walks every set in ascending order through the tag
   pipeline (primary ways 0 to 15, then the chained slots in chain order),
   and for the clean forms writes back every dirty block and clears its dirty
   bit;
4. waits for every write-back response;
5. for the invalidating forms, clears the set RAM, empties the pools, the
   pending-victim table and the free lists, and resets the pool occupancies;
6. in variant U, for the clean forms, writes back every dirty metadata-cache
   line;
7. completes and reopens acceptance.

Each set of the walk is one step in the request table. A step walks its set's
whole chain, opens a write-back for the first dirty block it finds, clears that
block's dirty bit and is issued again, so a set with ``n`` dirty blocks takes
``n + 1`` passes. The write-back slot of such a step keeps the segments, even
for a clean-invalidate, because the block stays in the set until step 5 clears
it. The steps of the invalidate form find nothing to do.

The invalidate form writes nothing back, so you lose dirty data with it. The SMT in DRAM
is never cleared by maintenance.


Variant U memory-side store
===========================

The miss engine talks to a block-transfer interface that carries a block
address, a size and 0 to 4 segments. In variant C an adapter in the miss engine
maps it to 4-beat bursts. In variant U the memory-side store serves it: it
looks up the block's SMT entry, reads or writes the block's run in the heap,
and updates the entry.

DRAM layout
-----------

Three regions are placed by registers (Interface specification, section Memory
layout in variant U).

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Region
     - Place and size
     - Content
   * - SMT
     - ``SMT_BASE``, ``SMT_SIZE / 16`` bytes
     - One 64-bit entry per covered block at
       ``SMT_BASE + 8 x (address / 128)``, four entries per 32-byte line
   * - Heap
     - ``HEAP_BASE`` up to ``HEAP_LIMIT``
     - Runs of 1 to 4 consecutive segments
   * - Free-run stacks
     - ``STACK_BASE``, ``SMT_SIZE / 4`` bytes
     - Stacks 1 and 2 share the first half, stack 1 growing up from
       ``STACK_BASE`` and stack 2 down from ``STACK_BASE + SMT_SIZE / 8``.
       Stack 3 grows up from ``STACK_BASE + SMT_SIZE / 8``

SMT entry
---------

====== =========== ============================================================
Bits   Field       Meaning
====== =========== ============================================================
[2:0]  size        0 all zero, 1 to 3 compressed, 4 raw
[5:3]  capacity    segments of the run, 0 (no run) or 1 to 4
[47:8] run base    first segment of the run, in 32-byte segments from
                   ``HEAP_BASE``
others reserved    zero
====== =========== ============================================================

An all-zero entry is an all-zero block with no run, so a cleared SMT means
all-zero memory. A block of size ``n`` occupies the first ``n`` segments of its
run and moves as one ``n``-beat burst. Size 0 moves no data. An entry with a
reserved bit set, a size or capacity above 4, a size above its capacity, or a
nonzero run base with capacity 0 is invalid: a fill that reads it answers its
targets with SLVERR and logs kind 11.

Pipeline
--------

The store takes up to one request per cycle into an operation queue of 32
entries, also while metadata misses or a metadata write-back are handled. The
data beats of a write-back follow its request, in request order, and the
store takes new requests while they arrive. The data of up to 16 write-backs
waits in write data slots until its block write is issued. That is twice the
miss engine's write-back slots, because a write-back keeps its slot through
a metadata miss. Requests flow from
the queue through these stages:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Lookup (3 cycles)
     - The tags of the metadata set are read, corrected and compared. A new
       lookup can start every cycle, the head of the allocation queue first
       and then the oldest operation that waits for a lookup.
   * - Line read (2 cycles)
     - A hit reads its SMT line from the data RAM of the metadata cache.
   * - Line queue
     - Up to 4 operations wait here with their line for the decision.
   * - Decision
     - The oldest operation in the line queue picks its transfer, and a
       write-back writes its new entry into the cached line and into the
       copies of that line in the line queue.
   * - Issue
     - The block read or write is checked against the transfers in flight
       and issued downstream. A write-back is answered here.

Operations of one SMT line follow each other through the lookup without
waiting for the write-backs ahead of them. A decision that writes an entry
also writes the updated line into the queued copies of that line, and into a
copy that arrives from the data RAM in the same or the next cycle, which was
read before the write. No line read starts in the cycle of the write, because
the write takes the data RAM. Every operation therefore decides on its line
as the write-backs ahead of it left it. At the end of the lookup each
operation goes one of three ways.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Outcome
     - When
   * - Line read
     - It hits, every older operation of its SMT line has passed the end of
       the lookup, its way is not the victim of a miss in flight, and the line
       queue has room. If an install, a decision or a victim read takes the
       data RAM in that cycle, the line read waits one cycle in a wait
       register.
   * - Park
     - Its line is being read, its way is the victim of a miss in flight, its
       metadata set already has a miss in flight, or it misses. It also parks
       behind an older operation of its line that is parked. A parked
       operation starts its lookup again when the miss it waits on ends.
   * - Lookup again
     - An older operation of its line has not yet passed the end of the
       lookup, or the line queue or the wait register is full. In the second
       case the lookups behind it start again as well, so that younger
       operations do not take the room ahead of it.

Operations of one SMT line therefore reach the decision in arrival order, so
operations on one block stay in order, and operations of other lines pass
them while they wait.

Up to 16 line misses are in flight, at most one per metadata set. A miss
entry holds the missing line, the victim way chosen by the lookup and the
operation that missed. The entry waits until no operation past the lookup
still uses the victim way. If the victim is dirty, its line is then copied to
the line writer. The missing line is read (one beat) once every earlier write
of that line has its response, and it is installed in the cycle after it
arrives. No lookup starts in that cycle, because the install writes the tag
RAM. The entry stays two cycles longer, so that lookups which read the old
tags still park on it, and then sends its parked operations back to the
lookup. A line that is being read is therefore never read a second time.
If the read fails, the operation that missed is answered with SLVERR and kind
5 (fill) or 6 (write-back) is logged. A victim already written back stays in
its way, clean, and the parked operations look up again.

Fills of consecutive SMT lines are served ahead of time. The store keeps the
newest line of the fills it accepts. A fill up to 8 lines past it moves the
stream on, a fill up to 48 lines before it leaves it alone (the miss engine
sends the fills of a stream out of order by up to about 30 lines), and any
other fill starts a new stream. On the fourth move in a row, and on every move after it, the
store fetches the lines up to 6 past the newest one that are not yet cached
or on their way. Write-backs are not counted, because they arrive in
eviction order. A prefetch is looked up like an operation, ahead of the
waiting operations but at most one at a time, and it takes a miss entry only
while more than two are free, so that two are always left to the operations.
A prefetch that finds the set busy or no spare entry is tried again. A failed
prefetch read answers no operation. Its parked operations look up again and
miss, and the failure is then logged with their own line read. No line past
the SMT end is fetched. The window runs from the next line not yet
fetched to 6 lines past the newest line, and a window that the stream has
overtaken or that lies past that reach starts again at the line after the
newest one. A prefetch lookup moves the window on only when its line is the
first line of the window, because a lookup that started before the window
started again must not skip the new first line. The window is emptied when the store is disabled or a metadata
write-back is asked for. The detector takes a fill in the cycle after it is
accepted and compares lines by their low 16 bits, so lines a multiple of
65,536 lines apart look close and can at worst start a few prefetches that
are not needed.

Dirty victims, dropped lines and the metadata write-back are written through
one line writer, which holds one line at a time. A damaged line is dropped
only into a free writer, and it waits a cycle when a victim read takes the
writer in that cycle. Up to 16 SMT line writes wait for their response, each
under its own ID. They use the IDs of the SMT clear, which are all free
once the clear has its last response, before the store takes a request.

A write-back that needs a run takes one that the allocator keeps ready, or
leaves the pipeline for the allocation queue (see Run allocation), so the
lookups behind it go on. The block transfers in
flight are tracked in 40 slots, enough for the 32 MSHRs and the 8 write-back
slots of the miss engine.

On the store rate workload of the Target workloads document, where every
lookup hits, the store moves one block every 2.75 cycles against a target of
4 (``make test-mem_store``, case ``metadata_hit_rate``), with up to 24 block
reads in flight downstream. Write-backs of raw blocks alone, every lookup a
hit and each block written again only after the 255 others, are answered one
every 4.00 cycles (case ``metadata_write_rate``), which is the write data
port's own limit of 4 beats a block. Raw write-backs over 256 SMT lines
taken in the same random order every round, so that nearly every one misses
and evicts a dirty line, are answered one every 6.50 cycles, both when each
block takes a new run and when it writes into its run (case
``metadata_write_miss_rate``). Each of them moves five beats on the write
channel, four of block data and one of the victim line. On the store miss
workload of the same document, where about half of the lookups miss, the
store moves one block every 4.59 cycles (case ``metadata_miss_rate``) with up
to 16 line reads in flight. The requirements set no target for these two
workloads. On a stream of fills of 1,024 consecutive raw blocks, whose 256
SMT lines are twice the metadata cache, each fill sent up to 8 lines late at
random, it moves one fill every 4.44 cycles against the 4.25 that the read
data port allows with one line beat for every four blocks (case
``stream_prefetch``, at most 5). Without the prefetch the same stream took
5.77 cycles. Each rate case runs in a process of its own (Test plan, unit
tests).

For the same reason a stream of raw fills whose SMT lines all miss the
metadata cache can carry at most 16 block beats in every 17 beats of the
read data port, which is 30.1 bytes of block data per cycle. The top-level
miss bandwidth case ``u_miss_bandwidth_58`` (``make test-top``) reaches 30.13
bytes per cycle against the target of 32, which is the bound. The case times
its window by address handshakes, so its figure can pass the bound by a few
cycles' worth. The top-level case
``u_tick_backlog``, a stream of fills of consecutive blocks, reaches 29.82
bytes per cycle of block data beside 1.87 of SMT lines, which is close to
the same bound.

Write-backs in eviction order rarely share an SMT line, so at the top level
nearly every one misses the metadata cache and writes a dirty victim line.
In ``u_write_stream_bandwidth`` the slice writes 13.78 bytes per cycle to
DRAM against 32, with one SMT line read for about every request. The store
alone answers such write-backs one every 6.50 cycles (case
``metadata_write_miss_rate`` above), which is about 19.7 bytes of block data
per cycle. At the top level every request of that case also brings the fill
of the written block, which looks up its own SMT entry, and which unit sets
the top-level figure was not measured. On the unit workload every miss uses the single port of the metadata data RAM four
times (victim read, install, line read and entry update), and a miss whose
metadata set already has one in flight waits for it. Their shares of the
6.50 cycles were not measured.

A fill whose SMT line misses waits for the line read and the install before
its block read is issued. In ``u_chained_miss_bandwidth`` the fills take the
lines of each tag in runs of eight, which the stream prefetch does not catch
in time, and the time from the block read request to the last fill segment
is 128 cycles on average with a DRAM latency of 58. Up to 16 line reads are
in flight and the operation queue of 32 entries keeps taking requests
meanwhile, so the miss engine waits 1.5 cycles on average for the store to
take a block read request (52 cycles with 16 entries and 8 line reads).

Metadata cache
--------------

The metadata cache holds 128 SMT lines of four entries (512 entries) in 32 sets
of 4 ways, indexed by SMT line number bits [4:0]. It is write-back and moves
whole 32-byte lines. Every write-back, and every fill that is not answered
from a waiting write-back (see Heap bound), looks up its entry. A miss reads
the line (one beat) and may first write back a dirty victim line (one beat).

A miss fills the lowest invalid way of its set. When all four ways are valid,
it replaces the way chosen by the set's 3-bit tree pseudo-LRU: bit 0 selects
ways 0 and 1 when clear and ways 2 and 3 when set, bit 1 then selects way 0
when clear and way 1 when set, and bit 2 likewise way 2 or way 3. Every lookup sets the bits on the path of the way
it hit or filled so that they point away from that way. The bits are 0 after
reset.

Every operation counts once in ``METADATA_CACHE_MISSES`` or
``METADATA_CACHE_HITS``: as a miss at the first lookup that misses, and
otherwise as a hit when it passes the decision. A hit whose line is then
dropped as damaged looks up again and counts as the miss it takes. A pass of
the allocation queue head through the pipeline counts as an operation of its
own.

Each way has its valid and dirty bit in flops. The tags are held in one
small RAM per way with SECDED. A tag with an uncorrectable error drops its
way (a dirty line in it is lost) and logs kind 11. A line with an
uncorrectable error is dropped when an operation reads it. Each entry of the
line carries its own SECDED code. If the line was dirty, it is first written
back with bit 63 set in every entry that has an uncorrectable error, so those
blocks read as invalid entries afterwards, while the other entries keep their
values and runs. Every operation past the lookup then looks up again and
fetches the line from DRAM.

Run allocation
--------------

* A block of size 0 needs no run. It keeps the run it has, or stays without
  one.
* A block placed with data for the first time takes a run of exactly its
  size.
* A later write-back that fits the run keeps it, also when the size drops,
  down to 0.
* A later write-back that no longer fits frees the run and takes a run of
  capacity 4, which then always fits.

The allocator keeps runs ready for the decision: one of each capacity 1 to
3 and three of capacity 4. A write-back that needs a run takes a ready run of
its capacity at the decision and goes on to the issue stage at once. It is
placed in the allocation queue instead when no run of its capacity is ready,
when the queue head is asking the allocator for a run, or, for a growth, when
the allocator has no room to take the old run, which it frees after the new
one was taken. A head that waits for heap space keeps asking, so write-backs
that need a run while the heap is exhausted queue up in arrival order. A head
that already has its run and passes through the pipeline again does not hold
up the write-backs behind it. A write-back in the allocation queue (16
entries, one for every write data slot) is answered only
when it has its run. The queue head takes its run from the allocator, from
the ready runs first, and then passes through the pipeline again to write its
data and its entry, and the old run is freed after that. A later write-back
of a block that is in the queue joins the queue behind it, and a fill of such
a block is answered from the newest queued write-back with no SMT lookup.

A capacity is armed when a write-back finds no ready run of it, and the
allocator refills the ready runs of armed capacities whenever it has no take
or free to do. A refill that finds no run disarms its capacity and makes no
log entry. A take from the bump pointer takes 4 cycles of the allocator. A
refill of capacity 4 with room for two runs takes two adjacent runs from the
bump pointer in one take when both lie below the limit and in the same 4 KiB
page, because write-backs of blocks written for the first time need a new run
each.

A block therefore allocates at most two runs and frees at most one, of
capacity 1 to 3, in its life. On growth the capacity-4 run is taken before the
old run is freed, so a write-back that finds no run keeps its old one.
Capacity-4 runs are never freed, so the store keeps free runs on three LIFO
stacks, for capacities 1 to 3. A run of capacity
``c`` is taken from:

1. the stack of capacity ``c``;
2. else the bump pointer;
3. else the smallest larger run on a stack, split: the request takes its first
   ``c`` segments and the rest is pushed onto the stack of its capacity.

No run crosses a 4 KiB boundary (128 segments). When a bump allocation would
cross one, the 1 to 3 segments before the boundary are pushed onto the stack of
that capacity as a free run and the run starts at the boundary. A run of
capacity 3 taken at bytes 4032 to 4127 of the heap therefore becomes a free run
of 2 segments at 4032 and a run at 4096.

A stack entry is 64 bits: the run base in bits [39:0], the other bits zero. Each
stack keeps its top 8 entries in flops. A push that finds 8 cached spills the
oldest 4 as one beat, and when fewer than 2 are cached and the DRAM part holds
entries, one beat of 4 is read back. A beat holds its entries oldest first,
entry ``i`` in bits ``64i+63 : 64i``. The bump pointer and stack depths are
flops.

A spill leaves with its command, so the allocator goes on at once. Up to 4
spills are in flight, each under its own ID, and each keeps its beat address
for its log entry. A refill waits until every spill has its response, because
it may read the beat of one, and the allocator waits for the refill's data.

A spill that fails cuts its stack back to the failed beat. The stack's depth
and beat addresses return to that beat, so the failed beat and every beat of
the same stack spilled after it are dropped, and their free runs are lost from
the heap. A spill or refill of that stack that waits when the cut comes goes
to the beat address the cut left. The failed beat may still hold the runs of an older spill, which
live blocks own again, so it must never be read back. New spills wait until
every spill in flight has its response, so that no late write lands on a beat
that is spilled again.

Heap bound
----------

Every block allocates at most 7 segments in its life, the ready runs hold at
most 14 segments more, and the bump pointer skips at most 3 segments for
every 128 it passes. The bump pointer therefore never passes
``(7 x SMT_SIZE / 128 + 14) x 128 / 125`` segments, and a heap of that many
32-byte segments (about 1.79 times ``SMT_SIZE`` plus 459 bytes, below 1.8
times ``SMT_SIZE`` for every allowed size) never runs out, so a heap of that
size needs no limit changes. With a smaller
heap you raise the limit when the slice asks for it (see below). Free runs never number more than one per covered block plus
one per 4 KiB the bump pointer has passed. Each half of the stack region has
room for two entries per covered block, so neither half overflows.

When no run can be had, the write-back waits at the head of the allocation
queue, ``STATUS.HEAP_WAIT`` is set, kind 7 is logged with the capacity needed
in its detail,
``IRQ_STATUS.HEAP_EXHAUSTED`` is raised and ``HEAP_EXHAUSTION_EVENTS`` counts
it. Write-backs that fit their run, and fills, go on. Later write-backs that
need a run wait in the queue behind it, in order, up to the 8 write data
slots. Raising ``HEAP_LIMIT`` lets the waiting ones proceed in order. A raise
that still leaves the first of them without a run is a new exhaustion event.

A write-back to a block whose entry is invalid (for example an entry with an
uncorrectable error in a dropped line) takes a new run as if the block had
none. The old run is not
freed, because its base cannot be trusted, so its segments are lost from the
heap until the next SMT clear.

Order in the store
------------------

* Operations on one block are performed in the order they arrive.
* A write-back updates its entry in the metadata cache at the decision and
  issues its run write at the issue stage. The store answers the write-back
  when the data write is issued, without waiting for the DRAM response.
* A clean by address ends with a write fence from the control unit, which the
  store takes at once and answers when every block write issued before it
  has its response. A failed write is therefore logged, and
  ``IRQ_STATUS.DOWNSTREAM_ERROR`` set, before the clean completes. Writes
  issued after the fence do not hold it. A whole-slice clean waits until the
  store has drained, every write response included, before it writes back
  the metadata cache.
* An SMT line is written to DRAM (evicted, dropped or written back by
  maintenance) only after every block write to a block of that line has its
  response, so an entry never reaches DRAM before the data it maps.
* A read of a DRAM address waits for the response of every earlier write to
  it.
* A write to a DRAM address (a run or an SMT line) is issued only after every
  earlier read of it has completed and every earlier write to it has its
  response. Because write-backs are answered early, two write-backs of one
  block can otherwise reach the same run together, and DRAM may complete them
  out of order (see the Ordering models, section Counterexamples).
* A freed run returns to a free stack at once. A transfer to a run that was
  freed and taken again waits at the issue stage, like any other write,
  until every earlier read of the run has completed and every earlier write
  has its response.

Enable
------

The first setting of ``CTRL.ENABLE`` after reset writes zero over the whole SMT
region, sets the bump pointer to ``HEAP_BASE`` and empties the stacks before
upstream acceptance opens, so all covered memory then reads as zero. This is
what makes the SMT agree with the heap after a reset. Later enables do not
clear.

Clock gates
-----------

Seven datapath register groups of the store sit behind clock gates
(``zf_clock_gate``). Each gate is open only in a cycle in which its group can
load, so all seven are closed while the store is idle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Group
     - Gate open
   * - Operation queue requests
     - a request is accepted
   * - Lookup stage registers
     - a lookup starts or is in its first two stages
   * - Line read stages, wait register and line queue
     - a hit passes the lookup, an op is in the wait register or the
       line read stages, or a decision updates a line
   * - Issue stage
     - an op passes the decision to the issue stage, and in the cycle after,
       when its transfer address is added
   * - Downstream command and write beat registers
     - a read or write command is offered to the AXI master
   * - Downstream read beat and write response registers
     - ``RVALID`` or ``BVALID`` is high, or a held read beat moves up
   * - Tracked transfer contents (run, block, ID and length of each slot)
     - a block read or write is issued


Sizes
=====

Everything scales with ``NUM_SETS``, which you set with the define
``ZF_NUM_SETS``. The full build uses 1,024 sets. The layout build uses 128 sets from the same RTL, constraints
and configuration.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Item
     - Formula
     - 1,024 sets
     - 128 sets
   * - ``SET_W``
     - log2(NUM_SETS)
     - 10
     - 7
   * - ``TAG_W``
     - 41 - SET_W
     - 31
     - 34
   * - Primary tags
     - NUM_SETS x 16
     - 16,384
     - 2,048
   * - Link nodes (``NUM_NODES``)
     - NUM_SETS x 8
     - 8,192
     - 1,024
   * - Chained tags
     - NUM_NODES x 2
     - 16,384
     - 2,048
   * - ``NODE_W``
     - SET_W + 3
     - 13
     - 10
   * - ``TAG_ID_W``
     - SET_W + 5
     - 15
     - 12
   * - Segments (``NUM_SEGS``)
     - NUM_SETS x 64
     - 65,536
     - 8,192
   * - Data capacity
     - NUM_SEGS x 32 bytes
     - 2 MiB
     - 256 KiB
   * - ``SEG_PTR_W``
     - SET_W + 6
     - 16
     - 13
   * - Rows per data bank
     - NUM_SETS x 4
     - 4,096
     - 512
   * - Sets per set/link bank
     - NUM_SETS / 4
     - 256
     - 32
   * - Tag entry code
     - TAG_W + 6 data bits
     - (44,37)
     - (47,40)
   * - Pointer code
     - SEG_PTR_W data bits
     - (22,16)
     - (19,13)

.. list-table:: RAMs
   :header-rows: 1
   :widths: 30 25 25 20

   * - RAM
     - 1,024 sets
     - 128 sets
     - Kind
   * - Data banks
     - 16 x 4,096 x 288
     - 16 x 512 x 288
     - single-port
   * - Set RAM
     - 4 x 256 x 879
     - 4 x 32 x 924
     - single-port
   * - Link RAM
     - 4 x 2,048 x 117
     - 4 x 256 x 117
     - single-port
   * - Pointer RAM
     - 32,768 x 88
     - 4,096 x 76
     - single-port
   * - Pool next
     - 4 x 8,192 x 21
     - 4 x 1,024 x 18
     - single-port
   * - Pool prev
     - 4 x 8,192 x 25
     - 4 x 1,024 x 22
     - single-port
   * - Pool state
     - 4 x 8,192 x 8
     - 4 x 1,024 x 8
     - single-port
   * - Segment free lists
     - 16 x 4,096 x 18
     - 16 x 512 x 14
     - single-port
   * - Node free lists
     - 4 x 2,048 x 16
     - 4 x 256 x 13
     - single-port
   * - Read buffer, write buffer
     - 128 x 256, 128 x 288
     - same
     - 1R1W
   * - Fill buffers, write-back buffer
     - 128 x 256, 32 x 256
     - same
     - 1R1W
   * - Fill segment buffer (U)
     - 128 x 256
     - same
     - 1R1W
   * - Metadata cache data, tags (U)
     - 128 x 288, four 32 x 41
     - same
     - single-port
   * - Store write data slots (U)
     - four 16 x 256, one per beat
     - same
     - 1R1W

The write buffer's 288 bits are 256 data bits and 32 strobes. Arrays of at most
4,096 bits are built from flops, larger ones from macros.
