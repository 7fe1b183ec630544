=================
Verification plan
=================

The slice is checked against the Slice specification by a C++ transaction
model and a C++ codec, both written from the specifications by engineers who
have not read the RTL. Expected values come only from the model, the codec or
the flat-memory scoreboard, never from the design. When the model and the RTL
disagree, the specification decides which one is fixed. The primitives, the
codec and every unit written so far have a testbench of their own, and
everything will be tested again at the top level.

Status
======

Every unit has a unit test, and the top level runs a smoke test and the
top-level suite. The table lists every test target with the result of its
last run.
Each target prints ``FAIL: <case>`` for a failed case and ends with
``<area>: N passed, M failed``. ``make test`` runs every target of the table
except the last five, and ``make <target>`` runs one.

.. list-table:: Test targets
   :header-rows: 1
   :widths: 18 56 26

   * - Target
     - Checks
     - Last run
   * - ``test-primitives``
     - SECDED codes of nine data widths with every single-bit and double-bit
       error position on a set of words, the RAM wrappers in flop and macro
       forms over 31 shapes, and the clock gate against a model and for
       glitches
     - 43 passed, 0 failed
   * - ``test-codec``
     - The C++ codec self-test, and the RTL compressor and decompressor
       against the C++ codec with and without back-pressure, with their
       latency bounds
     - 319,189 passed, 0 failed
   * - ``test-regs``
     - Offsets, fields and fixed values of the register header
     - 230 passed, 0 failed
   * - ``test-intf``
     - The interface checkers, with one legal run and three fault runs
       (valid dropped, payload changed, fence) that must stop on their own
       assertion
     - 4 passed, 0 failed
   * - ``test-harness``
     - Self-test of the harness on a loopback stand-in for the slice: AXI and
       DRAM checkers, scoreboard, variant U decoder and APB helpers, each with
       negative cases that must be caught
     - 52 passed, 0 failed
   * - ``test-model``
     - The C++ transaction model: ticks and victim search bounds, slot order,
       partial-tag walks, victim pointer, maintenance, SMT entries, metadata
       cache, runs and stacks, heap exhaustion, random traffic against a flat
       memory
     - 31 passed, 0 failed
   * - ``test-data_array``
     - Latency, one access per cycle, same-row hazards across ports,
       masked-write read-modify-write, single and double errors, poisoned
       code, bank fairness, bank enables, fence pulses
     - 15 passed, 0 failed
   * - ``test-alloc``
     - Order of fresh entries, reservations of two reserving clients and
       releases through a release-only client, the fence, bank preference,
       watermarks and reclaim requests, node lists, stack errors, damage
       reports of two lists in one cycle, of one list again before its
       report left and of 16 lists at once (one entry and one count step
       each), pause, the refill held while the slice is quiet,
       reinitialization
     - 26 passed, 0 failed
   * - ``test-repl``
     - The engine against the C++ pool model: mixed operations with idle and
       busy blocks, rotation and promotion bounds, empty search, the busy
       query live only around a search, a victim request while paused, a stream of tick and insert pairs with a victim
       pick every fourth pair, and a stream with one victim per pair found at
       the head of pool 0, each against one pair per four cycles. Every insert
       and replace sends new tag bits, and every victim and offer must carry
       the bits of its tag ID's last insert. A dropped victim that is then
       referenced, evicted and replaced must leave the lists intact, and tag
       bits damaged by back door must go out with the victim and an offer and
       be counted and logged once each. Damaged tag bits of two offers and a
       victim, found while the control unit takes no report, must make three
       kind 10 entries with their own tag IDs once it takes again. Twelve
       ticks that offer damaged tag bits meanwhile must count every damaged
       offer and log at least five, with a lost report if any is not
       logged. Single errors planted in the link
       and state words of every member must be counted once for every read.
       A double error in a link that a refill reads must end the pool at its
       last good member, and the members lost behind it must be evicted,
       replaced and referenced without touching the pool. A removal whose
       next link, previous link or state word holds a double error must end
       the pool before the tag (every pool for the state word), and the tag
       must be listed once when it is installed again. Both cases then run
       400 mixed operations against the model. A removal or replacement
       with a damaged previous link, sent zero to five cycles behind a tick
       that moves the head, must wait for the refill that reads the link to
       its tag and cut the pool before the tag. A member lost behind a cut,
       whose stale links name tags that have since been installed again as
       live members, must be removed or replaced after 16 cuts of its pool
       without changing the pool count or those members' links. A removal
       or replacement of a member behind the lookahead, sent zero to seven
       cycles behind a tick whose refill reads a damaged next link or state
       word, must match the model in the order the design took the cut and
       the removal, also when both come in one cycle. Streams of ticks with a
       replacement each, alone, with a reference each and with the members
       of pool 0 replaced in the order they came in (as misses into full
       sets replace them), must match the model and take at most three,
       four and three cycles per tick, so a miss every four cycles leaves
       the engine a cycle of margin without references. Three streams of 6,000 operations of every kind back to
       back, with victim searches, must match the model. A stream of
       references must take under two cycles each. Three streams of 5,000
       rounds of a tick, a replacement and two references on the tags of
       one bank, half of the references to pool heads, keep that bank's
       state reads busy while the references write. They must match the
       model without a state write queue past its depth (peak fill 9).
       Damaged next links, or state words, that the refills of two pools
       read in one cycle must make one kind 10 entry each with its own tag
       ID, also while control takes no report
     - 83 passed, 0 failed (3.76 cycles per pair with a victim per pair,
       2.85 with a victim every fourth pair, 2.02 cycles per tick with a
       replacement, 2.51 with the replacements in order, 3.73 with a
       replacement and a reference, 1.14 cycles per reference)
   * - ``test-recomp``
     - Commits of sizes 0 to 4, skips, the skip of an offer whose tag ID now
       holds another block, aborts by a touch, by an uncorrectable
       word and for lack of segments, queue drops, ``COMP_ENABLE`` off, pause,
       drain, the rate on a full queue of compressible blocks (7.87 cycles per
       block against 8), start order and results of overlapped jobs under
       back-pressure, abort of each of eight jobs in flight, pause and drain
       with jobs in flight, queued starts leaving one per cycle, no register
       change while idle
     - 37 passed, 0 failed
   * - ``test-ctrl``
     - Variants C and U: registers, counters, error log, interrupt, enable
       sequence, heap limit, maintenance by address (in variant U ending with
       the store's write fence) and whole slice, background pause and its
       conditions, and a unit's lost report, which makes no entry and sets
       ``OVERFLOW``
     - 66 passed, 0 failed
   * - ``test-mem_store``
     - Against a DRAM model that reorders responses: SMT clear at enable,
       4 KiB rule, run growth and shrink, random traffic, metadata write-back
       checked through the decoder, heap exhaustion and limit raise, the
       store rate with metadata hits, evicted SMT lines after the block data
       they map, SMT line read, block read and block write errors, damaged
       clean and dirty metadata lines, the error log entries of a failed SMT
       clear write, block read, block write and SMT line read (one each, with
       the downstream address, the response and the traffic class) and of a
       damaged clean line (with its SMT line address), several write-backs
       waiting for heap space, a dirty line with one damaged entry whose
       other blocks keep their entries, a clean line with two damaged
       entries (two kind 11 entries and two ``UNCORRECTABLE_ERRORS`` steps
       for its one drop), a fill through an invalid SMT entry
       and a damaged cached tag reported in the same cycle (two kind 11
       entries and two ``UNCORRECTABLE_ERRORS`` steps, the tag read 0 to 15
       cycles after the fill), one line read for every op of a missing line, hits
       under a miss, six line misses at once with two in one set, op order on
       one block across misses and behind a block write in flight, a failed
       SMT line read whose dirty victim, already written back, is not written
       again, and the store rate with half of the lookups missing, fills with
       the read data ready held, and a stream of fills, sent somewhat out of
       order, whose SMT lines are fetched ahead, followed by a second stream
       from the start that must not fetch past the SMT end, and fills in
       consecutive cycles, which start no prefetch on lines far apart and
       fetch exactly the six lines past a run of consecutive lines, and
       the store's seven clock gates, each of which must open under random
       traffic and none of which may be open from the 64th idle cycle on,
       and a damaged dirty line dropped within 8 cycles either way of a dirty
       victim read, whose intact entries must reach DRAM, the write fence of
       a clean (answered at once with no write in flight, only after the
       response of a failed block write issued before it, whose log entry is
       made by then, and not held by a write issued after it), ten stack
       spills that fail with up to four in flight, each logged with its own
       beat address, and failed refills logged with theirs, a fill whose
       damaged line is dropped counted as one metadata miss and no hit, and
       the write-back rate with metadata hits (raw blocks in eviction order,
       at most 4 cycles a block between answers), and raw write-backs that
       miss the metadata cache, over 256 SMT lines taken in one random order
       each round, first into new runs and then into their runs, with up to
       32 open and every block read back afterwards (the rates are reported
       and not checked, because the top-level write-back case holds the
       target). The heap exhaustion cases
       check the capacity needed in the detail of kind 7 (4 and 2).
       Two and then three failed block reads while the control unit takes no
       report must make two kind 5 entries each, and the third read a lost
       report (kind 15) that makes no entry.
       Every case watches that no SMT line write describes a run whose data
       write has no response yet. The stand-in for the miss engine sends a
       write-back's data beats on their own channel after its request, so
       requests are taken while earlier beats arrive. The five rate cases run
       in processes of their own, so that the random answer order of the DRAM
       model in them does not depend on the other cases.
     - 33 passed, 0 failed
   * - ``test-miss``
     - Variants C and U: target order in miss and growth MSHRs, store-back
       with a replayed install that waits for its wake-up, miss behind a
       write-back, second write-back refused, failed fill, damaged
       write-back, random traffic with back-pressure, twelve overlapping
       MSHRs with four mixed targets each, fills and write-backs whose
       requests are held while the memory side is not ready, write-backs
       held in the same way until every slot and the four-entry wait queue
       are taken (the next open must be refused, a waiting block must still
       be found in the table, and every block must reach memory and release
       its own segments once), the fill
       install rate on the miss fill rate workload, no RAM enable or
       register change when idle. Variant U adds write-back images and
       compressed fills against a memory-side store model, fills of every
       size opened with the memory side held so that their commands wait for
       the busy fill decompressor (each waiting command must stay unchanged
       until it is taken), and the fill install rate of compressed fills.
       Both variants add a failed fill whose reservation is granted late
       and the write-back rate of 256 streaming raw write-backs.
       Four failed fills granted after their answer, released one cycle
       apart, must each keep the MSHR until the grant and then return their
       four segments. A failed fill and a write-back answered with SLVERR
       must each be logged once with the response in the detail in variant
       C, and not by the miss engine in variant U. 48 streaming write-backs
       whose segment releases are held back at random must each release
       their own four segments once, and the interface checker sees that a
       waiting release never changes. Sixteen MSHRs, half with read targets and half with
       write targets, get their fills together. In the cycles in which a
       read and a write merge both want the fill buffer's read port, each
       must win at least a third, and every target must be served. Sixteen
       sector read misses whose reservations are held must get no answer,
       and every answer with the right data once the grants are let go. Seven
       sector read misses whose installs replay while write-backs that
       cannot send their data take 10 and then 6 of the slots and wait
       queue must get 0 and 2 answers, then 5 (the pace limit) once the
       write-backs leave, and every answer and write-back once the installs
       go through. In variant C, where a miss counts only until its port B
       write starts, port B is held for these cases, the misses whose writes
       started before it stalled are answered on top of the count, and every
       miss must be answered once port B runs. With 5 read misses answered
       and their install answers held (and port B in variant C), three more
       filled and granted misses must not start. Once the install answers
       return one per cycle, two of them must start their first reads in
       consecutive cycles in variant U. In variant C, once port B runs, all
       three must start, and in both the count must never pass the limit.
       With four installs in variant C (none in U) sent and their answers
       held, work left must stay low, and one more install must raise it. A
       failed fill granted after its answer must keep work left raised
       until its segments are returned. A store-back with segments at hand
       must install and free less than 64 cycles after its block without
       raising work left. With no free segments, which the stand-in
       allocator gives by waiting on a request with a hold and refusing one
       without, a store-back must ask without a hold, answer its merged read
       from the fill buffer, turn away a later merge, install and release
       nothing, and free less than 64 cycles after its block. A store-back
       with a write merged before its refusal must ask again with a hold,
       keep the write open until segments come, and then install the
       merged block. A failed growth must keep work left raised after its
       SLVERR answer until its segments are returned, and a failed
       store-back must free less than 64 cycles after its block. With every target answer held
       upstream, work left must fall once six read
       misses, a write miss and a failed fill have installed or failed, with
       at most four installs left in variant C.
       Over the whole run, work left must be raised in every cycle in which
       a port D answer or a segment release is owed. Variant
       U also streams 192 raw write-backs of blocks
       that compress to every size through both write-back compressors:
       every image must equal the one made for the same data alone, the
       first eight must decode through a fill, and raw blocks must be taken
       at 32 bytes per cycle. The idle case also checks that no
       gated clock of the miss engine runs (with the lanes' hold registers in
       variant U)
       and that the image buffer is not enabled. With
       ``MISS_ARGS=+miss_profile`` the testbench prints, at its end, the
       MSHR lifetimes with the time spent in each phase and the write-back
       slot lifetimes with the causes of refused opens. ``make
       miss-profile-c-bin`` (or ``-u-bin``) builds the top-level cases with
       the same probes, which then print at the end of every case.
     - 401 passed, 0 failed (181 in C, 220 in U). Fill install rate
       32.00 bytes per cycle in both variants, and 32.00 for compressed
       fills in variant U. Write-back rate 32.00 bytes per cycle in both
       variants, and 32.00 bytes per cycle of raw blocks taken for the
       compressible stream in variant U.
   * - ``test-up_port``
     - Both variants. Readies in reset and before enable, same-block order,
       AR and AW in one cycle, a pair at the last entry with no response on
       its way, every unsupported burst form, the
       ``SMT_SIZE`` limit (served in variant C), 64 requests in flight, a
       data error beat, one error log entry and one counter step for every
       damaged raw hit beat with the log holding back, no entry for a
       decompressor error beat, the port's share of the hit latency,
       maintenance by address, random traffic, reset in the middle of
       traffic
     - 74 passed, 0 failed (37 in C, 37 in U)
   * - ``test-tag_pipe``
     - Hits in primary ways and at every chain position with data, installs,
       chain growth to eight nodes, write hits, same-set serialization,
       set-local victims skipping busy and pending entries, the rotating
       victim pointer, replay when every entry is excluded, hit latency
       (lookup handshake to first port A command, 5 cycles for a primary
       way and one more per node read), the install wake-up, a parked
       victim kept busy, orphan release after a chain cut, the drop of a
       compressed block with a damaged segment, clean, invalidate and
       clean-invalidate by address on dirty, clean, absent, chained and
       MSHR-held blocks, retries while a write-back slot is missing or a
       write-back is outstanding, whole-set steps that write back one dirty
       block per pass in way and chain order, a parked step holding its
       block, a set-local victim that skips the head under examination by
       the victim search, the drained level waiting for a queued release,
       a start, commit and eviction that finish under a pause, a masked
       write that leaves a damaged word in place (SLVERR, one kind 1 entry
       with the block address and segment pointer, one
       ``UNCORRECTABLE_ERRORS`` step), a compressed hit with a damaged
       segment right behind a clean one, of which only the damaged one is
       flagged on every beat and dropped, a read hit on a damaged segment
       pointer (SLVERR, kind 3 with the pointer index, one leaked segment,
       the three other pointers released once), two damaged pointers on a
       read hit (two leaked segments, two entries in index order),
       damaged pointers found by a clean and a dirty eviction, a clean and a
       dirty set-local victim and a clean-invalidate (one kind 3 entry with
       the block address, one ``UNCORRECTABLE_ERRORS`` step and one leaked
       segment per damaged pointer, the undamaged pointers released once and
       no write-back), an eviction with all four pointers damaged, two read
       hits in a row with four damaged pointers each (eight entries, four
       per block in index order, eight steps), a compressed read hit dropped on a
       damaged pointer, which ``COMPRESSED_READ_HITS`` does not count, lookups to two sets of one
       bank in consecutive cycles, a walk sent round again because another
       set of its bank holds the walker, one tick per primary miss for a
       lookup sent round twice for want of an MSHR and one more for the next
       request on its index, and 64 fills into full chains of four sets at
       no more than four cycles each. Damaged pointers met by a recompression
       start, a store-back and a growth install, a compressed and an
       incompressible commit, a read followed by an eviction of its block and
       two reads of one block must each make exactly one kind 3 entry, one
       ``UNCORRECTABLE_ERRORS`` step and one leaked segment per pointer,
       leave the block in at most one tag and write nothing back. A bound
       checker asserts
       that every hit slot is freed within four cycles once no job of its
       own is left in the pointer stage, the queues or the data unit. Two
       store-back MSHRs freed without an install must each end their hold
       on the miss engine's free strobe
     - 265 passed, 0 failed
   * - ``test-top-smoke``
     - Variant C at 128 sets: registers after reset, enable, a write miss and
       two reads with the scoreboard
     - 2 passed, 0 failed
   * - ``test-top``
     - The top-level suite of both variants at 128 sets: enable sequence,
       strobes, same-cycle AR and AW, per-ID order, 64 in flight,
       unsupported bursts, random traffic, reset in mid-traffic, maintenance,
       the six ordering cases, the four corner cases of the requirements, the
       design review cases and the read-hit latency, idle power and DRAM
       traffic targets
     - 86 passed, 10 failed (known failures), each case run on its own with
       its registered seed on the merged design (main at fe63dae): 43 of 47
       cases pass in variant C and 43 of 49 in variant U. ``make test-top``
       itself was not run on that tree
   * - ``test-top-long``
     - ``c_fills_against_model`` and ``c_fills_pool_lockstep`` on the
       variant C build at 128 sets without coverage, both at once, with a
       limit of 5,400 s each. ``make test`` and ``make ci`` leave them out
       because of their length. Known failures are counted apart, as in
       ``make test``
     - 0 passed, 2 failed, both known failures (see Last runs below).
       ``c_fills_against_model`` took 420 s and ``c_fills_pool_lockstep``
       284 s
   * - ``test-top-full``
     - Both variants at 1,024 sets, side by side: the decompression share on
       the 1 MiB working set (variant C), and with skewed reuse and cold
       misses (both variants)
     - The share case passed with 0 in an earlier run. The skewed cases were
       run from the full-size binaries by name: 0.0466 in both variants,
       both pass. The make target itself was not run after the variant U
       build was added
   * - ``test-sim``
     - The SystemVerilog unit testbenches under the simulator, four-state
       (see below)
     - 293 passed, 0 failed
   * - ``test-top-sim``
     - The top-level C++ harness of variant C at 128 sets built by the
       simulator from the same sources as the Verilator build: enable and
       reset values, AR and AW in one cycle, 64 in flight, unsupported
       bursts, per-ID order, strobes, reset in mid-traffic. The back-door
       error cases are not run there, because they fail at once without the
       symbol table
     - 7 passed, 0 failed
   * - ``coverage-report``
     - Line and branch coverage of the RTL from the counts of the last
       ``test-top`` run, against 90 % of the slice (see Measuring coverage)
     - 2 passed, 0 failed (98.5 % of lines, 97.4 % of branches, clean-clone
       CI run)
   * - ``formal-codec``
     - Bounded proofs of the codec: sizes over every block (depth 20), and
       the round trip over two reduced block spaces (depth 35). ``make ci``
       runs the size proof only
     - all three passed on an earlier run; see Formal properties
   * - ``formal-slice``
     - Ownership of segments and link nodes in the allocator, the chain,
       one-tag, node, miss and segment rules of the tag write stage, block
       uniqueness in the miss engine, pool membership in the replacement
       engine and request order in the upstream port, at the proof size
       (see Slice invariant proofs)
     - ownership of free stacks and link nodes and miss engine uniqueness
       proved by induction, allocator bounded at depth 7, replacement
       membership at depth 8 and upstream order at depth
       8, every write-stage rule proved for every pass, covers
       reached. ``make ci`` runs every proof but ``alloc_own`` (see Slice
       invariant proofs)
   * - ``model``
     - The seven runs of the Ordering models
     - no error found in any run
   * - ``model-faults``
     - The ten runs of the Ordering models with one rule in its unsafe form,
       each of which must find its counterexample
     - every run found its counterexample

``test-sim`` runs the testbenches of SECDED, the RAM wrappers, the clock gate,
control (variants C and U), the data array, the allocator, the recompression
controller and the miss engine (variants C and U) at 128 sets under the
simulator, which is
four-state. The testbenches driven from
C++ (codec, replacement engine, memory-side store, upstream port, harness) run
under Verilator only. The four-state runs found a free-segment sum that was
reset to zero in the allocator, an unknown ready in the miss engine's
write-back path and a power-up settle counted as a glitch by the clock-gate
testbench. All three were fixed.

.. list-table:: Not yet written
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Status
   * - Replacement membership by induction, and over errors that cut a
       pool
     - bounded at depth 8 without damaged words only
   * - The answer-time bound of the upstream port
     - not proved

Harness
=======

The top-level testbench is a C++ harness around ``zf_slice``. It runs under
Verilator through a thin adapter, and the simulator builds the same harness
through its Verilator-compatible front end (``test-top-sim``, variant C).
Its model has no symbol table, so the harness, which looks for Verilator's
symbol-table header, builds the back-door RAM access without its scope walk
and registers the error cases that use it as cases that fail at once. Line and branch coverage are
counted under Verilator only.
Every bound checker of the design is compiled in, and an assertion failure
fails the test. Flops and RAM models start from random values drawn from the
test's seed, so nothing passes by relying on initial values.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Job
   * - Upstream driver
     - Issues reads and writes on up to 64 IDs with random gaps, random
       strobes and random ``rready`` and ``bready`` back-pressure. Presents W
       before AW on some writes.
   * - Upstream monitor
     - Checks the AXI handshake rules, per-ID response order, that R bursts
       are not interleaved and that every request gets exactly one response.
       Records acceptance order for the scoreboard and the model.
   * - DRAM model
     - Serves the downstream port from a sparse byte memory. Each transaction
       takes a latency drawn from 60 to 200 cycles, responses return out of
       order across IDs, and ``arready``, ``awready`` and ``wready`` are
       randomly low. Errors can be injected per transaction. It checks the
       downstream rules of the Interface specification (burst shapes, no
       4 KiB crossing, one transaction per ID, no overlapping read and write
       outstanding) and drops its in-flight transactions on reset while
       keeping its memory.
   * - APB driver
     - Runs the enable sequence, maintenance, register accesses and the error
       log, and reads the counters.
   * - Scoreboard
     - A flat byte image of memory. Writes are applied in acceptance order
       per block, and every read must return the image as it stood when the
       read was accepted. SLVERR beats are checked only for their response.
   * - Transaction model
     - Takes the accepted requests in order and predicts every outcome: hit
       kind, chain position, slot, victims, pools, recompression results,
       write-backs, counters, error-log entries and, in variant U, the SMT
       and heap contents. Invalidations of dirty blocks and dropped blocks
       update the scoreboard from the model.
   * - C++ codec
     - Gives the expected image and size of every block, bit-exact.
   * - Variant U decoder
     - At checkpoints (after a whole-slice clean and at the end of a test)
       reads every covered block through the SMT in the DRAM model, decodes
       it with the C++ codec and compares it with the scoreboard. It checks
       every entry and run (reserved bits, heap bounds, 4 KiB rule, no
       segment in two runs, the codec's own image) and keeps the runs seen
       at earlier checkpoints until a reset, so that a run replaced other
       than by growth into capacity 4, a dropped run, or more than two runs
       and 7 segments in a block's life fails the test.
   * - Error injector
     - Flips bits of a word in the RAM models by back door. The memory arrays
       of the macro models and of the wrappers' flop arrays are made visible
       through the simulator's scope table, so the product RTL has no switch
       for it. A test finds its word by content (a tag entry by its tag,
       valid, dirty and size bits, a data word by its 64 bits) and flips two
       bits of one code word.
   * - Activity probe
     - Counts, per cycle, enabled macros (from the macro models) and open
       clock gates of datapath register groups, for the idle target.

With more than one request outstanding, the order of background work is free,
so the model checks data, responses, counters that do not depend on timing,
and the structural invariants at quiet points. With one request outstanding
the model must also match the pools move by move. There the harness takes
from a monitor only the moments at which reclaim asks for a victim, because
their timing is left free by the specification. The model decides every move
and every victim, and the harness checks that reclaim asks only below its
watermark.

Every test uses a fixed seed, prints its progress and its seed as it runs, and
ends with one pass or fail line. The whole ``make test`` target aims at ten
minutes.

Pool movements against the model
================================

The cases ``c_pool_lockstep`` and ``u_pool_lockstep`` of ``test-top`` compare
every movement of the replacement pools with the C++ transaction model. You
run one with ``build/top_tests/c/zf_top_tests +test=c_pool_lockstep`` (or the
``u`` build and name). The test issues 4,000 requests one at a time on a
footprint of four times the array (1 MiB at 128 sets), a quarter of them
writes and three in ten to one of the last 48 blocks, so that references,
promotions and demotions occur. After each response it waits until the pools
have been quiet for 24 cycles. It then ends with three read hits, which resume
background work that has paused, and compares what is left.

A probe module (``zf_top_pool_probe``) is bound to every place in the design
that moves a tag in or out of a pool list. It reports one movement per cycle
and instance with the tag ID, the pool it leaves and the pool it enters, in
which pool 4 stands for no list.

.. list-table::
   :header-rows: 1
   :widths: 10 50 20 20

   * - Kind
     - Movement
     - From
     - To
   * - 0
     - Insert of an installed block
     - 4
     - 0
   * - 1
     - Tick promotion of a referenced head
     - pool
     - next higher pool (3 stays 3)
   * - 2
     - Tick demotion of an unreferenced head
     - pool
     - next lower pool
   * - 3
     - Rotation of a busy head during a victim search
     - pool
     - same pool
   * - 4
     - Victim picked into the pending-victim table
     - pool
     - 4
   * - 5
     - Removal other than a victim pick (a set-local victim, an invalidation)
     - pool
     - 4
   * - 6
     - Return of a refused victim
     - pool
     - same pool
   * - 7
     - Promotion of a referenced head by a victim search
     - pool
     - next higher pool (3 stays 3)

The model is stepped in the design's order, which the observed stream
gives. Each request is split into its lookup (with the tick of a miss or the
reference of a hit) and the install of a miss. A victim search is run in the
model when a search movement is seen that no open model step expects, after
the lookups of every request accepted at least three cycles earlier. A victim
stays pending in the model until the next lookup or install, when it is
evicted, or until the design returns it. The design decides when a search
runs, and the model decides every movement that the search makes, so a
search that picks another victim or moves another head is a mismatch.

Two streams are compared, not windows per request, because background work
pauses after 16 cycles without an upstream request and movements can lag the
request that caused them. A seen movement must equal, in kind, tag ID and both
pools, one of the first movements of an open model step, where the number of
movements seen in that cycle sets how far into each step it may look. The
order inside a cycle is free, and so is the interleaving of movements of
different steps. At the end no expected movement may be left, and the test
fails when it has seen no movement at all. The first mismatch stops the test
with the request number, its address, the model step, the expected movement
and the seen one. The model is configured as variant C in both builds,
because the pools behave the same in both variants.

Tag IDs are compared in full. The specification fixes every part of an
install's choice (the lowest invalid way, the first empty slot in chain order,
a new node while the chain is shorter than eight and the link bank's free list
is not empty, then the set-local victim) and also the order in which a free
list gives nodes, so the node number of a chained ID is compared as well.
The model treats as busy the block of a hit while it is in flight, and for 64
cycles after the response when the hit opened a store-back or growth MSHR.
A search that rotates a head which the model does not know to be busy is
reported as a mismatch and must be judged by hand.

When an insert and a victim pick are seen in the same cycle, the install is
placed first and the victim is evicted only after it, because the install
chose its slot some cycles before it was reported. A victim picked in an
earlier cycle is evicted before the next lookup or install.

A movement of a cycle that no model step gives is tried again after the
other movements of that cycle, and only then reported. Two searches can
report in one cycle, and the second one's movements can be matched only
once the first one's step has been taken.

The comparison itself is checked by ``c_pool_lockstep_checker`` and
``u_pool_lockstep_checker``, which run without the design. They feed the
movements of a second model, which places its own searches, in groups of one
to three per cycle with the order inside each group reversed, for the same
kind of traffic. This stream must match, and three copies with one tag ID
changed (near the start, in the middle and at the end) must each be reported.
``c_pool_lockstep_checker_seeds`` and ``u_pool_lockstep_checker_seeds`` make
the same checks on seeds 0 to 20.

The order in which a link bank's free list hands out nodes is checked on its
own by ``c_node_reuse`` and ``u_node_reuse``. Set 1 fills its 16 primary
ways and rows 0 to 2 of link bank 1. The blocks of rows 1 and 0 are then
invalidated by address, in that order, and five more blocks of set 1 must
take row 0 (both slots), row 1 (both slots) and then the never-used row 3.
A second set of the bank (set 5) then takes row 4. Every install's tag ID
is compared with the one that the specification gives, and the model, run
beside the design, must give the same ID.

.. list-table:: Last runs (``zf_top_tests +test=<case>``, 128 sets)
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Result
   * - ``c_pool_lockstep_checker``, ``u_pool_lockstep_checker``
     - Pass on their registered seed and on each of seeds 0 to 20
       (``+seed=N``), in both variants.
   * - ``c_pool_lockstep_checker_seeds``, ``u_pool_lockstep_checker_seeds``
     - Pass
   * - ``c_node_reuse``, ``u_node_reuse``
     - Pass, in both variants, once a released node becomes its bank's
       spare. Before that the tag pipeline's spare node was the never-used
       row 3, taken before rows 1 and 0 were released, so row 3 came first
   * - ``c_pool_lockstep``
     - Pass. 4,000 requests, 3,270 movements matched (2,374 inserts, 310
       tick moves, 359 victims, 227 search promotions). It took 65 s
   * - ``u_pool_lockstep``
     - Pass. 4,000 requests, 2,992 movements matched (2,373 inserts, 225
       tick moves, 255 victims, 139 search promotions). It took 94 s

Planned tests
=============

The planned tests below name the intent. Many of them are now cases of
``test-top`` under other names (for example ``c_strobe_patterns`` or
``u_whole_clean_compare``), and most of those still fail, as the known-issues
list says. Tests that take a variant run in both unless their name starts with
``test_u_``.

Directed
--------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Checks
   * - test_read_miss_fill
     - Read miss, fill, then hits on both sectors and both WRAP orders
   * - test_write_miss_allocate
     - Write miss with full and partial strobes, all-zero strobes
   * - test_raw_write_hit_masked
     - Every strobe pattern class on a raw block, read-modify-write words
   * - test_compressed_read_hit
     - Hits on sizes 0 to 3, critical sector first, store-back installed
   * - test_growth_write
     - Writes to blocks of sizes 0 to 3, B after install, later merges
   * - test_mshr_merge_limit
     - Four targets, a fifth request replays and hits after the install
   * - test_install_slot_order
     - Invalid way, empty node slot, new node at the head, set-local victim
   * - test_chain_walk_positions
     - Hits at every chain position, partial-tag aliases
   * - test_pool_ticks
     - Single outstanding misses, pools compared with the model every request
   * - test_victim_search_bounds
     - 97 rotations, 8 promotions, move to the next pool, new sweep after
       promotions, search ending without a victim
   * - test_recomp_outcomes
     - Commits of sizes 0 to 3, size 4 marking incompressible, skips, drops
       on a full queue, started = committed + aborted
   * - test_recomp_abort_touch
     - Abort by read hit, write, eviction and invalidation before the commit
   * - test_writeback_paths
     - Clean and dirty evictions, raw and compressed, slot and table limits
   * - test_unsupported_requests
     - Every unsupported burst form, exclusive accesses answered OKAY
   * - test_per_id_order
     - 64 IDs, mixed hits and misses, per-ID and per-direction order
   * - test_same_block_ar_aw
     - AR and AW to one block in one cycle, read sees the old value
   * - test_maint_by_address
     - Each operation on resident, absent, dirty, clean and MSHR-held blocks
   * - test_maint_whole
     - Each operation on a full cache, counters and occupancies after it
   * - test_enable_and_comp_enable
     - ENABLE cleared and set with traffic, COMP_ENABLE off and on
   * - test_counters
     - Every counter against the model, COUNTER_CLEAR
   * - ``c_miss_counts``, ``u_miss_counts``
     - 4,096 reads and then 4,096 full-sector writes of distinct blocks at the
       full request rate, DRAM at 58 cycles, so the MSHRs stay full:
       ``READ_MISSES`` and ``WRITE_MISSES`` each count exactly the 4,096
       requests, and no hit is counted
   * - ``c_growth_counts``, ``u_growth_counts``
     - Two blocks of one-segment data are written, read and ticked out of
       pool 0 until both are recompressed. One full-sector write of the
       first opens a growth and steps ``WRITE_HITS`` and
       ``GROWTH_INSTALLS`` by one each, two writes of the second back to
       back step ``WRITE_HITS`` by two, and ``WRITE_HITS`` plus
       ``WRITE_MISSES`` equals the writes accepted
   * - ``c_growth_pointer_error_counts``, ``u_growth_pointer_error_counts``
     - A write to a compressed block whose segment pointer holds a double
       error gets SLVERR, installs no growth and counts once as a write hit
   * - ``c_pointer_error_counts``, ``u_pointer_error_counts``
     - A double error planted in one segment pointer of a dirty raw block,
       then two reads: the interrupt, one kind-3 entry with the pointer
       index, ``UNCORRECTABLE_ERRORS`` and ``LEAKED_SEGMENTS`` +1 each, and
       no further count on the second read
   * - ``c_evict_damaged_pointer``, ``u_evict_damaged_pointer``,
       ``c_evict_damaged_pointer_clean``, ``u_evict_damaged_pointer_clean``
     - A double error planted in segment pointer 2 of a dirty (or cleaned)
       raw block in way 0 of a full set, then a fill of a new block into the
       set that replaces it without a lookup: one kind-3 entry with the
       block address and pointer index 2, ``UNCORRECTABLE_ERRORS`` and
       ``LEAKED_SEGMENTS`` +1 each, no write-back. After 1,200 more blocks
       are written no coded pointer names the lost segment, and every block
       reads back its data (the dropped dirty block its memory copy)
   * - ``c_evict_damaged_pointers``, ``u_evict_damaged_pointers``
     - The eviction case with pointers 1 and 3 damaged: one kind-3 entry for
       each, ``UNCORRECTABLE_ERRORS`` and ``LEAKED_SEGMENTS`` +2 each
   * - ``c_reclaim_damaged_pointer``, ``u_reclaim_damaged_pointer``
     - A double error planted in segment pointer 2 of the first block
       written, which stays at the head of pool 0, then 2,112 more blocks so
       that reclaim evicts it as a global victim: one kind-3 entry,
       ``UNCORRECTABLE_ERRORS`` and ``LEAKED_SEGMENTS`` +1 each, no
       downstream write of the block (variant C), no coded pointer naming
       the lost segment, and the block then reads its memory copy
   * - ``c_compressed_hit_damaged_pointer``,
       ``u_compressed_hit_damaged_pointer``
     - A block of codec size 3, recompressed, with a double error in pointer
       2, then read: SLVERR, one kind-3 entry with pointer index 2,
       ``UNCORRECTABLE_ERRORS`` and ``LEAKED_SEGMENTS`` +1 each and no step
       of ``COMPRESSED_READ_HITS``
   * - ``c_recomp_start_damaged_pointer``, ``u_recomp_start_damaged_pointer``,
       ``c_recomp_start_damaged_pointers``, ``u_recomp_start_damaged_pointers``
     - A compressible raw block, written first and referenced, gets a double
       error in pointer 2 (or pointers 1 and 3), and the misses of three more
       blocks then tick it into pool 1, so that a recompression start reads
       the damage. One kind-3 entry for each damaged pointer with the block
       address, ``UNCORRECTABLE_ERRORS`` and ``LEAKED_SEGMENTS`` +1 for each,
       no step of ``RECOMP_SKIPPED``, no write-back and no tag left holding
       the block. A later read of the block misses and returns the memory
       copy, and every other block reads its data
   * - ``c_store_back_damaged_pointer``, ``u_store_back_damaged_pointer``,
       ``c_store_back_damaged_pointers``, ``u_store_back_damaged_pointers``
     - A recompressed block of codec size 3 is read, and pointer 2 (or
       pointers 0 and 2) is damaged at the first R beat, after the hit has
       read the pointers and before its store-back installs. The case fails
       if the pointer word has already changed by then. The same entries and
       counts as above, no write-back, at most one tag holding the block
       (the set and link RAMs are scanned through the back door), and the
       block then reads the data of the store-back
   * - ``c_growth_damaged_pointer``, ``u_growth_damaged_pointer``,
       ``c_growth_damaged_pointers``, ``u_growth_damaged_pointers``
     - The store-back case with a full-sector write in place of the read,
       which opens a growth. The damage is planted 18 cycles after the AW
       handshake. The write must be answered OKAY, and the block then reads
       the written data
   * - ``c_read_then_clean_damaged_pointer``,
       ``u_read_then_clean_damaged_pointer``,
       ``c_read_then_invalidate_damaged_pointer``,
       ``u_read_then_invalidate_damaged_pointer``
     - A dirty raw block with a double error in pointer 2 is read (SLVERR),
       and a clean or invalidate by address of the block is started 0 to 24
       cycles after the read is queued, in 12 trials on 12 sets. Every trial
       must give exactly one kind-3 entry, ``UNCORRECTABLE_ERRORS`` and
       ``LEAKED_SEGMENTS`` +1, no write-back, no tag holding the block, and a
       later read of the memory copy
   * - ``c_read_then_evict_damaged_pointer``,
       ``u_read_then_evict_damaged_pointer``
     - The same block in way 0 of a full set, where a miss on a new block
       replaces it. A first trial without the read measures the cycles from
       the miss's acceptance to its install, and 14 more trials send the read
       of the damaged block from 32 cycles before to 8 cycles after that
       install. The same checks per trial, except that a read after the
       eviction may install the block again from memory (at most one tag
       then), the read taking SLVERR or the memory copy, and every block of
       the set reading its data
   * - ``u_metadata_entries_damaged``
     - Double errors planted in the entries of blocks 2 and 3 of a clean
       cached SMT line, then a fill of block 0, which reads the line once:
       two kind-11 entries at the line's address, ``UNCORRECTABLE_ERRORS``
       +2, and blocks 2 and 3 then read their data from the line read again
   * - ``u_invalid_entry_count``
     - Five SMT entries outside the metadata cache made invalid in DRAM
       (size 5, two reserved bits, size above capacity, a base with
       capacity 0), one read each: SLVERR, one kind-11 entry and
       ``UNCORRECTABLE_ERRORS`` +1 per read
   * - ``u_spill_cut_waiting``
     - Memory latency 150 to 300 and every fifth stack spill answered
       SLVERR while 110 runs of capacity 1 are freed and taken back: no
       spill write to a beat with a write still open, every write inside
       the layout, every block decoding through the SMT and reading back
   * - ``c_down_interleave``, ``u_down_interleave``
     - 48 stored blocks of 1 to 4 segments read at once on IDs 0 to 47 while
       the memory interleaves R beats across IDs beat by beat, at latency 60
       and 1: every read against the scoreboard, at least 8 interleaved beats
   * - ``c_down_reset_drain``, ``u_down_reset_drain``
     - A memory that is not reset returns the block reads left from before
       a 4-cycle reset inside the drain window: every old beat taken, none
       left, then the covered megabyte written, read back and compared
   * - ``c_up_port_paths``, ``u_up_port_paths``, ``c_down_port_paths``,
       ``u_down_port_paths``
     - Every input of one AXI port changed between clock edges, with one
       request-table entry left and with R beats offered on every ID while
       fill buffer banks are busy: no output of the same port changes
       before the next edge
   * - ``c_hit_latency_by_size``, ``u_hit_latency_by_size``
     - Blocks of codec sizes 0 to 4 in primary ways, sectors 0 and 1, read
       raw and then compressed, alone and back to back: every raw hit at
       most 12 cycles, every compressed hit at most 6 over the raw hit on
       the same tag
   * - ``c_counter_sums_random``, ``u_counter_sums_random``,
       ``c_counter_sums_no_compression``, ``u_counter_sums_no_compression``,
       ``c_counter_clear_mid_traffic``, ``u_counter_clear_mid_traffic``
     - 6,000 mixed requests on 64 IDs with maintenance by address in flight,
       with and without compression: every sum and bound of the Counters
       table that the pins allow, also across a counter clear in traffic
   * - ``c_reset_writes_in_flight``, ``u_reset_writes_in_flight``,
       ``c_reset_in_maintenance``, ``u_reset_in_maintenance``
     - Resets cutting write and read bursts, APB reads and maintenance
       operations, with an AR, an AW and an APB write offered in the first
       cycle after each reset: nothing taken before ``READY``, both requests
       served and read back
   * - ``c_maint_race_same_block``, ``u_maint_race_same_block``,
       ``c_same_id_miss_then_hit``, ``u_same_id_miss_then_hit``,
       ``c_meet_on_missing_block``, ``u_meet_on_missing_block``,
       ``c_meet_on_compressed_blocks``, ``u_meet_on_compressed_blocks``
     - Clean-invalidates of one block among reads and strobed writes on 24
       IDs, a miss followed by a hit on one ID, many requests meeting on a
       missing block, and reads and writes meeting on recompressed blocks,
       each against the scoreboard and the outcomes of Meeting outcomes
   * - test_error_log
     - Fill to 8 entries, overflow, pop order

Random
------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Checks
   * - test_random_mix
     - Reads and writes over small and large footprints, all back-pressure
       on, several fixed seeds
   * - test_random_single_outstanding
     - Model match of outcomes and pools at one request outstanding
   * - test_random_hot_set
     - Requests crowded on few sets and blocks, chains at their limit
   * - test_random_errors
     - Random single and double errors in every protected RAM, no damaged
       data ever returned with OKAY
   * - test_random_maintenance
     - Maintenance by address and whole slice mixed into traffic

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Checks
   * - ``c_chain_limit_no_free_tag``, ``u_chain_limit_no_free_tag``
     - A set at eight nodes whose every entry is busy or pending, the install
       replaying until one becomes free
   * - ``c_growth_empty_pool``, ``u_growth_empty_pool``
     - A write grows a one-segment block to four while no segment is free
   * - ``c_hit_during_recomp``, ``u_hit_during_recomp``
     - Hits at every point of a recompression in flight
   * - ``c_flush_full_queues``, ``u_flush_full_queues``
     - Whole-slice clean-invalidate with full MSHRs, a full recompression
       queue and writes in the request table. Reads queued after START are
       not accepted until the operation ends, and memory then holds every
       write accepted before START. Acceptance may reopen as soon as
       ``MAINT_BUSY`` falls, a few cycles before the STATUS read that shows it
       returns, so an accept counts against the slice only up to the last
       STATUS read that returned ``MAINT_BUSY`` set
   * - test_pointer_double_error
     - A double error in each pointer position is reported, the block dropped
       and the pointer never followed

Design review cases
-------------------

Every row of the Design review gets a top-level test, a case of ``test-top``
at 128 sets. The table names them by row. Rows 23 to 28 are the ordering tests
below. Rows 10, 11 and 19 place a double-bit error in a tag entry, a link
pointer or a data word through the error injector.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Row
     - Cases
     - Checks
   * - 1
     - ``c_storeback_duplicate``, ``u_storeback_duplicate``
     - Two reads, a write and a read back to back on a compressed block: one
       store-back, no leaked segment, the write kept
   * - 2
     - ``c_mshr_target_order``, ``u_mshr_target_order``
     - Read, write, read on one sector in a miss MSHR, and write, read, write
       on a compressed block in a growth MSHR, against the scoreboard. The
       growth write is accepted alone first, because an AR and an AW of one
       cycle count as read first and the read would open a store-back
   * - 3
     - ``c_pending_victim_set_local``, ``u_pending_victim_set_local``
     - Misses into a full set while reclaim picks global victims, then every
       pool empty after a whole-slice clean-invalidate
   * - 4
     - ``c_evict_then_read``, ``u_evict_then_read``
     - Every dirty block of a full set read right behind the miss that evicts
       one of them, with write responses 150 to 200 cycles away
   * - 5, 6
     - ``c_writeback_bandwidth``, ``u_write_stream_bandwidth``
     - Write misses that each evict a dirty block, DRAM at 100 ns: at least
       32 write-back bytes per cycle. The case also prints how many port D
       commands of the measured stream waited for a bank granted to port B
   * - 7
     - ``c_chained_miss_bandwidth``, ``u_chained_miss_bandwidth``
     - Misses into 32 sets with full chains and no partial-tag match: at least
       32 fill bytes per cycle
   * - 8
     - ``c_tick_backlog``, ``u_tick_backlog``
     - A read miss stream over four arrays: at least 32 fill bytes per cycle,
       and background work settled after it
   * - 9
     - ``c_victim_search_busy_pool``, ``u_victim_search_busy_pool``
     - 32 growths of compressed blocks at once on a full array, with misses
       behind them
   * - 10
     - ``c_tag_entry_double_error``, ``u_tag_entry_double_error``
     - Three dirty blocks in one set, the valid bit and a size bit of one
       primary entry flipped, then every block read: the damaged block reads
       its memory copy with OKAY, kind 2 is logged with the set in place and
       the tag ID, ``LEAKED_SEGMENTS`` is 4, the pools hold as many blocks as
       before, and ``IRQ_STATUS.UNCORRECTABLE`` is set
   * - 11
     - ``c_link_double_error_orphan``, ``u_link_double_error_orphan``
     - A set with 16 dirty primary blocks, written first, and one node of two
       (A and B), two bits of the node's set field flipped. A read of A logs
       kind 4 and returns A's memory copy. A is written again and evicted by 80 misses
       into the set, then misses over twice the array make reclaim pick the
       cut-off tags: ``DROPPED_ORPHAN_TAGS`` is 2, and A reads its newer data
       and B its memory copy
   * - 12
     - ``c_flush_full_queues``, ``u_flush_full_queues``
     - See Corner cases
   * - 13
     - ``u_reset_mid_traffic``, ``u_reset_write_read_back``
     - Reset under traffic, then region A reads zero, new blocks written over
       the old heap read back, and the decoder agrees after a clean
   * - 14
     - ``u_heap_growth``, ``u_heap_exhausted``
     - One block written back at sizes 1, 2, 3, 4, 1, 0 and 2 with the run
       policy checked at each step, and a heap of one 4 KiB page (128
       segments, the smallest limit the register holds) that runs out, is
       logged, raises the interrupt and recovers when the limit is raised
   * - 15
     - ``c_dram_traffic``, ``u_dram_traffic``
     - See Targets
   * - 16
     - ``c_idle_power``
     - See Targets
   * - 17
     - ``u_run_4k_boundary``
     - 64 blocks of size 3 bump-allocated: a run at segment 128 and none in
       the 2-segment remainder
   * - 18
     - ``c_flush_background_pause``, ``u_flush_background_pause``,
       ``c_reservation_wait_idle``, ``u_reservation_wait_idle``
     - A whole-slice clean-invalidate with ticks and recompressions queued and
       no request after it, and single misses on a full array after the
       slice has gone quiet
   * - 19
     - ``c_data_error_recomp``, ``c_data_error_masked_write``,
       ``c_data_error_write_back``, ``c_masked_write_double_error`` and the
       same in variant U
     - A word of a referenced compressible block damaged before a tick offers
       it: the recompression aborts, kind 1 is logged by source 5, nothing is
       committed and the block is read raw with SLVERR on the damaged beat
       only. A damaged word read (SLVERR on its beat, kind 1 by source 1),
       written with some strobes (SLVERR, still damaged) and with all its
       strobes (repaired). A damaged word in a dirty block that is then
       cleaned and invalidated by address: one kind 8 entry and no kind 1, no
       downstream write at its address, and the block then reads its memory
       copy. A masked write over a damaged word with four of its strobes low:
       one SLVERR response, one kind 1 entry by source 2 at the block
       address, ``UNCORRECTABLE_ERRORS`` one higher and
       ``IRQ_STATUS.UNCORRECTABLE`` set after being cleared, then the other
       sector, and the written words once the damaged one is rewritten whole,
       read back right
   * - 20
     - ``c_writeback_same_block_order``, ``u_writeback_same_block_order``
     - Write and clean of one block three times in a row, DRAM answering in
       20 to 400 cycles, then memory compared after a clean
   * - 21
     - ``u_heap_high_run_base``
     - SMT, heap and stacks near the top of the 48-bit space, only the address
       width (run bases above 26 bits need more than 2 GiB of heap)
   * - 22
     - ``c_set_local_victim_rotation``
     - 32 misses into a full set of dirty blocks write back each of the 32
       once. The count waits for ``WRITE_BACKS`` to rise by 32, because
       ``BACKGROUND_PAUSED`` does not wait for write-backs on their way

In variant U a block that was never written has size 0, so its fill reads
only its SMT entry and moves no block data. Cases whose stimulus needs fills
that hold DRAM reads open or move bytes therefore write their blocks first in
variant U: ``u_mshr_taken_twice``, ``u_flush_full_queues``,
``u_chained_miss_bandwidth``, ``u_tick_backlog`` and both
``u_miss_bandwidth`` cases. Both sectors of every block that the case later
fills get random data, which stays raw, and a whole-slice clean-invalidate
then leaves the slice empty. Each fill then reads four beats, as in variant
C, and the later reads are checked against the written data. The fill
figures of rows 7 and 8 count block data only, so the SMT line reads and
stack beats of variant U are left out. The variant C runs are unchanged.

Ordering
--------

Each test below reproduces one counterexample of the Ordering models at the
top level. Its stimulus and expected outcome are described in the file of the
same name, without the variant prefix, in ``dv/tests/cases/ordering/``.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Cases
     - Checks
   * - ``c_mshr_merge_after_port_b_write``, ``u_mshr_merge_after_port_b_write``
     - A write whose lookup arrives after the MSHR's port B write has started
       is retried and hits the installed block, so a later read returns it
   * - ``c_store_write_back_order``, ``u_store_write_back_order``
     - Two write-backs of one block in one run, with DRAM completing them in
       reverse order, leave the newer data in memory
   * - ``c_walker_replay_issue_stall``, ``u_walker_replay_issue_stall``
     - A lookup in the walker while an eviction of its set waits at the issue
       stage, and the pipeline drains
   * - ``c_mshr_taken_twice``, ``u_mshr_taken_twice``
     - Two misses in consecutive cycles with one MSHR free, and only the
       first takes it
   * - ``c_writeback_response_before_write_stage``, ``u_writeback_response_before_write_stage``
     - A miss whose block leaves the write-back table between its compare and
       write stages, swept over a few cycles, and no request waits for a
       wake-up that has passed
   * - ``c_victim_picked_before_install_write``, ``u_victim_picked_before_install_write``
     - A global victim picked between an install's compare and write stages
       is not evicted by the install, and the pool lists stay intact

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Checks
   * - ``c_reset_mid_traffic``, ``u_reset_mid_traffic``
     - Resets at random cycles under mixed traffic, between the W beats of a
       write, and during initialization. After each reset an AR, an AW and an
       APB read are presented in the first cycle after reset ends and held
       until accepted. The APB read must be set up in that cycle and read
       ``ID``, nothing is accepted before ``ENABLE``, and once enabled the
       written sector is read back. Traffic after the last reset is checked
       against the scoreboard, which takes the DRAM copy (variant C) or zero
       (variant U) for every block at the reset
   * - ``u_reset_write_read_back``
     - Reset under traffic after a region was written back, then new blocks
       written over the old heap, read back and decoded through the SMT
   * - ``c_minimum_reset_power_ups``, ``u_minimum_reset_power_ups``
     - 16 power-ups, each from flop and RAM values drawn from a seed of its
       own, with ``rst_n`` held low for the minimum of 4 cycles. Every
       register reads its reset value from the first cycle after reset. The
       slice then stays idle past the ``INIT_DONE`` bound and for 1,000
       cycles after ``READY``, and at both points the counters, the error log
       and ``IRQ_STATUS`` still read 0, ``STATUS`` shows only the expected
       bits and ``irq`` stays low

The slice has one clock domain and one reset, so these tests cover every
reset.

Every top-level case starts from flops and RAM models filled with values drawn
from its seed. Unless a case measures a target, every AXI channel of both
ports has random back-pressure (upstream ``rready`` and ``bready`` low one
cycle in five and gaps before AR, AW and W, downstream ``arready``,
``awready`` and ``wready`` low one cycle in five and gaps before R and B).
DRAM latencies of 60 to 200 cycles with reordering run in ``c_per_id_order``,
``c_random_large_footprint``, ``c_maint_by_address`` and ``c_dram_traffic``
and their variant U twins.

Errors and variant U
--------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Checks
   * - test_single_errors
     - A single error in every protected RAM corrected and counted
   * - test_header_and_list_errors
     - Double errors in a row header, a free list and a pool link
   * - test_downstream_errors
     - Failed fills, write-backs, SMT lines and stack beats
   * - test_u_run_policy
     - Exact first run, capacity 4 on growth, run kept on shrink and at size 0
   * - test_u_stack_spill_refill
     - Spills and refills of every stack, splits of larger runs
   * - test_u_metadata_cache
     - Hits, misses, dirty line write-backs, a damaged line
   * - test_u_address_limit
     - Requests at and above SMT_SIZE answered as unsupported
   * - test_u_smt_decode
     - Memory decoded through the SMT after random traffic and a clean

Rules without an earlier case
-----------------------------

The cases below were written for rules of the Slice and Interface
specifications that no earlier case checked. They run in both variants
unless their name starts with ``u_``, and every one is a case of
``test-top`` at 128 sets.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Cases
     - Checks
   * - ``c_downstream_errors``, ``u_downstream_errors``
     - A read, a write and a read of one block share an MSHR whose fill gets
       SLVERR: all three get SLVERR, the write is not performed, nothing is
       installed and the next read misses. Exactly one entry of kind 5 with
       the downstream address, SLVERR and traffic class 0 is logged. Then a
       clean by address whose write-back gets SLVERR completes, logs kind 6
       at the address of the block write, leaves the block resident and
       clean (a second clean writes nothing), and both failures raise
       ``IRQ_STATUS.DOWNSTREAM_ERROR`` and ``irq``. A clear with its byte
       strobe low leaves the bit set
   * - ``c_errlog_overflow``, ``u_errlog_overflow``
     - Ten failed fills, one at a time (variant U fails the SMT line read of
       a block never written): the log counts to 8, then sets
       ``OVERFLOW`` and ``IRQ_STATUS.ERRLOG_OVERFLOW`` and keeps the oldest
       eight, which pop in order. ``irq`` stays low while the causes are
       masked and follows ``IRQ_ENABLE``. A pop with its strobe low does
       nothing, the pop that empties the log clears ``OVERFLOW``, and a pop
       of the empty log has no effect
   * - ``c_enable_toggle``, ``u_enable_toggle``
     - ``ENABLE`` cleared while requests are offered: no AR or AW is accepted
       after the cycle in which the APB write completes, accepted requests
       finish, ``READY`` is clear, a clean by address completes and
       background work pauses. Set again, ``READY`` returns within 64 cycles
       with no SMT line written, and blocks resident before still hit
   * - ``c_comp_enable_off``, ``u_comp_enable_off``
     - With ``COMP_ENABLE`` clear and the work in flight settled, a miss
       stream that moves referenced compressible blocks between pools changes
       none of the five recompression counters. Set again, recompressions
       start
   * - ``c_pause_resume_ticks``, ``u_pause_resume_ticks``
     - A burst of 1,024 read misses: from the 64th idle cycle after the last
       response no macro is enabled, no clock gate opens and the model state
       does not change. ``BACKGROUND_PAUSED`` is set, the pool occupancies
       and recompression counters hold for 2,000 cycles, the bit is clear
       right after the next AR handshake and set again after it
   * - ``c_idle_installs``, ``u_idle_installs``
     - The idle-power workload with its 64 pointer blocks written upstream,
       then 64 read hits and 64 read misses on IDs 0 to 63 at a DRAM latency
       of 100 cycles. ``BACKGROUND_PAUSED`` is set by the 64th idle cycle
       after the last R beat and stays set to the 128th, and in that window
       no macro is enabled, no clock gate opens and the model state does not
       change
   * - ``c_idle_installs_near``, ``u_idle_installs_near``,
       ``c_idle_installs_far``, ``u_idle_installs_far``
     - The case of ``c_idle_installs`` at a DRAM latency of 20 and of 300
       cycles
   * - ``c_idle_after_*``, ``u_idle_after_*`` (25 workloads)
     - The checks of ``idle_installs`` after other workloads, without
       back-pressure: read misses back to back (64 and 128, at DRAM
       latencies of 20 and 300 cycles, after 64 referenced pointer blocks,
       and 128 into an empty slice, in address order on seed 1 and in an
       order drawn from the seed otherwise), 128 full-sector write misses, 128
       partial-strobe writes, read misses that evict dirty blocks from every
       way (over every set and over 8 sets, each at DRAM latencies of 20 to
       40, 60 to 200 and 150 to 250 cycles), 4,000
       random requests over 1 MiB, the last four responses held back for 300
       cycles by ``rready`` or ``bready``, one read miss and one write after
       5,000 quiet cycles, read and write hits after recompression,
       a recompression queue that overflows, and ``COMP_ENABLE`` cleared and
       set in the first idle cycles. After a maintenance operation (a
       whole-slice clean, a clean-invalidate by address after writes, and one
       started at the last R beat of a miss stream) the idle cycles are
       counted from the fall of ``MAINT_BUSY``. A state change within 4
       cycles of a valid on the downstream port is allowed, because the
       downstream port may still take write-backs. For the same reason the
       response gate of variant U's downstream port (in the memory-side
       store) may open within 4 cycles of such a valid. Every other open
       clock gate fails the case and is named in its log
   * - ``c_idle_after_dirty_sets_full``
     - Blocks 0 to 18,431 written dirty, both sectors, with pointer or
       random data drawn per block, so that the array holds an eighth more
       than it can keep raw. Then one sector is read from each of 768 new
       blocks, 32 new tags in each of the 24 sets 3 + 32k taken in turn, at
       most 8 outstanding, at DRAM latencies of 60 to 200 cycles with
       answers in any order. The checks of ``idle_after`` hold, and the
       STATUS read that completes in the 64th idle cycle after the last R
       beat shows ``BACKGROUND_PAUSED``. By the 64th idle cycle every
       downstream read and every SMT line or stack write has ended, so that
       only block writes are left. Every read must
       miss, the write-backs must number at least three quarters of the
       misses, and write-backs must be outstanding at the last R beat. The case runs in
       ``test-top-full`` and fails at any other set count
   * - ``c_idle_after_dirty_sets_rated``, ``u_idle_after_dirty_sets_rated``,
       ``c_idle_after_dirty_sets_fast``
     - The case of ``c_idle_after_dirty_sets_full`` at 128 sets (blocks 0 to
       2,303 and the sets 3 + 4k), at DRAM latencies of 60 to 200 cycles,
       and in variant C also at 20 to 40 cycles
   * - ``u_idle_after_dirty_consecutive``
     - The checks of ``c_idle_after_dirty_sets_full`` after the same fill
       with random data only and 768 reads of consecutive new blocks over
       every set, at DRAM latencies of 150 to 250 cycles
   * - ``u_idle_after_dirty_consecutive_line_write``
     - The case of ``u_idle_after_dirty_consecutive`` on seed 74, which
       leaves an SMT line write open at the last R beat, so the held answer
       must wait for the line write's response
   * - ``c_idle_dirty_costs``, ``u_idle_dirty_costs``
     - Figures of what the idle rule costs, at DRAM latencies of 60 to 200
       cycles: the cycles from AR to last R beat of eight lone read misses
       with dirty victims, each after 500 quiet cycles, and the read rate of
       the ``idle_after_dirty_sets`` stream from its first AR to its last R
       beat. The blocks read are stored first, and the case passes when the
       run completes and every read returns the data written
   * - ``c_idle_background_*``, ``u_idle_background_*`` (5 workloads, each at
       DRAM latencies of 60 to 200, 20 to 40 and 150 to 250 cycles)
     - The checks of ``c_idle_after_dirty_sets_full``, without the counts of
       its stream, after workloads that leave background work behind the
       last answer. 128 blocks that compress to one segment are written, read
       once and offered for recompression by rounds of 8 read misses, each
       round followed by 32 hits on a block of random data, until three
       quarters of them are committed or 32 rounds have run. Then every
       block is read (``store_backs``) or written with every other byte
       strobe (``growth``) once, in address order on seed 1 and in an order
       drawn from the seed otherwise, and the last 16 requests must raise
       ``COMPRESSED_READ_HITS`` and ``STORE_BACKS``, or ``GROWTH_INSTALLS``.
       In ``recomp`` the blocks are only written and read once, 64 read
       misses of stored blocks tick the pools, and 4 raw read hits
       (``recomp``) or one (``recomp_last_hit``) follow the last miss answer. ``RECOMP_STARTED`` must rise from the eighth-last
       miss answer on, and it must exceed ``RECOMP_COMMITTED`` plus
       ``RECOMP_ABORTED`` when read right after the last answer. In ``mix``
       the packing is followed by 32 dirty blocks of random data in each of
       8 sets, then by 64 read misses of stored blocks into those sets,
       taken in turn with read hits and writes on the packed blocks, and 16
       more hits and writes once all but four of these are answered. Three
       misses in four must evict a dirty block, and the last 16 requests must
       raise ``STORE_BACKS`` and ``GROWTH_INSTALLS``
   * - ``c_idle_writes_*``, ``u_idle_writes_*`` (10 workloads in C, 12 in U)
     - The checks of ``c_idle_after_dirty_sets_full`` after write-side work,
       at DRAM latencies of 60 to 200 cycles (``_rated``) and 150 to 250
       cycles (``_slow``), with blocks 0 to 2,303 first written dirty with
       random data. In ``full`` and ``partial`` one sector of each of 256
       stored raw blocks, two new tags in every set, is written with every
       strobe or with random strobes. In ``mix`` 1,024 random reads and
       writes over the dirty blocks and 512 stored raw blocks are followed,
       once every read is answered, by 16 write misses, and a B must be the
       last response. Every final write must miss, evictions must number at
       least three quarters of the final writes and dirty ones at least
       three quarters of the evictions, and a downstream block write must
       start after the last upstream request. ``clean`` and
       ``clean_invalidate`` run the whole-slice operation with
       ``IRQ_ENABLE.MAINT_DONE`` set, and the idle cycles count from the fall
       of ``MAINT_BUSY``, one cycle before ``irq`` rises. The operation must
       write back at least 1,536 blocks, its last downstream write must end
       within 64 cycles before the fall, and in variant U it must write SMT
       lines. ``u_idle_writes_compressed_*`` stores 2,560 pointer blocks
       through the SMT, at least three quarters of them compressed, rewrites
       blocks 0 to 2,303 with random data and then writes one sector of each
       of the other 256, so that the victims grow out of their compressed
       runs. Besides the checks of ``full``, SMT lines must move after the last
       upstream request, every fill and write-back must look up its SMT
       entry, and at least 128 runs must grow
   * - ``c_lone_miss_unheld``
     - One read miss into an empty set after 500 quiet cycles, at a DRAM
       latency of 60 cycles, with the blocks read stored first. The cycles
       from the last beat of its fill on the downstream port to its first R
       beat must be within one cycle of the same figure for a miss that
       leaves another read open. That figure is taken first in the case, on
       a miss issued behind a read whose DRAM reads take 400 cycles, and
       the read must still be open when the measured answer leaves. Then the
       checks of ``idle_after`` hold from the last R beat, and every
       downstream read has ended by the 64th idle cycle. Over the measured
       reads ``READ_MISSES`` must rise by their number and ``EVICTIONS``
       must not change. Variant U has no such case, because it holds the
       last answer until every install is answered (Slice specification,
       Background work)
   * - ``c_short_burst_unheld``
     - Eight read misses into empty sets, back to back on IDs 8 to 15, at a
       DRAM latency of 58 cycles. The last answer's cycles from fill to
       first R beat may exceed the largest figure of the other seven by one
       cycle at most, and the figure with a read left open is printed
       beside them. The idle checks of ``c_lone_miss_unheld`` follow. On
       seeds 1 to 8 both cases pass: the lone answer leaves 0 cycles after
       the figure with a read left open, every answer of the burst 7 cycles
       after its fill, and the pause is set from idle cycle 17
   * - ``c_idle_after_chained_misses``, ``u_idle_after_chained_misses``
     - The workload of ``c_chained_miss_bandwidth`` with its rig options and,
       in variant U, its stored blocks: 1,024 reads that fill 32 sets with
       full chains, then 2,048 read misses into those sets whose tags share
       no partial tag with the resident ones. The idle checks of
       ``c_lone_miss_unheld`` then hold from the last R beat of the miss
       stream, and every read of both streams must raise ``READ_MISSES``.
       The case is registered on the seed of the rate case (707), so a run
       on its own seed repeats the rate case's stream and prints the same
       fill figure
   * - ``c_idle_after_tick_backlog``, ``u_idle_after_tick_backlog``
     - The full stream of ``c_tick_backlog`` (8,192 read misses of
       consecutive blocks over four arrays, counters cleared first) with its
       rig options and stored blocks, followed by the idle checks of
       ``c_lone_miss_unheld`` from its last R beat. ``READ_MISSES`` must
       equal the number of reads and ``TICK_BACKLOG`` must be above zero.
       It is registered on seed 708, as the rate case. Both pairs pass on
       seeds 1 to 8 and on their own seeds, and no downstream transfer
       starts after the last R beat. In variant C the pause is set from idle
       cycles 23 to 36 after the chained stream (33 on seed 707) and 14 to
       17 after the tick stream, in variant U from idle cycle 5
   * - ``c_register_rules``, ``u_register_rules``
     - START refused before ``INIT_DONE``, address bits [1:0] ignored,
       ``COUNTER_CLEAR`` only with the strobe of its byte and never clearing
       the pool occupancies, the fields of ``MAINT_ADDR``, ``MAINT_CTRL``
       reading ``START`` as ``MAINT_BUSY``, and writes refused while busy
   * - ``c_random_maintenance``, ``u_random_maintenance``
     - 48 cleans and clean-invalidates, by address and now and then for the
       whole slice, started among random traffic on 64 KiB with back-pressure
       on every channel, then memory compared after a whole-slice clean
   * - ``c_pointer_double_error``, ``u_pointer_double_error``
     - A double error planted in segment pointer 1 of a dirty raw block: the
       read of sector 0 gets SLVERR, kind 3 is logged with pointer index 1,
       ``LEAKED_SEGMENTS`` is 1, the block is not written back and its next
       read misses and returns the memory copy
   * - ``c_single_errors``, ``u_single_errors``
     - One bit flipped in a data word of a dirty raw block, one in its
       segment pointer 2 and one in its tag entry: the reads return the data
       with OKAY, ``CORRECTED_ERRORS`` rises for each, nothing is counted as
       uncorrectable or leaked, nothing is logged, and memory holds the block
       after a whole-slice clean
   * - ``c_compressed_data_error``, ``u_compressed_data_error``
     - A dirty compressible block recompressed to one segment, with a double
       error planted in a word of that segment: the read gets SLVERR on both
       beats, kind 1 is logged with the block address and the segment
       pointer by source 1, 2, 5 or 6, nothing is written back or leaked, and
       the next read misses and returns the memory copy
   * - ``c_pool_state_double_error``, ``u_pool_state_double_error``
     - A double error planted in the pool state word of a resident dirty
       block: the reference of the next hit logs kind 10 by the replacement
       engine with the tag ID, the block is still served, and after a
       whole-slice clean-invalidate every pool is empty and memory holds the
       block
   * - ``c_zero_strobe_writes``, ``u_zero_strobe_writes``
     - A write with every strobe low hits a clean block and makes it dirty, so
       a clean by address writes it back where a clean before it wrote
       nothing, and on a miss it allocates the block, whose sectors then hit
   * - ``c_merge_counts``, ``u_merge_counts``
     - For 16 blocks a read of each sector and a write, all accepted while the
       fill is on its way (DRAM at 250 cycles): every read counts as a read
       miss and every write as a write miss, and no hit is counted
   * - ``c_reset_clears_state``, ``u_reset_clears_state``
     - A reset after traffic, a failed fill, a clean and every interrupt
       enabled: ``irq`` is low, every register and counter, the pool
       occupancies and the error log read their reset values (``STATUS``
       only ``INIT_DONE`` and ``BACKGROUND_PAUSED``), and after the enable
       sequence the first reads miss
   * - ``u_heap_raise_fills_go_on``
     - A heap of one 4 KiB page filled by 32 raw blocks, then a clean by
       address that waits for a run: fills of stored and never-written
       blocks, hits and write misses all finish while ``HEAP_WAIT`` stays
       set. A ``HEAP_LIMIT_LO`` write is held until ``HEAP_LIMIT_HI``, a
       high half that lowers the limit is refused and drops it, and the
       raise lets the clean finish with one exhaustion event
   * - ``u_heap_raise_short``
     - A heap page full of runs, then a whole-slice clean of 33 more raw
       blocks: one exhaustion event while the queue waits, and a raise by one
       page that takes 32 of them and leaves the 33rd without a run is a
       second event with a new kind 7 entry, before the full raise finishes
       the clean
   * - ``u_smt_line_error_write_back``
     - A dirty block whose SMT line was pushed out of the metadata cache is
       cleaned by address and the line read gets SLVERR: the clean completes,
       one entry of kind 6 with the line's address, SLVERR and traffic class
       1 is logged, and the block stays resident and clean
   * - ``u_metadata_line_error``
     - A double error planted in the cached SMT entry of a clean metadata
       line: the next fill of the block reads the line again from DRAM and
       returns the block with OKAY, and kind 11 is logged by the store with
       the SMT line address
   * - ``u_smt_clear_error``
     - The first SMT clear write of the first enable gets SLVERR: ``READY``
       still rises, one entry of kind 6 with the line's address, SLVERR and
       traffic class 3 is logged, ``IRQ_STATUS.DOWNSTREAM_ERROR`` is set, and
       blocks outside the lost line read zero

Eleven of these cases fail on the design as it stands: ``u_downstream_errors``
and ``u_errlog_overflow``, both pointer, single-error and compressed-data
cases, ``u_smt_clear_error``, ``u_smt_line_error_write_back`` and
``u_metadata_line_error``. They are named in the known-issues list
with their reasons. Counter wrap is not checked, because a 32-bit counter
needs more than four billion events.

Ticks, MSHR lifetimes and store answers
---------------------------------------

These cases check the tick count, the completion of cleans and the answers of
the memory-side store at the ports and at the unit interfaces. A probe module
(``zf_top_event_probe``) is bound into the slice once for each handshake and
connected to the slice's replacement, tag-miss, completion, miss-target and
block-transfer interface instances by their names. It is not bound into the
interfaces themselves, because the simulator takes no module instance inside
an interface. It reports every handshake of the
replacement operations, MSHR opens and their answers, installs and their
answers, lookup completions, answers of parked requests, retry wake-ups,
block transfer requests, last read segments and write responses, and looks
at interface signals only. From these events the testbench follows every
MSHR from its open to the point at which the Slice specification frees it,
which is when its install is done and every request parked in it has its
answer.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Cases
     - Checks
   * - ``c_ticks_per_primary_miss``, ``u_ticks_per_primary_miss``
     - 1,024 distinct read misses into 32 sets with full chains on 64 IDs,
       DRAM at 150 cycles, so that more lookups wait than MSHRs exist. Opens
       must have been refused for want of an MSHR, no request merges, the
       primary misses (accepted miss opens) equal ``READ_MISSES`` and the
       blocks read, and the replacement engine accepts exactly one tick per
       primary miss
   * - ``c_clean_after_write_responses``, ``u_clean_after_write_responses``
     - 96 dirty raw blocks, then a clean by address and a whole-slice clean
       with DRAM answering after 400 cycles and ``MAINT_DONE`` the only
       enabled interrupt: when ``irq`` rises, every downstream write issued
       (block writes, and in variant U SMT lines and stack spills) has its B
       response. Memory is compared after the cleans
   * - ``u_heap_exhausted_capacity``
     - A heap of one page filled by 32 raw blocks. A clean by address of a
       block of one segment waits: kind 7 is logged by the store with the
       block address and capacity 1 in its detail. A raise by one page lets
       it go, 31 raw blocks fill the page but three segments, and a raw
       block then waits with capacity 4 in the detail, the second
       exhaustion event
   * - ``u_stack_transfer_errors``
     - 288 blocks of sizes 1 to 3, cleaned, then written raw and cleaned, so
       that their runs are freed and spill, with DRAM at 300 cycles. 192 new
       blocks of sizes 1 to 3 then take runs back with the first six stack
       refills failing, and grow raw with the first six spills failing. At
       least two refills and two spills must be in flight at once, and each
       phase logs exactly one entry per failed transfer, kind 5 or 6 by the
       store with traffic class 2, each at the address of its own transfer
   * - ``u_metadata_refetch_counts``
     - A double error planted in the cached SMT entry of a clean line, as in
       ``u_metadata_line_error``. The next fill reads the line again, and
       ``METADATA_CACHE_MISSES`` counts that lookup as one miss with no hit
       counted
   * - ``u_spill_error_refill``
     - 64 blocks of one segment are cleaned, written raw and cleaned again,
       so that their runs of capacity 1 are freed and spill. 64 new blocks
       of one segment take these runs back through refills. A third group
       frees 64 more runs with the first four spills failing, which leaves
       those stack beats holding runs that live blocks use, and a fourth
       group of 64 blocks of one segment then takes runs. Each failed spill
       must be logged once, as kind 6 by the store with traffic class 2 and
       the spill's own address. No two blocks may share a heap segment,
       every block must decode to its data through the SMT, and every block
       read back after a whole-slice invalidate must match the scoreboard.
       The case prints how many refills read a beat whose spill failed
   * - ``u_heap_bound_edge``
     - ``SMT_SIZE`` of 64 KiB (512 blocks) and a heap of the size that the
       Slice specification, section Heap bound, says never runs out,
       rounded up to the 4 KiB step of ``HEAP_LIMIT`` (3,685 segments, so
       29 pages). Every block is written back at size 3 and then raw, so
       that each takes a run of 3 and a run of 4 from the bump pointer.
       ``STATUS.HEAP_WAIT``, ``IRQ_STATUS.HEAP_EXHAUSTED``,
       ``HEAP_EXHAUSTION_EVENTS`` and kind 7 entries must all stay clear,
       and every block must decode to its data and read back
   * - ``u_stream_alias_lines``
     - ``SMT_SIZE`` of 33 MiB (67,584 SMT lines). The stream detector
       compares lines by their low 16 bits, so two streams of 32 lines
       each, 65,536 lines apart, look like one. The upper stream ends at the
       last SMT line. Their blocks are stored, 256 other lines are read so
       that the metadata cache holds none of the streams, and the two
       streams are then read in turn, one line of each at a time. No SMT
       line past the SMT end may be read, every filled line must be read,
       and at most 24 lines that no fill needs may be read (the 6-line
       window of each stream, twice over). The scoreboard checks every fill
   * - ``c_fills_against_model`` (run by ``test-top-long``)
     - The DRAM traffic workload at 128 sets in variant C with
       ``COMP_ENABLE`` clear, one request at a time, with the transaction
       model stepped behind every response. The block reads of each request
       at the pins are compared with the model's fills for the same request,
       and the first requests where they part are printed with the block's
       last fill on each side and its last eviction in the model
   * - ``c_fills_full_set``, ``u_fills_full_set``
     - 2,099 reads one at a time, each followed by the background pause,
       with the model (reclaiming on its own) stepped behind each. The array
       is filled to the reclaim watermark with one set of 32 blocks, a miss
       goes into that set and 33 misses into other sets follow. After every
       request the design's ``EVICTIONS`` must be 0 to 7 ahead of the
       model's, because a round may take up to 8 victims. Once the design is
       ahead, the block at the head of the model's pool 0 is read again and
       the fills of both sides for it are printed. In variant U the blocks
       were never written, so they have size 0 and move no data, and only
       the evictions are compared
   * - ``c_fills_pool_lockstep`` (run by ``test-top-long``)
     - The requests, seed and timing of ``c_fills_against_model``, with
       every pool movement matched against the model as in
       ``c_pool_lockstep``. Requests that merge into an MSHR are printed,
       because a merge sends no reference, and the fills of the design, of
       the lockstep model and of a model that reclaims on its own are
       printed every 2,048 requests

The cases ``c_chained_miss_bandwidth``, ``u_chained_miss_bandwidth``,
``c_tick_backlog`` and ``u_tick_backlog`` print the MSHR lifetimes of their
miss stream from the same events: the cycles from open to block read
request, from there to the last fill segment, to the first install, to the
install's answer and to the last parked answer, the whole lifetime, how
many lifetimes exceed the 128 cycles that 32 bytes per cycle allows with 32
MSHRs, and the cycles an MSHR index stays free before its next open. They
also count opens refused for want of an MSHR while fewer than 32 MSHRs were
held by this reckoning. A refusal counted there can come from a lookup that
was already past the check when the MSHR freed, so the count is an upper
bound on opens refused while an MSHR was free.

.. list-table:: Last runs (``zf_top_tests +test=<case>``, 128 sets, builds without coverage)
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Result
   * - ``c_ticks_per_primary_miss``
     - Fail. 3,429 ticks for 1,024 primary misses. 2,405 miss opens were
       refused for want of an MSHR, and every refused pass ticked again
       (1,024 + 2,405 = 3,429)
   * - ``u_ticks_per_primary_miss``
     - Fail. 5,564 ticks for 1,024 primary misses, with 4,540 refused opens
   * - ``c_clean_after_write_responses``
     - Pass. ``MAINT_DONE`` rose 10 cycles after the last write response of
       the clean by address and 13 cycles after that of the whole-slice clean
   * - ``u_clean_after_write_responses``
     - Fail. The clean by address raised ``MAINT_DONE`` 71 cycles after its
       start, and its block write had its response 393 cycles later. The
       whole-slice clean completed 74 cycles after the last of its 119
       writes had its response
   * - ``u_heap_exhausted_capacity``
     - Fail. Both kind 7 entries carry the block address and detail 0, where
       1 and 4 are expected
   * - ``u_stack_transfer_errors``
     - Fail. The store never had more than one stack transfer in flight, so
       the case could not create the condition it is written for. The four
       failed refills and four failed spills were each logged with the kind,
       traffic class and address of their own transfer
   * - ``u_metadata_refetch_counts``
     - Fail. The lookup that read the dropped line again counted as one
       metadata-cache hit and no miss
   * - ``u_spill_error_refill``
     - Pass. Every failed spill of the third group was logged once, as kind
       6 by the store with traffic class 2 and its own address, and cut its
       stack back to its beat. The fourth group made 9 refills, 3 of them
       at a beat whose spill had failed and that was spilled again after the
       cut, and all 2,048 blocks decoded through the SMT. Before the store
       cut its stacks back, the fourth group's refills read the failed
       beats with the runs of an earlier spill, and 30 of the 2,048 blocks
       then decoded to other data than the scoreboard holds
   * - ``u_heap_bound_edge``
     - Pass. A bound of 3,685 segments gave a heap of 118,784 bytes.
       ``HEAP_WAIT``, ``HEAP_EXHAUSTED``, the event count and the log stayed
       clear, and the 512 blocks decoded and read back
   * - ``u_stream_alias_lines``
     - Pass. No SMT line past the SMT end was read (line counts in Known
       issues, Weaknesses)

A check that passed was also seen to fail: the check of
``c_clean_after_write_responses`` is the one that reports the clean by
address in variant U.

The MSHR lifetimes printed by the bandwidth cases were, in cycles (mean and
largest, and the share of lifetimes past 128):

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 12 12 14 12

   * - Case
     - Open to block read
     - Block read to last fill segment
     - Fill to first install
     - Install to its answer
     - Open to free (past 128)
     - Refused opens (fewer than 32 held)
   * - ``c_chained_miss_bandwidth``
     - 1.0, 1
     - 92.8, 342
     - 16.5, 192
     - 13.6, 88
     - 123.8, 364 (703 of 2,034)
     - 1,884 (1,721)
   * - ``u_chained_miss_bandwidth``
     - 49.3, 787
     - 123.5, 346
     - 13.5, 31
     - 9.4, 63
     - 195.7, 986 (1,715 of 2,039)
     - 5,907 (2,924)
   * - ``c_tick_backlog``
     - 1.8, 198
     - 105.0, 486
     - 13.2, 19
     - 4.0, 4
     - 124.0, 504 (2,612 of 8,189)
     - 8,309 (8,145)
   * - ``u_tick_backlog``
     - 8.6, 196
     - 111.9, 362
     - 13.2, 18
     - 4.0, 4
     - 137.7, 462 (4,012 of 8,189)
     - 11,275 (9,905)

In every case the parked targets were answered before the install's answer,
so no MSHR was held past its install by a target. The DRAM model answers
after 58 cycles, and the rest of the time from block read to last fill
segment is spent waiting for the read data channel, which carries one
32-byte beat per cycle. In variant U the block read itself waits for the
store's metadata lookup, up to 787 cycles with full chains. An MSHR index
was opened again 5 to 8 cycles on average after it met its free condition,
while most refused opens were refused with fewer than 32 MSHRs held by this
reckoning. A later run of ``c_chained_miss_bandwidth`` also matched every
MSHR wake-up of the miss engine to a free condition, 2.1 cycles later on
average and at most 4, and all 1,884 refused opens came after the engine
had raised more MSHR wake-ups than it had accepted MSHR opens since the
stream began with every MSHR free. A refusal is counted at its answer,
which can come some cycles after the engine decided it, but the index was
opened again only 8.4 cycles after its free condition on average. Either the
engine refuses opens while an MSHR is free, or it raises the wake-up before
the MSHR can be opened again.

The DRAM traffic case of variant C makes more fills than the transaction
model fed in push order (Target workloads, Measured figures). Two cases
compare the fills of that workload (write pass and 16,384 requests of the
stream, 128 sets, ``COMP_ENABLE`` clear) with the model:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - ``c_fills_against_model``
     - Fail (known failure). One request at a time: 27,145 fills in the
       design against 27,148 in the model. The write pass fetches exactly
       the same blocks. At request 36,849 (a write of 0x1520c0) only the
       model fetches, because it had evicted the block and the design had
       not, and 9 of the 49,152 requests differ in all, 3 of them with a
       fill only in the design. The case fails on these 9 requests. It took
       420 s under ``test-top-long``
   * - ``c_fills_in_flight``
     - Fail (known failure). The same requests with up to 64 in flight on
       random IDs, as in ``c_dram_traffic``. The model serves them in the
       order of their address handshakes at the slice. The two fill counts
       differ by about 0.5 % (counts in Known issues, Failing tests), and
       the case fails on that difference. The design makes 8.6 % more fills
       than the model in push order (10,764). The replacement engine takes
       one tick per primary miss

The excess in push order comes from the order of the requests, not from the
replacement. The upstream master keeps its AR and AW queues apart and sets no
limit of its own on requests in flight, and in the logged run the slice
accepted writes up to about 3,500 requests ahead of the reads pushed before
them (sampled at every 500th request). Many blocks are reached by a pair of
requests to their two sectors, often a read and a write. In push order the
model serves the pair back to back, and the second request hits. In the
design the two requests of such a pair can be accepted thousands of cycles
apart, the block is evicted in between, and the later request fetches it
again. Logged per block, every design fill followed a request to its block by
at most 1,250 cycles, and the read and the write handshakes each took the
requests in push order. Fed the same requests in handshake order, the model
fetches as many blocks as the design within 0.5 %.

Three other differences were tried in the model: 1.4 to 2.2 ticks per
primary miss, a low watermark of 256 to 512 segments, and (in a scratch build
of the model) no reference from up to three requests within 16 to 96
requests of their block's miss, reads and writes alike. None of them moved
its fills by more than 0.6 %.

The differences of ``c_fills_against_model`` come from the number of
victims in one reclaim round. After every request the model reclaims one
victim at a time until it holds 128 free segments again. The design asks for
victims while its free segments are below 128, with up to 8 pending, and
with clean victims it takes six in one round and then none for the next
five misses (``c_fills_full_set`` below). The victims of one round are the
pool heads of that moment, while the model takes the same heads over the
following misses, after their ticks and references. When a hit lands on
such a head in between, the model promotes it and takes another block, so
each side then holds a block that the other has evicted. The Slice
specification, section Segment allocation, bounds the victims pending at
once but not the victims of one round, so both behaviours are correct, and
a fill comparison against a model that reclaims on its own can part from the
design without a fault on either side. A comparison that holds must take the
searches from the design, as the pool lockstep does.

The model also differs from the Slice specification, sections Miss and
Segment allocation, in one more place. It reserves an install's four
segments at the install, after the set-local victim of a full set has freed
its own, where the MSHR reserves them at the miss and reclaim runs from
there, so a miss into a full set takes one global victim fewer in the model.
A version of the model that reserves at the miss was tried and left out.
With it, ``c_pool_lockstep_checker`` fails on its own seed, because its
replay places an install ahead of a victim picked in the same cycle and the
victim now frees the slot that the install takes.

.. list-table:: Last runs (``zf_top_tests +test=<case>``, 128 sets, builds without coverage)
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - ``c_fills_full_set``
     - Pass. 2,099 reads one at a time. The design's ``EVICTIONS`` ran
       ahead of the model's in 14 rounds by at most 6, and never behind.
       The model's next victim, read again while the design was 5 ahead,
       was fetched by the design only (2,099 fills against 2,098). It took
       102 s
   * - ``u_fills_full_set``
     - Pass, with the same ``EVICTIONS`` figures (85 against 82, 14 rounds,
       at most 6 ahead). It took 55 s
   * - ``c_fills_pool_lockstep``
     - Failed in that run. Every movement of the write pass (32,768
       writes, 61,287 movements) matched. The first read of the stream,
       request 32,768 at 0x156280, misses in set 69 and was installed in a
       new node from row 31 of link bank 1 (tag 2298) where the model took
       row 30 (tag 2290). The write pass had taken rows 0 to 30 of that bank
       from the never-used counter and released all 31 of them, row 30
       last, and no other node of the bank moved before the read. A free
       list hands out released nodes before any never-used one (see Free
       lists in the Slice specification), so the model is right, and
       ``c_node_reuse`` showed the same fault in under a second. With the
       spare node mended, the case passes request 32,768 and fails at
       request 44,584 (a read of 0x5eb00), where the design installs the
       miss into a chained slot (tag 2245) and the model into an invalid
       primary way (tag 1377). That mismatch was not traced. On the tree
       with the replacement engine's sweep of lost members and the error
       report changes, the case passes all 49,152 requests with 93,001
       movements matched (27,149 fills against 27,148 in the model, 480 s),
       on a build whose variant C logic is that of the final tree. Which
       change mended the mismatch was not traced.

Runs on other seeds
-------------------

The passing cases were also run with seeds other than their registered ones
(``+seed=N``), as a new user would: 181 runs of 29 variant C cases and 66
runs of 21 variant U cases, with seeds from 11 to 58. They cover the random,
reset, maintenance, ordering and design review cases and the new cases
above, and none of them failed. The runs used the 128-set builds of the tree
that added those cases, before and after the tag-miss interface change.

Later, every random, reset, maintenance and lockstep case was run with seeds
1 to 20 in both variants on 128-set builds without coverage
(``zf_top_tests +test=<case> +seed=N``): ``random_small_footprint``,
``random_large_footprint``, ``reset_mid_traffic``, ``random_maintenance``,
``pool_lockstep_checker`` and ``pool_lockstep``. Of the 240 runs, 236
passed. ``c_pool_lockstep_checker`` and ``u_pool_lockstep_checker`` failed
with seeds 10 and 11. These cases run no design, so the failures lay in the
comparison itself. The replayed model made two searches for one request,
and the victim of the first and a promotion of the second were replayed in
one cycle. The comparison took the promotion first, searched once and found
the first search's victim. It now tries such a movement again after the
rest of its cycle, and both checkers pass on seeds 0 to 20. The
variant C cases ran on a build of the tree before the new cases above, the
other variant U cases on a build with the stack, heap and stream cases, and
``u_pool_lockstep`` on a build with every new case. The RTL was the same in
all of them.

The idle cases after dirty evictions were run on more seeds with
``scripts/sweep_seeds.sh``, which runs a list of cases on a range of seeds,
two at a time, prints one line per run and a count per case, and exits
non-zero when a run fails (for example ``scripts/sweep_seeds.sh
build/top_tests/u/zf_top_tests u_idle_after_dirty_consecutive 1 400``). The
runs used 128-set builds without coverage and the 1,024-set variant C build
of one tree. The variant C rows at 128 sets were run again on the present
miss engine, which leaves up to four installs behind the last answer, and
give the figures below. The variant U rows and ``c_idle_after_dirty_sets_full``
were not run again. Variant U's answer hold and pacing did not change.

.. list-table::
   :header-rows: 1

   * - Cases
     - Seeds
     - Result
   * - ``u_idle_after_dirty_consecutive``
     - 1 to 400
     - 395 passed. With seeds 74 and 186 an SMT line write that was open at
       the last R beat ended at idle cycle 78 and 71, after its AW 172 and
       160 cycles before that beat. The store now counts a sent line write
       as work left until its response, and both seeds pass. With seeds 35,
       243 and 381 no write-back was under way at the last R beat, and the
       idle checks passed
   * - ``u_idle_after_dirty_sets_rated``, ``u_idle_after_dirty_evictions``
       with ``_rated``, ``_fast``, ``_dense``, ``_dense_rated`` and
       ``_dense_fast``
     - 1 to 16
     - All 112 passed
   * - ``c_idle_after_dirty_sets_rated``, ``c_idle_after_dirty_sets_fast``,
       ``c_idle_after_dirty_evictions_dense`` with ``_rated`` and ``_fast``
     - 1 to 16
     - All 80 passed, the latest pause at idle cycle 50
   * - ``c_idle_after_dirty_sets_full``
     - 1 to 32
     - All 32 passed
   * - ``c_idle_after_dirty_evictions`` with ``_rated`` and ``_fast``
     - 1 to 16
     - 15 of 48 passed (0, 1 and 14 of 16). Every run was paused by idle
       cycle 18 with no macro enable, gate or state change in idle cycles 65
       to 128. The other 33 had no write-back under way at the last R beat
   * - ``c_idle_dirty_costs``, ``u_idle_dirty_costs``
     - 1 to 4
     - All 8 passed

Cover points
============

Coverage must reach 90 % of the RTL lines and branches, every exclusion with a
reason, and every cover point below. Each cover point is written as an SVA
``cover`` in the bound checkers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Cover points
   * - Lookup
     - Each outcome of the lookup table, hits at chain positions 0 to 15,
       partial match without full match, merge into each MSHR kind
   * - Install
     - Each slot choice, replay with no candidate, victim pointer wrap from
       31 to 0, chain of 8 nodes, node unlinked in the middle of a chain
   * - Replacement
     - Each tick move, tick counter above 1, each way a search leaves a pool,
       new sweep, search without victim, pending table full
   * - Recompression
     - Each outcome row, abort by each touch, queue full, COMP_ENABLE off,
       eight jobs in flight, abort of each job in flight
   * - Miss engine
     - 32 MSHRs busy, fill held by the write-back table, eviction refused for
       each reason, 8 slots and 32 table entries in use, a compressed fill
       that fails downstream in variant U
   * - Upstream
     - 64 entries held, same-block AR and AW in one cycle, every unsupported
       form, R held by back-pressure with other IDs completing
   * - Errors
     - Every row of the error table and every log kind, log overflow
   * - Reset and background
     - Reset in each unit's busy state, pause and resume, pause refused for
       each condition
   * - Maintenance
     - Each operation by address and whole slice, START refused
   * - Variant U
     - Each run source (stack, bump, split), remainder of 1, 2 and 3
       segments, spill, refill, heap wait and release by a raised limit,
       metadata line eviction dirty and clean

Measuring coverage
------------------

The builds of the top-level suite count Verilator's line and branch coverage
and the checkers' cover points, so one run of the suite gives both the test
results and the coverage. Seven cases and the ``idle_after``,
``idle_background`` and ``unheld`` cases are the exception and run on builds without coverage (``build/top_tests_plain``). Counting doubles the CPU time
of the two DRAM traffic cases and pushed ``u_dram_traffic`` past its limit
(see the table below). ``c_idle_power`` and both ``pause_resume_ticks``,
``idle_installs``, ``idle_after``, ``idle_background`` and ``unheld`` cases compare the whole state of the model between idle
cycles, and the coverage counters are part of that state, so on a coverage
build they fail with every idle cycle changed. Each model writes its counts from a ``final`` block
bound into the slice, into ``build/top_tests/coverage``, and the case names
the file in its log. ``make coverage-report`` reads the counts of the last
``make test-top`` run, and ``make coverage`` runs the suite and then the
report. In ``make ci`` the report is a step of its own that waits for
``test-top``. A suite build made with ``TOP_TESTS_COVERAGE=0`` counts nothing
and runs faster, which suits cases run by hand. A binary built with the other
setting is rebuilt.

The report checks the counts case by case before it merges them with
``verilator_coverage``, taking the cases from the suite run's own list. It
fails when the tool is missing, when a case of the run has no log, when the
log of a case names no count file, when a named file is missing or holds no count,
when the merge fails, and when the slice misses 90 % of its lines or
branches. A case stopped by its wall-clock limit writes no counts, so it
fails in the report as well as in the suite. The two ``pool_lockstep_checker``
cases replay a recorded trace without building a model, and together with
the cases on builds without coverage they are the only cases allowed
to write none
(``COVERAGE_NO_MODEL`` and ``TOP_TESTS_PLAIN_CASES``).

.. list-table:: Cost of coverage on the traffic cases, on a machine shared
   with other work at a load average of 20 to 30 on 8 cores
   :header-rows: 1
   :widths: 30 25 25 20

   * - Case and build
     - Wall-clock (s)
     - CPU (s)
     - Limit (s)
   * - ``c_dram_traffic`` without coverage, alone
     - 350
     - 173
     - 1,500
   * - ``c_dram_traffic`` with coverage, alone
     - 494
     - 355
     - 1,500
   * - ``u_dram_traffic`` with coverage, alone
     - 1,266
     - 900
     - 1,500
   * - ``c_dram_traffic`` with coverage, in the suite
     - 1,331
     -
     - 1,500
   * - ``u_dram_traffic`` with coverage, in the suite
     - timed out at 1,500
     -
     - 1,500
   * - ``c_dram_traffic`` without coverage, in the suite
     - 630
     -
     - 1,500
   * - ``u_dram_traffic`` without coverage, in the suite
     - timed out at 1,500, with 81,920 of its 131,072 measured requests
       done
     -
     - 1,500

The suite runs were made at the higher load, and there even the build
without coverage did not finish ``u_dram_traffic`` in its limit, so the
choice rests on the CPU times. In the last clean-clone run of ``make ci``
(see Continuous integration) ``u_dram_traffic`` took 497 s without coverage, and twice its CPU time would
leave it close to its limit on a loaded machine. The cost is a build of each variant without coverage, which ``make ci``
runs beside the two coverage builds. The figures of the report leave out
what only these five cases reach.

The report gives line and branch coverage per unit (the folders under
``rtl``) and for the slice, the least covered files with the lines that were
never reached, and the cover points never hit. In Verilator's terms a branch
is an ``if`` or ``else`` arm or an arm of a conditional operator, and each
arm of a ``case`` counts as a line. Verilator counts statements inside
procedural blocks and the arms of conditional operators, so a continuous
assignment without a conditional operator has no point, and the figures are
above those of a tool that counts every line.

.. list-table:: Files left out of the figures
   :header-rows: 1
   :widths: 40 60

   * - Files
     - Reason
   * - Checkers and bind files under ``rtl`` (names ending in ``_checker``,
       ``_bind`` or ``_binds``)
     - Assertions and cover points bound into the design for simulation.
       They are not synthesized, and their cover points are reported apart.
   * - Everything outside ``rtl`` (the macro models in ``dv/macros``, the
       probes and the coverage dump)
     - Simulation models and test code, not the design

The outputs are in ``build/coverage``: ``report.txt``, ``files.txt`` with the
count files that were merged, the merged counts (``merged.dat``, and
``design.dat`` and ``design.info`` with the design's points alone) and the
sources annotated with their counts in ``annotated``, where ``%`` marks a
line that was never reached and ``~`` a line with a branch that was never
taken.

The last run read the counts of the ``make test-top`` run of a clean-clone
``make ci`` of both variants at 128 sets (130 of 139 cases passed, the nine
failures all known): 132 count files from the 139 cases, none missing, and
98.7 % of lines and 97.8 % of branches of the design covered. All 24 of the
checkers' cover points were hit.

.. list-table:: Coverage of the top-level suite (``make coverage-report``)
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines (%)
     - Branches (%)
   * - ``mem_store``
     - 96.7
     - 94.3
   * - ``tag_pipe``
     - 97.3
     - 97.2
   * - ``miss``
     - 97.6
     - 95.6
   * - ``repl``
     - 98.0
     - 97.2
   * - ``ctrl``
     - 99.0
     - 97.9
   * - ``recomp``
     - 99.1
     - 99.2
   * - ``data_array``
     - 99.3
     - 93.7
   * - ``up_port``
     - 99.6
     - 98.6
   * - ``alloc``
     - 99.7
     - 98.4
   * - ``codec``
     - 100.0
     - 99.7
   * - ``common``
     - 100.0
     - 100.0
   * - Slice
     - 98.0 (5,849 of 5,971)
     - 96.9 (3,014 of 3,111)

The least covered files were ``zf_miss_finish.sv`` (78 % of its lines),
``zf_mem_store_runs.sv`` (81 %), ``zf_mem_store_heapq.sv`` (94 %),
``zf_tag_pipe_write.sv`` (94 %) and ``zf_repl_seq.sv`` (95 %).

Targets
=======

The targets are measured in ``make test`` on the workloads of the Target
workloads document, and every measuring case prints a line
``figure: <name> = <value> (target <target>)`` and fails when the target is
missed or the measurement cannot run. A missed target stays in the Known
issues list.

.. list-table::
   :header-rows: 1
   :widths: 18 34 20 28

   * - Target
     - Measurement
     - Make target, size
     - Passes when
   * - Read-hit latency
     - Cycles from the AR handshake to the first R beat, for single
       outstanding reads that the model classifies as raw primary, raw at
       chain position k, or compressed (``c_read_hit_latency``)
     - ``test-top``, 128 sets
     - at most 12, 12 + links, and 6 more for a compressed hit
   * - Decompression share
     - Compressed read hits over read hits, with the 1 MiB working set
       (``c_decompression_share_full``)
     - ``test-top-full``, 1,024 sets
     - at most 5 %
   * - Decompression share with cold misses
     - Compressed read hits over read hits, with the 1 MiB working set, skewed
       reuse and one read in eight to a cold region
       (``c_decompression_share_skewed_full``,
       ``u_decompression_share_skewed_full``). The window must have read
       misses, tick demotions and committed recompressions
     - ``test-top-full``, 1,024 sets
     - at most 5 %
   * - DRAM traffic (U)
     - DRAM read bytes per upstream read in variant U, over the same for
       variant C with ``COMP_ENABLE`` = 0, on the mixed workload
       (``c_dram_traffic``, then ``u_dram_traffic``)
     - ``test-top``, 128 sets, footprint of eight arrays
     - at most 0.7
   * - Idle power
     - Activity probe after a miss stream that fills the recompression queue
       (``c_idle_power``)
     - ``test-top``, 128 sets
     - zero enabled macros and zero open datapath clock gates from the 64th
       idle cycle on

The README gives the DRAM read bytes per upstream read of both cases and
their ratio under Results, and the Target workloads document compares them
with the transaction model at 128 sets (section Measured figures). Every
read byte at the downstream pins is counted, fills caused by write misses
included, and each byte is put in a region by its address (the SMT and stack
regions of the layout, the rest as block data).

Formal properties
=================

Proofs run in SymbiYosys on small builds. A bounded proof states its depth.
The allocator's ownership rules also run in every simulation as concurrent
SVA in its bound checker (segments conserved, a pick only from the list, a
grant only of staged and unheld segments, a release only of held ones, and
in each free stack a pop only from a filled cache and no more cached and
returning rows than cache slots), and
the tag write-stage rules as concurrent SVA in the write-stage checker (see
Slice invariant proofs).

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Property
     - Build
     - Status
   * - decompress(compress(x)) equals x, and a block that would need more
       than four segments is stored raw
     - codec alone
     - bounded proofs pass (sizes over every block at depth 20, round trip
       over two reduced block spaces at depth 35). The round-trip proofs
       took about 1,050 s against the 1,200 s limit of their file and timed
       out at 1,800 s on a machine at a load average of about 25, so ``make
       ci`` runs the size proof only (``CODEC_SBY_JOBS=size``) and ``make
       formal-codec`` runs all three
   * - Every segment belongs to exactly one tag, reservation, fence entry or
       free list
     - allocator at the proof size, and the tag write stage at the proof
       size (see Slice invariant proofs)
     - bounded proof (depth 7, allocator with a cut fence and staging
       ring), free stacks and link nodes proved by induction, the write stage's half
       (a written pointer comes from a grant, a released segment is held by
       no tag) proved for every pass
   * - Every link node is on exactly one free list or held by one set
     - link-node lists and the tag write stage at the proof size
     - proved by induction (lists), node moves of the write stage proved
       for every pass
   * - Every chain is acyclic and at most its bound long
     - tag write stage at the proof size, one step
     - proved for every pass of the write stage
   * - A block address resides in at most one tag
     - tag write stage at the proof size, one step
     - proved for every pass of the write stage, installs and other passes
       as two tasks
   * - Every valid tag is in exactly one pool or the pending table
     - replacement engine at the proof size, tag store as a model
     - bounded proof (depth 8) without damaged words, see Slice invariant
       proofs. Lost members over many cuts are covered in simulation (see
       Generation wrap)
   * - At most one write-back per block address is outstanding, and no MSHR
       is opened twice for one block
     - miss engine at the proof size, tag side as assumptions
     - proved by induction
   * - Same-block order, per-ID response order, no request lost or answered
       twice, every request answered within a stated bound
     - upstream port at the proof size, tag pipeline side free
     - bounded proof (depth 8) of the order, loss and double-answer
       rules. The answer bound is not proved

Slice invariant proofs
----------------------

``make formal-slice`` runs the proofs of the table below, each in its own
folder under ``build/formal`` with its log beside it. You can run one of them
with ``make slice-proof-NAME``. A proof passes only when SymbiYosys ends in
PASS. A failure, an undecided induction, an error or a time-out fails the
proof, and ``SLICE_PROOF_LIMIT`` (3,600 s by default) bounds each proof on
top of the limit in its own file. Every proof runs even when another fails,
and the target ends with a ``FAIL:`` line for each proof that did not pass,
naming how it ended, and the line ``formal-slice: N passed, M failed``. A
proof named in ``dv/known_failures.txt`` is then counted as a known failure,
as a test case is. Started by hand, ``SLICE_PROOF_JOBS`` proofs run at once
(2 by default). In ``make ci`` the proofs take their slots from the run's
job slots.

Proof size
^^^^^^^^^^

The proofs are built at ``ZF_NUM_SETS`` = 8, the smallest size the shared
package elaborates at (the set-row index of the tag banks is empty at 4
sets), and with ``ZF_PROOF_SIZE`` defined. The define shrinks the tag store,
the segment heap and the miss tables. Every other size of the package stays
as in the slice, and without the define every parameter of the package has
the value it had before the define was added (compared at 8, 128 and 1,024
sets).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Size
     - Slice
     - Proof size
   * - Primary ways per set
     - 16
     - 4
   * - Link nodes per chain, slots per node
     - 8, 2
     - 2, 2
   * - Tag, partial tag (bits, at 8 sets)
     - 38, 8
     - 6, 3
   * - Address (bits, at 8 sets)
     - 48
     - 16
   * - Segments per set, rows per data bank (at 8 sets)
     - 64, 32
     - 16, 8
   * - MSHRs, write-back entries, write-back data slots
     - 32, 32, 8
     - 4, 4, 2

The primary ways and the chain slots keep equal counts, because a primary
and a chained tag ID share one width. The partial tag is half the tag and is
folded from it as in the slice, so two different tags can still share a
partial tag and a walk can still stop at a false match. The proof size
leaves out the following:

* Chains of three or more nodes. The walk-on step, the victim pointer and
  the chain rules are the same code for every length, but only lengths 0 to
  2 are proved.
* Tags wider than 6 bits and partial tags folded from more than two pieces.
* The control unit. Its address registers take an address wider than 32
  bits, so it does not elaborate at the proof size. No proof reads it.
* Free stacks of more than 8 rows in the allocator proof. The stack proofs
  run at 16 and 32 rows on their own, which covers the spill to the stack
  RAM and the read-back.

Unit tests at the proof size
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The Verilator unit testbenches were run once at the proof size (with 128
sets) by setting ``VERILATOR="verilator +define+ZF_PROOF_SIZE"`` and a build
folder of their own. The results are in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Result
     - Reason
   * - Recompression controller
     - 37 passed, 0 failed
     - every case passed
   * - Data array
     - 15 passed, 0 failed
     - every case passed
   * - Miss engine, C and U
     - 160 passed, 29 failed
     - No assertion fired. The failed cases keep more than four MSHRs or
       write-back entries busy at once (overlap, hold, read turn, commands)
       or measure fill and write-back rates against the slice's tables.
   * - Upstream port, C and U
     - 68 passed, 6 failed
     - ``smt_size_range`` uses addresses above the 20-bit address of the
       proof size at 128 sets. ``hit_data_error_beat`` and ``hit_damage_reports`` draw a
       13-bit segment pointer for a damaged beat, which spills into the
       beat's flags at the 11-bit pointer of the proof size, and the bound
       checker then stops on a damaged beat without an error.
   * - Tag pipeline
     - stopped at the first case that fills a set
     - The testbench makes tags as multiples of 256, which a 6-bit tag cuts
       to one value, so it installs one block several times and the bound
       checker's one-tag assertion stops the run.
   * - Allocator
     - not built
     - The testbench reads the stack RAM through the macro tiles, which the
       proof size holds in flops.
   * - Replacement engine
     - not built
     - The C++ testbench reads the tag-ID ports as arrays of 32-bit words,
       and at the proof size they fit in one word.

The control unit does not elaborate at the proof size (see above), and the
codec, memory-side store, primitives and interface testbenches were not run
at it. No failure at the proof size points at the design itself.

How the proofs work
^^^^^^^^^^^^^^^^^^^

The ownership proofs watch one segment or node, chosen freely by the solver
and then held for the whole trace, and require that it sits in exactly one
place at every cycle. Because the watched one is free, the proof covers every
segment or node. The write-stage proofs are step proofs: the stage is
combinational, so one step with every input free covers every pass, with the
invariants of the set assumed before the pass and asserted after it.

The free stacks and the node lists close by induction with a few facts of
their own (bounds, the free count, the read-back register and clean code
words in the stack RAM). The whole allocator did not, at the full tag store
or at the proof size. At the proof size the step of a 3-deep induction was
still undecided after 12 minutes, and ABC's PDR had proved 14 of its 85
properties after 29 minutes. Its proof therefore stays bounded, on a build
with the fence and staging ring cut to four entries. Depth 7 holds the reset
and one full round trip of a segment, which its cover task reaches at step
6. The proof size did not shorten the bounded run much (21 minutes against
20 to 42 minutes at the full tag store).

At the full tag store the one-tag tasks did not decide within 50 minutes,
and the chain task needed 35 minutes or more. At the proof size every
write-stage task decides within a minute, so the facts that were given to
the solver earlier as assumptions (equal tags have equal partial tags, and
the walked copies of the chain hold the same tags) are no longer used. The
one-tag tasks watch one tag, chosen freely, and assert that at most one valid
entry of the set holds it after the pass. Before the pass only the watched
tag is assumed to be held once, which is weaker than the rule for every tag.
The install task holds the operation kind at install, and the other task
takes every other kind. The miss tasks assume only the header mirror of the
set invariants (length bound, chain valid bits and partial tags), which
leaves them valid for every set that keeps it.

``tag_write_segments`` is the half of segment ownership that crosses units.
It watches one segment, chosen freely, and models the pointer RAM of the set
as free pointers for every position. Before the pass at most one valid entry
of the set holds the watched segment. After the pass the task asserts that:

* at most one valid entry holds it,
* a segment the pass releases is held by no entry,
* an entry that now holds a segment no entry held before got it from the
  install's or commit's granted pointers,
* a segment held before the pass is still held, released, or left to the
  write-back of a dirty entry (unless a pointer read was uncorrectable or the
  pass met an uncorrectable error), and
* every valid entry has pointers the pass knows.

The allocator half is ``alloc_own``, with the clients' release rules as its
assumptions. No proof runs the two units together. The write-stage half
takes from the allocator that a granted segment is held by no tag, which is
what ``alloc_own`` proves for a segment in a grant register.

In ``make ci`` the target runs with ``SLICE_PROOF_SET=ci``, which leaves out
the proofs listed in ``SLICE_PROOF_LONG`` of ``mk/formal.mk``. Only
``alloc_own`` is left out, for the time of its bounded run, and it runs in
``make formal-slice`` only. In one run of the CI set (``make formal-slice
SLICE_PROOF_SET=ci SLICE_PROOF_JOBS=1``) on the shared machine at a load
average of about 30, all 14 proofs passed, each within 4 s to 161 s except
``alloc_stack32``, whose induction took 1,007 s there (57 s on a quieter
machine before).

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 32 18

   * - Proof
     - Unit and size
     - Kind
     - Property
     - Last run
   * - ``alloc_stack32``, ``alloc_stack16``
     - ``zf_alloc_stack`` with 32 rows and 16 rows (a data and a link bank
       of the slice at 8 sets)
     - induction, depth 4
     - The watched row is in the flop cache below its count, in the stack
       RAM below its depth, in the read-back register, among the rows not
       handed out yet, or held outside, exactly once. The free count equals
       the rows in the stack, and no error flag rises.
     - pass, 1,007 s and 10 s
   * - ``alloc_nodes``
     - ``zf_alloc_nodes`` at the proof size, 4 banks of 4 nodes
     - induction, depth 4
     - The watched node is in its bank's stack, the grant register or held
       outside, exactly once. Every bank's nodes add up, and a grant comes
       from the bank asked for.
     - pass, 4 s (98 s in a run at a higher load)
   * - ``alloc_own``
     - ``zf_alloc`` at the proof size with 3 clients, a 4-entry fence and a
       4-entry staging ring (16 and 8 in the slice)
     - bounded, depth 7
     - The watched segment is in its bank's stack, the staging ring, a grant
       register, the release fence or held outside, exactly once. Every
       bank's segments add up.
     - pass at depth 7: steps 0 to 6 checked in 21 min within a run set
       to depth 12, which was stopped in step 7 after 37 min
   * - ``tag_write_chain``
     - ``zf_tag_pipe_write`` at the proof size
     - one step
     - The chain after the pass runs from the row's head through nodes of
       the set's own link bank, each holding the set, no node twice, at most
       two. The row's valid bits and partial tags mirror the node entries
       and are clear behind the chain.
     - pass, 9 s
   * - ``tag_write_one_tag_install``, ``tag_write_one_tag_other``
     - ``zf_tag_pipe_write`` at the proof size
     - one step, installs and all other passes apart, one watched tag
     - No two valid entries of the set, primary or chained, hold the same
       tag.
     - pass, 12 s and 15 s
   * - ``tag_write_node_moves``
     - ``zf_tag_pipe_write`` at the proof size
     - one step
     - A node write goes to a node of the chain or to the spare the pass
       takes, a freed node was on the chain and has left it, and a taken
       spare is linked into the chain.
     - pass, 7 s
   * - ``tag_write_nodes_kept``
     - ``zf_tag_pipe_write`` at the proof size
     - one step
     - Without an uncorrectable error, every node of the old chain is on the
       new chain or freed by the pass.
     - pass, 8 s
   * - ``tag_write_miss_walked``, ``tag_write_miss_not_walked``
     - ``zf_tag_pipe_write`` at the proof size
     - one step, walked lookups and the others apart
     - A lookup that opens a miss names a block that is in no entry of the
       set.
     - pass, 4 s and 4 s
   * - ``tag_write_segments``
     - ``zf_tag_pipe_write`` at the proof size, one watched segment
     - one step
     - The five rules above: one holder, a released segment unheld, a new
       holder only from a grant, nothing lost, no unknown pointers.
     - pass, 161 s (360 s at a load average of about 30)
   * - ``alloc_stack_covers``, ``alloc_own_covers``, ``tag_write_covers``
     - as above
     - cover, depths 30, 7 and 1
     - Under the same assumptions a stack spills to its RAM and reads a row
       back, the watched segment makes a round trip from its stack through
       a grant, a release and the fence, and the write stage adds a head
       node, unlinks a node, installs into a chained slot, replaces a
       chained victim and misses over a full chain.
     - all reached, in 4 s, 37 s and 8 s, the round trip at step 6
   * - ``miss_unique``
     - ``zf_miss`` at the proof size (4 MSHRs, 4 write-back entries),
       variant C, one watched block
     - induction, depth 4
     - No two MSHRs and no two write-back table entries hold the watched
       block.
     - pass, 186 s
   * - ``repl_member``
     - ``zf_repl`` at the proof size (64 tag IDs), one watched tag ID
     - bounded, depth 8
     - Whenever the engine is idle, a valid watched tag is either listed in
       the pool its state word names or pending, never both, and an invalid
       one is not pending. The pool counts and the pending entries add up to
       the valid tags.
     - pass, 137 s
   * - ``up_port_order``
     - ``zf_up_port`` at the proof size (64 request entries, variant C), two
       watched requests and one watched ID
     - bounded, depth 8
     - A live request keeps its entry, its answer goes out on its own ID,
       a younger request on one ID and direction is not answered before the
       older one, a younger request to a block is not looked up before the
       older one has passed, and no answer comes on an ID with none owed.
     - pass, 631 s
   * - ``miss_unique_covers``, ``repl_member_covers``,
       ``up_port_order_covers``
     - as above
     - cover, depths 10, 8 and 8
     - Under the same assumptions the watched block gets an MSHR, has an
       MSHR and a write-back at once, and a later query finds its MSHR. The
       watched tag is listed while idle, pending while idle, and two valid
       tags are held at once. The younger watched request is answered after
       the older one on one ID, and looked up behind the older one of its
       block.
     - all reached, in 469 s, 636 s and 1,493 s (most of the last in
       writing the traces), the later query at step 8, the pending tag and
       the two held tags at step 7, the answer order at step 5

The first rows are from that run on the shared 8-core machine. The miss
engine, replacement and upstream port rows are from a later run of the CI
set with the six new proofs (``make formal-slice SLICE_PROOF_SET=ci
SLICE_PROOF_JOBS=2``) at a load average of about 20, in which all 20 proofs
passed. In that run ``alloc_stack32`` took 150 s and ``tag_write_segments``
1,024 s, and building the models took most of the time of the new proofs.

The allocator proofs leave the clients free within the interface rules: a
valid request and its payload are held until ready, a reservation asks for at
most four segments, a release names only segments its client holds (counted
per bank) and names the watched one at most once, and a node is freed only
while held. A reinitialization comes only when the allocator reports drained,
and then the holders outside forget what they held, as the whole-slice
operation clears every tag. The node proof once found a node taken in the
reinitialization cycle and granted after it while it was also among the
never-used nodes again, so that it was handed out twice. The node lists now
take no request while the reinitialization is requested and drop a grant
made before it, and the proof runs without any assumption on that cycle.

The write-stage proofs take as given what the rest of the tag pipeline, the
allocator, the recompression controller and the miss engine guarantee:

* The walker hands over the nodes it read, from the head in chain order, and
  no more than the chain holds. Only lookups and fills stop before the chain
  end, and a damaged link cuts every walk.
* A second pass carries the row and walk of its first pass, because the bank
  stays busy while the operation is parked, so a chained victim lies among
  the walked nodes and the entry the first pass picked is still valid.
* The spare node comes from the set's own link bank and is on no chain.
* A lookup with a partial tag match anywhere in the chain is walked.
* A fill installs a block that is in no entry of the set, because the miss
  engine holds one MSHR per block.
* A store-back or growth install names a block that, if it is in the set,
  sits at the install's tag ID with the pointers its MSHR recorded, because
  the block stays busy while the MSHR holds it.
* For the segment task: pointers read at issue, read ahead for a victim or
  read at the first pass are the ones the pointer RAM holds for that tag ID,
  except where the read flags them uncorrectable. A granted segment is held
  by no entry. A commit that is neither cancelled nor aborted names the
  pointers its start read, because every change to the tag aborts the job.
  An entry that is off the chain holds segments that no entry of the set
  holds.

Uncorrectable errors are flagged freely, and the decoded row and nodes are
taken to satisfy the invariants. ``tag_write_nodes_kept`` is asserted only
for passes without such an error, because a chain cut at a damaged link loses
the nodes behind it, as the specification states.

Planted faults, each in a copy of the tree, show that the proofs can fail. A
stack that spills to the wrong RAM row fails the stack proof (a
counterexample at step 7 of a bounded run, and an undecided induction). At
the proof size, a write stage that frees the head node when it unlinks a
later one fails ``tag_write_node_moves``, and a write stage that looks for
partial matches behind the walked nodes with ``!=`` in place of ``==`` fails
``tag_write_miss_walked``. With the fill rule taken out of the assumptions,
``tag_write_one_tag_install`` finds a fill that installs a block the set
already holds, and with the grant rule taken out ``tag_write_segments`` finds
a released segment that a granted install holds. The first segment runs
found two gaps of the harness rather than of the design (an eviction that
was taken to have stopped its walk early, and a second pass whose picked
entry had gone), which the walker and second-pass rules above close.

The proofs do not cover the walker and issue stage themselves, the ordering
of set RAM reads and writes across the pipeline stages (checked in
simulation by the tag pipeline's bound checker), or the pointer RAM.

Miss engine uniqueness
^^^^^^^^^^^^^^^^^^^^^^

The MSHR file opens an MSHR for any miss, store-back or growth open without
looking for its block, so uniqueness rests on the tag pipeline. The proof
takes that half as its assumption on the tag side, and every other side of
the engine is free. The assumed half is:

* An open that makes an MSHR (miss, store-back or growth) follows a query of
  its block whose answer named no MSHR. The open may come in the cycle of
  the answer.
* No other such open of the block is taken from the cycle of that query
  until the open is taken. The tag pipeline keeps this by sending the query
  at the set read and passing one operation per set at a time, and a block
  belongs to one set.
* The tag pipeline takes every open answer at once (``open_resp_ready`` is
  high), as it does.

Merges and write-back opens are free. The address table refuses a second
write-back of a block by itself, so the table half needs no assumption. The
watched block is chosen freely, so the proof covers every block. The
induction closes with facts that follow the watched query through the three
match stages. While no open of the block has been taken since the query, a
match that found no MSHR still holds, and so does an answer that named
none.

The assumed half also runs in every top-level simulation. The open rule
checker bound into the miss engine keeps the clean answers of recent
queries, and asserts that every miss, store-back and growth open taken
finds a clean answer for its block with no such open of the block taken
since its query. The same checker asserts that no two MSHRs and no two table
entries hold one block.

Replacement membership
^^^^^^^^^^^^^^^^^^^^^^

The replacement proof drives the engine from a model of the tag store. A
tag ID is valid from its insert to its removal. A victim is out from its
handover to the tag pipeline until its eviction's outcome comes back. The
assumed tag-side rules are:

* An insert names a tag ID that is not valid. A removal, replacement or
  reference names a valid one.
* An eviction that is carried out removes a victim that is out and still
  holds its block. A refused eviction names such a victim, and a dropped one
  names a victim whose block has left or been replaced meanwhile.
* No second victim of one tag ID is taken while the first is out.
* The allocator holds its victim request until the engine ends it.
  Recompression offers, the busy answer and pause are free, and whole-slice
  invalidation is not driven.

The property is checked in every cycle in which the engine is idle (no
operation queued or in flight, every RAM write drained), because an
operation the engine has taken but not carried out leaves the pools
between two correct states. "Listed" is the engine's own judgement for a
removal: the tag is among the IDs held behind the head, at the tail, or its
previous link carries the pool's generation. The RAMs start with any
content, so the state word of a tag ID that was never inserted is left
free. No RAM word is damaged in the proof, so no pool is cut and the
generation never changes.

The induction was not tried for lack of time. At depth 8 the
run holds the reset, an insert and the drain of its RAM writes, so it covers
short traces only. The bounded run uses ABC's ``bmc3``, which checked step 7
in about 70 s. Step 8 was still open after 7 minutes with ``bmc3`` and after
4 minutes with SMT-based runs, so the proof stops at depth 8.

In simulation, the membership checker bound into the engine follows the
valid tag IDs from the operations it takes. It asserts the tag-side rules
(an insert names a free tag ID, a removal, replacement or reference a valid
one), that the pools and the pending table add up to the valid tags whenever
the engine is idle, and that a removal of a valid tag that is not pending
finds it listed. The last two stop after the first damaged word the engine
reports, because a cut or a dropped victim then leaves resident tags in no
pool as specified. A victim that is dropped while it still names the block
it was picked with has left the tag store without a removal, as an orphan
behind a damaged link does, so the checker counts it as gone. Without that
rule the first form of the checker fired in ``c_link_double_error_orphan``,
where two orphans were counted as valid.

Generation wrap
^^^^^^^^^^^^^^^

A member lost behind a cut stays resident and keeps its previous link with
the generation of its pool at the time. The 4-bit generation comes round to
it again after 16 cuts of the pool, so the engine sweeps the lost members out
before a generation can reach that point (see the Slice specification,
Replacement state). The list checker asserts that no pool's generation runs
more than 13 ahead of its floor, that it stays the same while the sweep
reads, and that no list change, slow operation or reference is taken during
a sweep.

The unit cases ``generation_wrap_remove`` and ``generation_wrap_replace`` run
the case that was found by reading the removal path:

* Stimulus: insert tags 0 to 19 into pool 0 and evict tag 19 with a damaged
  state word, which cuts the pool after tag 2, so that tags 3 to 18 are
  lost. Evict the lost tags 9 and 11, which tag 10's links name, remove tags
  0 and 1, and install 11 and 9 again, so that pool 0 holds 2, 11 and 9. Cut
  pool 0 fifteen more times in the same way, which brings the generation
  back to the one that tag 10's link carries. Then remove or replace tag 10.
* Expected: the count of pool 0 stays at three (four after the
  replacement, which appends tag 10), the next link of tag 9 and the
  previous link of tag 11 are not written (except the append behind tag 9),
  and the pools match the model.
* Without the sweep, the removal took tag 10 as listed and the list
  checker's ``filled_bounded`` (removal) or ``last_is_tail`` (replacement)
  assertion stopped the run.

Upstream port order
^^^^^^^^^^^^^^^^^^^

The upstream proof drives the port with a free AXI master that holds a
valid channel and its payload until it is taken. The tag pipeline and miss
engine sides are free within their interface rules, stated on the request
table: a completion names an entry in its pipeline pass, a target answer or
fill beat names an entry in a pass or parked, hit beats name a read in its
pass, a write-buffer read names a write whose data is in, and each of them
holds until it is taken. Maintenance is not driven. The configuration is
free but constant.

Two requests are watched. The first marked handshake is the older one, and
the second, in a later cycle, is the younger one, which shares the older
one's block or its ID and direction. One ID and direction is also watched
from reset, and its owed answers are counted. The assertions are:

* a watched request keeps its table entry until it is answered (not lost),
* its answer leaves on its own ID and direction,
* no answer comes on the watched ID and direction while none is owed (not
  answered twice),
* the younger request on one ID and direction is not answered while the
  older one is live, and
* the younger request to a block is not looked up while the older one,
  unless unsupported, is live and has not passed its pipeline pass.

The first upstream run found the younger read of a block looked up while an
older write to the block was live. The older write was unsupported (a wrapping
burst of one beat), which is answered without a lookup, so the rule now
leaves out unsupported older requests, as the simulation checker does.

The bound on the answer time is not proved. It needs a tag pipeline model
that answers within a fixed time, and the port at 64 entries reaches only
depth 8 within its run, which is shorter than one lookup and its
answer.

In simulation, the answer checker bound into the port counts the answers
owed on every ID and direction and asserts that no R burst or B comes on an
ID with none owed. Per-ID order and same-block lookup order were already
asserted by the port's own checker.

With the three checkers bound, the variant C top-level cases were run one
by one at 128 sets without coverage, every registered case but the four
listed ones and ``c_fills_against_model`` (61 cases), and all 61 passed
with no assertion fired. Of the variant U cases, the 69 that are not listed
and not the single-request fill comparison were run the same way with the
first form of the membership checker. 68 passed, and
``u_link_double_error_orphan`` failed on the membership count, which led to
the orphan rule above. With that rule, the double-error cases of both
variants and a few others (``c_`` and ``u_link_double_error_orphan``,
``tag_entry_double_error``, ``pool_state_double_error``,
``pointer_double_error``, ``single_errors``, ``per_id_order``,
``mshr_taken_twice`` and ``random_small_footprint``) passed with no
assertion fired. The open rule therefore held in every case that was run.

Planted faults in copies of the harnesses show that these proofs can fail.
With the tag-side rule taken out of ``miss_unique`` (and its induction facts
left out), a bounded run finds two MSHRs holding the watched block at step
4. With the insert rule taken out of ``repl_member``, the run finds the
pools and the pending table holding fewer tags than are valid at step 7.
Built into the miss engine's unit testbench, whose opens follow no query,
the open rule checker stops the first case at its first open.

The write-stage rules also run in every simulation as concurrent SVA in the
write-stage checker bound into the tag pipeline: after every pass the chain
known to the pass is within its bound, has no node twice, keeps its nodes in
the set's own bank and holding the set, and its header mirrors its nodes and
is clear behind it. No two valid entries among the ways and the known
chained slots hold one tag, the pointers written into a tag are the
operation's granted ones, and no segment the pass releases is written into a
tag in the same pass, among the pointers of the written entry's size. The
simulation sees only the nodes a pass walked, so a pass that did not walk is
checked on its primary ways and header alone. With the checker bound, the
tag pipeline testbench passed 165 of 165 cases at 128 sets, and the variant
C top-level cases passed 59 of 62 in one process on their registered seeds,
the three failed ones being the listed bandwidth cases
(``c_writeback_bandwidth``, ``c_chained_miss_bandwidth``,
``c_tick_backlog``) with no assertion fired. Of the variant U cases, the
first 28 were run the same way: 27 passed and the listed ``u_dram_traffic``
failed on its traffic ratio, with no assertion fired. A first form of the pointer rule
compared all four pointers of a commit and fired in four of the first 25
cases, because a compressed image leaves the grant's pointers past its size
undefined, so the rule now compares only the used ones.

The allocator and codec proofs read a model of the clock gate that passes the
clock through, because the proofs take each clock edge as one step and cannot
follow a derived clock. Every gated register group keeps its own load
condition, so the proofs see the registers that the gates hold. Whether a
gate opens for every load is not proved. The unit and top-level tests run the
real gate.

Mutants
=======

A mutant is a deliberate test bug: a one-line change to the RTL that a unit
test must catch. The mutants are listed in ``dv/mutants/table.tsv`` with their
file, line, operator, old text, new text and the test that must catch each.
``scripts/mutants.py`` applies each one to its own copy of the tree under
``build/mutants`` and never to the RTL itself.

Drawing
-------

The 30 mutants were drawn once with ``shuf`` (``make mutants-draw``) over the
RTL of the units. Checkers, bind files, packages, interfaces, macro models and
the top level are left out, and the primitives in ``rtl/common`` count as one
unit whose test is ``test-primitives``. A line is a candidate when one of the
fixed operators of the script applies to it:

* ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped;
* ``<`` made ``<=``, ``>`` made ``>=``;
* ``+ 1`` and ``- 1`` swapped, outside part-selects;
* ``1'b1`` and ``1'b0`` swapped;
* bitwise ``&`` and ``|`` swapped;
* a ``!`` or ``~`` dropped.

Declarations, loop headers and generate conditions are not candidates. A
line counts as control logic when one of its names contains a word such as
``valid``, ``ready``, ``state``, ``en``, ``count`` or ``ptr``, and as datapath
otherwise. Half of the mutants are control logic, and the units take turns in
a shuffled order.

The table is only added to. A row leaves it only when its line is gone or it
no longer builds. ``scripts/mutants.py retire ID --reason "line gone"`` moves
the row to ``dv/mutants/retired.tsv`` with its reason, and
``scripts/mutants.py draw --add --count N`` draws new rows.

Running
-------

``make test-mutants`` runs every row, ``MUTANTS_JOBS`` at a time (half the
cores by default). Each run copies the tracked files, applies its mutant,
builds the testbench of its unit and runs the unit's test target. A unit's
share is part of ``make ci`` once the unit's own tests pass, and every unit's
share is part of it now. The outcomes are:

.. list-table:: Mutant outcomes
   :header-rows: 1
   :widths: 18 60 22

   * - Outcome
     - Meaning
     - Counts as
   * - killed
     - A case that is not in ``dv/known_failures.txt`` failed, or the
       testbench's own cycle watchdog stopped the run
     - passed
   * - equivalent
     - The mutant survived, and its proof ``dv/mutants/equivalent/ID.eqy``
       passes in eqy
     - passed
   * - waived
     - The mutant survived, and ``dv/mutants/waivers.tsv`` gives the reason.
       At most two mutants are waived.
     - passed
   * - survived
     - Every case passed
     - failed
   * - line gone
     - The old text is no longer in the file
     - failed
   * - no build
     - The testbench does not build with the mutant
     - failed
   * - time-out
     - A wall-clock limit of the test target, or ``MUTANTS_TIMEOUT`` (1,200 s
       per step), was reached. A wall-clock limit is never a kill.
     - failed
   * - error
     - The test target failed without a failed case
     - failed

Results
-------

The first run of ``make test-mutants``, on the tree of the draw and before
any new test, killed 24 of the 30 mutants. Five survived and one reached the
wall-clock limit of ``test-ctrl``. The script first reported three codec
mutants (M01, M16 and M27) as errors, because the codec test counts its
failed cases without naming them. The script was corrected to count them, and
a second run of the three killed them.

.. list-table:: Mutants and their first run
   :header-rows: 1
   :widths: 7 11 9 31 14 10 18

   * - ID
     - Unit
     - Kind
     - Line at the draw
     - Operator
     - First run
     - Since
   * - M01
     - codec
     - control
     - ``zf_decompressor.sv:205``
     - eq_to_ne
     - killed
     -
   * - M02
     - common
     - control
     - ``zf_ram_1r1w.sv:75``
     - eq_to_ne
     - killed
     -
   * - M03
     - tag_pipe
     - control
     - ``zf_tag_pipe_queues.sv:479``
     - and_to_or
     - killed
     -
   * - M04
     - ctrl
     - control
     - ``zf_ctrl_counters.sv:42``
     - drop_not
     - killed
     -
   * - M05
     - alloc
     - control
     - ``zf_alloc_fence.sv:109``
     - or_to_and
     - killed
     -
   * - M06
     - mem_store
     - control
     - ``zf_mem_store_seq.sv:250``
     - one_to_zero
     - killed
     -
   * - M07
     - repl
     - control
     - ``zf_repl_seq.sv:153``
     - drop_not
     - killed
     -
   * - M08
     - up_port
     - control
     - ``zf_up_port_table.sv:454``
     - zero_to_one
     - killed
     -
   * - M09
     - miss
     - control
     - ``zf_miss_wb.sv:474``
     - or_to_and
     - killed
     -
   * - M10
     - recomp
     - control
     - ``zf_recomp_job.sv:224``
     - one_to_zero
     - killed
     -
   * - M11
     - data_array
     - control
     - ``zf_data_array_bank.sv:92``
     - bitand_to_bitor
     - killed
     -
   * - M12
     - codec
     - control
     - ``zf_compressor.sv:121``
     - and_to_or
     - survived
     - killed by the new phase "random blocks, output held" of ``test-codec``
   * - M13
     - common
     - control
     - ``zf_clock_gate.sv:14``
     - bitor_to_bitand
     - killed
     -
   * - M14
     - tag_pipe
     - control
     - ``zf_tag_pipe.sv:405``
     - zero_to_one
     - survived
     - killed by the new case ``idle_rams_disabled`` of ``test-tag_pipe``
   * - M15
     - ctrl
     - control
     - ``zf_ctrl_seq.sv:36``
     - one_to_zero
     - time-out
     - killed by the new cycle watchdog of the control testbench and four of its cases
   * - M16
     - codec
     - data
     - ``zf_compressor.sv:228``
     - one_to_zero
     - killed
     -
   * - M17
     - common
     - data
     - ``zf_secded_dec.sv:46``
     - eq_to_ne
     - killed
     -
   * - M18
     - tag_pipe
     - data
     - ``zf_tag_pipe_write.sv:457``
     - one_to_zero
     - survived
     - killed by the new case ``dirty_victim_write_back`` of ``test-tag_pipe``
   * - M19
     - ctrl
     - data
     - ``zf_ctrl_apb.sv:76``
     - one_to_zero
     - killed
     -
   * - M20
     - alloc
     - data
     - ``zf_alloc_segs.sv:93``
     - ne_to_eq
     - killed
     -
   * - M21
     - mem_store
     - data
     - ``zf_mem_store_axi.sv:321``
     - and_to_or
     - survived
     - waived, see below
   * - M22
     - repl
     - data
     - ``zf_repl_search.sv:80``
     - zero_to_one
     - killed
     -
   * - M23
     - up_port
     - data
     - ``zf_up_port.sv:206``
     - lt_to_le
     - killed
     - new case, see below
   * - M24
     - miss
     - data
     - ``zf_miss_mshr.sv:269``
     - plus_to_minus
     - killed
     -
   * - M25
     - recomp
     - data
     - ``zf_recomp_job.sv:174``
     - zero_to_one
     - killed
     -
   * - M26
     - data_array
     - data
     - ``zf_data_array_bank.sv:107``
     - zero_to_one
     - killed
     -
   * - M27
     - codec
     - data
     - ``zf_compressor.sv:295``
     - minus_to_plus
     - killed
     -
   * - M28
     - common
     - data
     - ``zf_secded_dec.sv:51``
     - bitor_to_bitand
     - killed
     -
   * - M29
     - tag_pipe
     - data
     - ``zf_tag_pipe_write.sv:359``
     - zero_to_one
     - killed
     -
   * - M30
     - ctrl
     - data
     - ``zf_ctrl_errlog.sv:84``
     - one_to_zero
     - killed
     -

The run of ``make test-mutants`` within ``make ci`` on a clean clone, after
the new tests below and on the tree with the redesigned tag pipeline, killed
29 mutants and found M23 waived (30 passed, 0 failed). M21 was killed in
that run only by a case that the same run showed failing on the design, and
it is waived since. In the later run on the pipelined memory-side store that
case passes and M21 survives; the waiver now rests on reading the store, whose
write-response ready is always high (see the waiver table).
The lines of M03, M14, M18 and M29 had moved in that tree and were found by
their text.

The redesigns of the tag pipeline, the memory-side store and the
recompression controller then removed the lines of M03, M06, M10 and M25.
They were retired with the reason "line gone", and four rows were drawn in
their place, three of them in control logic to keep the table half control.

.. list-table:: Rows drawn after the retirements
   :header-rows: 1
   :widths: 7 11 9 31 14 10 18

   * - ID
     - Unit
     - Kind
     - Line at the draw
     - Operator
     - First run
     - Since
   * - M31
     - codec
     - control
     - ``zf_decompressor.sv:238``
     - bitor_to_bitand
     - killed
     -
   * - M32
     - common
     - control
     - ``zf_ram_sp.sv:39``
     - and_to_or
     - killed
     -
   * - M33
     - tag_pipe
     - control
     - ``zf_tag_pipe_write.sv:448``
     - one_to_zero
     - survived
     - killed by the new case ``hit_references_block`` of ``test-tag_pipe``
   * - M34
     - codec
     - data
     - ``zf_compressor.sv:317``
     - bitor_to_bitand
     - killed
     -

The survivors and how each was dealt with:

* M12. The compare stage of the compressor loads on ``advance ||
  capture_valid_q``, so a stall with the capture and compare stages both full
  overwrites the compare beat. No phase of the codec testbench held the
  output long enough while blocks streamed back to back. The new phase holds
  the output nine cycles in ten with no input gaps, and the mutant fails 308
  of its cases.
* M14. The link RAM of the tag pipeline is enabled on every cycle, which only
  idle power shows. The new case checks that from idle cycle 64 to idle cycle
  128 no tag, pointer or link RAM of the unit is enabled.
* M15. Control never reports initialization done, and the testbench waited
  without a cycle limit until the 120 s wall-clock limit of ``test-ctrl``.
  The testbench now ends a run after 200,000 cycles with a failed case.
* M18. A raw write hit does not write its tag row, so the block is never
  marked dirty. The new case write-hits a block, makes it the set-local victim
  and checks that its eviction opens a write-back.
* M21. The write-response register of the memory-side store loads on
  ``m_axi_bvalid || m_axi_bready``. The testbench never held the write
  response of the block-transfer interface, so no DRAM response waited behind
  one. The new case raises that ready one cycle in eight, and the mutant
  returns responses with wrong IDs and trips the handshake checker. The same
  case fails on the design as well, because a local write response that
  waits is replaced by a DRAM response that arrives meanwhile, so the case
  is a known failure. A kill by a known failure does not count, so M21 is
  waived until the case passes.
* M33. A read hit no longer sends its reference to the replacement engine.
  The new case reads a block it has just installed and checks that a
  reference with the block's tag ID reaches the replacement interface.
* M23. The mutant moves the variant U address limit of the upstream port by
  one. The line is elaborated in variant U only, and the unit testbench was
  built for variant C only, so the mutant survived and was waived. The
  testbench is now built and run for both variants, and the new case
  ``smt_size_range`` sends reads and writes just below, at and above
  ``SMT_SIZE``. It kills the mutant (``scripts/mutants.py run --unit
  up_port``: M08 and M23 killed, 2 passed, 0 failed), and the waiver is
  removed.

Later changes moved some rows. When a row's text moved to another statement
or went away, the row was retired and a new one drawn in the same unit with
the same kind: M07 and M13 (lines rewritten by the replacement engine's
records and the clock gate cell) gave M38 and M39, and M18 and M33 (text
that the tag pipeline's new issue stage moved to other statements) gave M40
and M41. M38 survived its first run, and the unit cases
``damaged_removal_refill_*`` now kill it. M12 survives again after the clock
gating of the codec, because its line now sits inside a block whose gate has
the same enable as the line's condition, so the fault cannot change the
registers. It is waived in ``dv/mutants/waivers.tsv``, the only waiver.

Layout, equivalence and gate-level checks
=========================================

The layout checks run on the 256 KiB build, 128 sets, of both variants. They
take the constraints of ``syn/zf_slice.sdc``, which ``make synth`` uses for
the full size, and one flow configuration, ``syn/pnr/config.mk``, which
holds nothing that depends on the number of sets. They run outside
continuous integration. The tools behind each target are listed in Team
tools, Steps.

.. list-table:: Layout, equivalence and gate-level targets
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it does
   * - ``make pnr``
     - lays out each variant at 128 sets block by block (see Layout) and
       reads the sign-off figures of every block. The target fails if a
       step fails, the block plan does not hold every cell, or a figure of
       any block misses. ``pnr-units-synth-c``, ``pnr-plan-c`` and
       ``pnr-blocks-c`` are its steps for variant C, and ``pnr-block-c
       PNR_BLOCK=<block>`` lays out and checks one block of the plan.
   * - ``make pnr-whole``
     - synthesizes each variant at 128 sets and lays it out in one piece,
       past the size that the flow handles here (see Layout).
   * - ``make equiv``
     - proves each unit of the 128-set netlist with the units kept equal to
       its RTL module, and the top as glue, one proof per unit
       (``equiv-units-c``, ``equiv-units-u``).
   * - ``make gate``
     - runs the synthesized netlist of each variant from unknown state
       through reset (``gate-reset-c``, ``gate-reset-u``), and runs one
       random case of the top-level harness on it (``gate-random-c``,
       ``gate-random-u``).

Every target ends with ``<area>: N passed, M failed`` and prints
``FAIL: <check>`` for a check that failed. A check whose tool, input or
report is missing fails.

Layout
------

The RAM wrappers place every array of more than 4,096 bits on the fakeram
and fakeregfile macros of the platform, which the configuration lists with
their LEF and Liberty files. The macros are placed with a halo of 2 um and
are tied into the power grid by the platform's macro grid. Both corners,
slow (WC) and fast (BC), read the macro models as well. The clock is the
constraints' 575 MHz (1,739 ps), and every input and output has a minimum
and a maximum delay.

The signal pins of the macros are short M4 stubs at one side edge, 24 nm in
front of the macro's own M4 supply rails, and each is reached by a via from
an M5 track. Two hooks keep these vias clear of the rails. After macro
placement, ``syn/pnr/macro_tracks.tcl`` shifts each macro by less than half
a track pitch, so that an M5 track lies just outside its pin edge and its
via overlaps the pins by 4 nm. Before detailed routing,
``syn/pnr/macro_pin_keepout.tcl`` puts an M5 obstruction of one wire width
on the next track inward, over the height of the macro. A via on that track
always breaks the spacing rules against the rails, and the router would
still take it in a crowded pin column.

At 128 sets the slice has some 640,000 cells in variant C and 920,000 in
variant U, far past the 40,000 cells up to which the requirements take a
block whole, so ``make pnr`` lays it out block by block. For each variant
it runs three steps:

#. ``pnr-units-synth-<variant>`` synthesizes the slice once, with every
   module of ``PNR_UNITS``, ``PNR_SUBUNITS`` and ``PNR_SUBUNITS_<variant>``
   kept in place as a module with the ports of its text.
#. ``pnr-plan-<variant>`` (``scripts/pnr_blocks.py``) splits that netlist
   into blocks, starting at ``zf_slice``. A kept module of up to
   ``PNR_LIMIT`` cells (40,000) is one block. A larger one is split into
   its kept children and its glue, the module without them, unless it is
   named in ``PNR_WHOLE`` or has no kept child, in which case it is laid
   out whole. The glue is written by Yosys (``expose -evert``): each pin of
   a child becomes a port of the glue, except the children's clock pins,
   which the clock tree of the whole would drive. A block whose netlist is
   the same as that of a block already planned is laid out once. The plan
   fails unless its blocks hold every cell of the slice.
#. ``pnr-blocks-<variant>`` lays out every block of the plan alone with the
   same configuration and constraints, largest first and ``PNR_JOBS`` at a
   time, and checks its figures.

The units of ``PNR_WHOLE`` (``zf_data_array``, ``zf_tag_pipe``, ``zf_miss``
and ``zf_up_port``) are laid out whole although they are past 40,000 cells,
because their glue would have tens of thousands of ports (the glue of the
data array 64,697, that of the tag pipeline 46,922), which no die edge of
a sensible size holds. Whole, they need no port between their sub-units,
and every path inside them is timed as one. Past 40,000 cells the
requirements allow a block to be split, so laying such a unit out whole is
the stricter choice. The top, the allocator, the replacement engine and in
variant U the downstream side and the memory-side store are split or laid
out whole by the limit. No reduced size is used.

``make pnr-whole`` lays out each variant in one piece from the flat
netlist. It is not a release check. A run of it from a clean checkout, on
8 cores, stopped in detailed routing of variant U with unrouted nets and
failed for variant C as well, and it was not run again on this version.

The constraints name ``clk``, ``rst_n`` and the sets of all inputs and
outputs, so a block's ports get the same budgets as the slice's: 20 % of
the period as the maximum and 5 % as the minimum delay. A block without a
clock port (a glue without registers) is timed port to port against a clock
of the same period, and a block without ``rst_n`` has no reset cut. Note
that a path from one block to another is timed in two parts, each against
its own budget, and the wires between blocks are not laid out, so the block
figures do not time such a path as a whole.

A block laid out alone can have thousands of ports on a small die. The
configuration places the pins on M4 to M7 with one free track between pins.
Where a block's ports need more die edge than its cells give at 40 %
utilization, the plan sizes a square die by the ports (``ZF_DIE_SIDE``),
so that they fill at most 60 % of the places on the edge.

Three settings of the configuration apply to named blocks only. The clock
trees of ``zf_miss`` and ``zf_data_array`` are built with a skew bound of
70 ps (``ZF_BOUNDED_SKEW_BLOCKS``). Left free, the tree builder clocked
their RAM macros far ahead of their registers and reached the registers
only some 500 ps after the clock port, which cost the setup of every path
into a macro and of every output, and put long hold buffer chains on the
inputs. The repairs of ``zf_tag_pipe`` keep a setup margin of 100 ps
(``SETUP_SLACK_MARGIN``), so that the hold repair of its data port inputs
does not buffer the input nets that the decompressor's long paths share.
Both make the repair stricter, and neither changes a constraint.

The constraints cut the paths from ``rst_n`` for synthesis and placement,
because the reset has no buffer tree before placement builds one. A hook
before the clock tree (``syn/pnr/time_reset.tcl``) takes the cut back, so
the reset is timed and repaired with the other inputs from the clock tree
on. The constraints hold no other exception.

A hook after the final report (``syn/pnr/signoff.tcl``) writes the figures
that ``scripts/pnr_report.py`` checks:

.. list-table:: Layout pass criteria
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Pass
   * - Unrouted signal nets
     - 0 (a net with two or more pins and no wire)
   * - Router DRC violations
     - 0 (``detailedroute__route__drc_errors`` of the route step)
   * - Worst setup and hold slack, WC and BC
     - 0 ps or more, and no failing end
   * - Constraint warnings
     - none (a port without a minimum or maximum delay, or an untimed end)

The script also fails on a missing report and on a line that it cannot
read.

Equivalence
-----------

The equivalence check runs unit by unit on the 128-set netlist with the
units kept (``pnr-units-synth-<variant>``). For each unit the reference is
the unit's own RTL module at 128 sets, read by the synthesis tool and
written without optimization, and the candidate is the unit's module in the
netlist. The top is checked as glue: the reference is the RTL of
``zf_slice`` with every unit as a black box, and the candidate is a copy of
the netlist with the units' modules taken out, so both sides hold the same
black boxes. The check names the one clock, ``clk``, and the synchronous
reset, held low for two cycles, compares the macros at their pins and lets
an x of the reference take any value in the netlist. Each proof has its own
wall-clock budget (``EQUIV_UNIT_WALL``, 1,200 s by default). Only a proof
passes: a difference, a time-out or a refused input fails that unit under
its own name (``FAIL: equiv_c_zf_alloc``).

``make equiv-flat-c`` proves the whole routed netlist in one run
(``EQUIV_NETLIST=synth`` the flat synthesized one), and ``make
equiv-unit-c PNR_UNIT=<unit>`` proves a routed unit equal to the unit's
module in the netlist that it was laid out from. With the proof of that
module against the RTL, this ties a routed unit to the RTL.

Gate level
----------

``dv/gate/zf_gate_reset_tb.sv`` starts the netlist with every register and
macro word unknown, holds reset for 16 cycles with idle inputs and then
checks on each of 1,500 cycles that the interrupt and every AXI and APB
valid, ready and response output is 0 or 1. The 1,500 cycles cover the set
sweep that ends in INIT_DONE.

``dv/gate/zf_gate.cpp`` drives the netlist through the top-level harness.
After the enable sequence it sends 600 reads and sector writes, with random
data and strobes, to 48 blocks in each of four sets, three times the 16
ways of a set. The scoreboard checks every response, and the case requires
read or write misses, write-backs and checked reads and writes.

Last runs
---------

The layout runs below were made with ``make pnr`` on the configuration of
this version, both variants at once (``PNR_VARIANTS=c`` and
``PNR_VARIANTS=u`` in two make calls, each with ``PNR_JOBS=2``,
``PNR_CORES=2`` and ``PNR_THREADS=3``) on a machine of 8 cores. Variant C
took 66 minutes and variant U 71. Synthesis with the units kept gave
640,500 cells (123,123 registers) in variant C and 911,239 cells (181,272
registers) in variant U. The RTL of that run differs from this version only
in the miss engine, so ``zf_miss`` alone was laid out again in both
variants on this RTL, after the units were synthesized again and the blocks
planned again (``make pnr-units-synth-<variant> pnr-plan-<variant>`` and
``make pnr-blocks-<variant> PNR_BLOCKS=zf_miss``, 7.8 minutes in variant C
and 13.3 in variant U on 2 cores). Its rows below are from that run, whose
RTL differs from this version only by a lint pragma and a comment. The
other blocks were not laid out again, and their rows are from the earlier
synthesis of the unchanged units, which is not repeatable to the cell.

Every block of both variants routed with no unrouted net, no router DRC
violation and no constraint warning. A worst setup slack of +0.0 ps at WC is
the input of a clock-gate latch that borrows time, which meets; those blocks
have no failing end. Three blocks miss setup, and one of them hold: the
data array in both variants and the tag pipeline in variant C, so ``make
pnr`` fails (44 of 47 blocks pass). Their causes are in the known-issues
list. A block's cells are those of the plan, and its ports are port bits.

.. list-table:: Blocks of variant C at 128 sets (make pnr)
   :header-rows: 1
   :widths: 30 8 10 7 8 9 10 8 10 8

   * - Block
     - Kind
     - Cells
     - Macros
     - Ports
     - Result
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``zf_slice_glue``
     - glue
     - 11,501
     - 0
     - 22,989
     - passes
     - +632.2
     - +173.9
     - +741.0
     - +173.9
   * - ``zf_alloc_glue``
     - glue
     - 736
     - 0
     - 1,494
     - passes
     - +643.5
     - +74.5
     - +843.2
     - +45.3
   * - ``zf_alloc_errlog``
     - whole
     - 854
     - 0
     - 194
     - passes
     - +463.6
     - +50.5
     - +520.6
     - +35.9
   * - ``zf_alloc_fence``
     - whole
     - 6,049
     - 0
     - 92
     - passes
     - +464.6
     - +8.0
     - +548.7
     - +40.3
   * - ``zf_alloc_nodes_glue``
     - glue
     - 126
     - 0
     - 171
     - passes
     - +386.8
     - +58.7
     - +456.0
     - +35.1
   * - ``zf_alloc_stack__0fb36f2e``
     - whole
     - 12,771
     - 0
     - 33
     - passes
     - +155.7
     - +65.7
     - +508.5
     - +33.8
   * - ``zf_alloc_stack__0fb36f2e_1``
     - whole
     - 12,862
     - 0
     - 33
     - passes
     - +204.5
     - +66.1
     - +514.5
     - +34.3
   * - ``zf_alloc_stack__0fb36f2e_2``
     - whole
     - 12,752
     - 0
     - 33
     - passes
     - +107.1
     - +65.5
     - +500.8
     - +33.8
   * - ``zf_alloc_stack__0fb36f2e_3``
     - whole
     - 12,798
     - 0
     - 33
     - passes
     - +185.1
     - +48.8
     - +519.1
     - +34.4
   * - ``zf_alloc_resv``
     - whole
     - 494
     - 0
     - 209
     - passes
     - +701.4
     - +41.9
     - +874.9
     - +41.9
   * - ``zf_alloc_segs``
     - whole
     - 14,228
     - 32
     - 123
     - passes
     - +97.9
     - +51.1
     - +412.9
     - +15.6
   * - ``zf_ctrl``
     - whole
     - 12,917
     - 0
     - 4,133
     - passes
     - +164.4
     - +27.2
     - +374.9
     - +34.0
   * - ``zf_data_array``
     - whole
     - 93,898
     - 160
     - 2,881
     - fails
     - -68.0 (27 failing)
     - +32.1
     - +326.3
     - -2.1 (2 failing)
   * - ``zf_miss`` (laid out again)
     - whole
     - 102,883
     - 14
     - 3,727
     - passes
     - +0.0
     - +61.0
     - +302.7
     - +25.1
   * - ``zf_recomp``
     - whole
     - 35,361
     - 0
     - 1,577
     - passes
     - +389.8
     - +51.6
     - +476.2
     - +22.6
   * - ``zf_repl``
     - whole
     - 36,702
     - 88
     - 770
     - passes
     - +0.0
     - +55.2
     - +66.1
     - +16.7
   * - ``zf_slice_down``
     - whole
     - 3,275
     - 0
     - 1,872
     - passes
     - +633.9
     - +22.6
     - +841.7
     - +33.7
   * - ``zf_tag_pipe``
     - whole
     - 229,369
     - 92
     - 3,109
     - fails
     - -15.6 (5 failing)
     - +42.4
     - +345.1
     - +13.6
   * - ``zf_up_port``
     - whole
     - 56,435
     - 9
     - 2,540
     - passes
     - +0.0
     - +50.3
     - +262.6
     - +25.2

.. list-table:: Blocks of variant U at 128 sets (make pnr)
   :header-rows: 1
   :widths: 30 8 10 7 8 9 10 8 10 8

   * - Block
     - Kind
     - Cells
     - Macros
     - Ports
     - Result
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``zf_slice_glue``
     - glue
     - 11,500
     - 0
     - 22,989
     - passes
     - +618.2
     - +173.9
     - +797.7
     - +173.9
   * - ``zf_alloc_glue``
     - glue
     - 733
     - 0
     - 1,494
     - passes
     - +622.1
     - +70.9
     - +836.6
     - +47.0
   * - ``zf_alloc_errlog``
     - whole
     - 849
     - 0
     - 194
     - passes
     - +430.6
     - +52.6
     - +526.4
     - +36.0
   * - ``zf_alloc_fence``
     - whole
     - 6,081
     - 0
     - 92
     - passes
     - +487.2
     - +9.0
     - +542.9
     - +35.1
   * - ``zf_alloc_nodes_glue``
     - glue
     - 125
     - 0
     - 171
     - passes
     - +385.9
     - +58.7
     - +454.2
     - +34.7
   * - ``zf_alloc_stack__0fb36f2e``
     - whole
     - 12,787
     - 0
     - 33
     - passes
     - +111.6
     - +64.7
     - +505.9
     - +34.0
   * - ``zf_alloc_stack__0fb36f2e_1``
     - whole
     - 12,845
     - 0
     - 33
     - passes
     - +90.9
     - +59.1
     - +495.5
     - +33.9
   * - ``zf_alloc_stack__0fb36f2e_2``
     - whole
     - 12,828
     - 0
     - 33
     - passes
     - +187.4
     - +56.0
     - +509.5
     - +33.7
   * - ``zf_alloc_stack__0fb36f2e_3``
     - whole
     - 12,830
     - 0
     - 33
     - passes
     - +59.3
     - +53.4
     - +478.9
     - +34.2
   * - ``zf_alloc_resv``
     - whole
     - 496
     - 0
     - 209
     - passes
     - +757.8
     - +39.9
     - +906.7
     - +41.7
   * - ``zf_alloc_segs``
     - whole
     - 14,065
     - 32
     - 123
     - passes
     - +104.1
     - +58.8
     - +392.1
     - +14.3
   * - ``zf_ctrl``
     - whole
     - 14,432
     - 0
     - 4,133
     - passes
     - +185.2
     - +25.8
     - +369.2
     - +32.6
   * - ``zf_data_array``
     - whole
     - 92,946
     - 160
     - 2,881
     - fails
     - -30.0 (45 failing)
     - +52.7
     - +304.7
     - +14.6
   * - ``zf_miss`` (laid out again)
     - whole
     - 146,371
     - 24
     - 3,727
     - passes
     - +0.0
     - +68.2
     - +264.1
     - +29.6
   * - ``zf_recomp``
     - whole
     - 35,261
     - 0
     - 1,577
     - passes
     - +365.1
     - +45.7
     - +466.2
     - +29.0
   * - ``zf_repl``
     - whole
     - 37,059
     - 88
     - 770
     - passes
     - +0.0
     - +46.5
     - +51.3
     - +17.4
   * - ``zf_slice_down_glue``
     - glue
     - 1,918
     - 0
     - 3,742
     - passes
     - +935.8
     - +83.3
     - +989.0
     - +47.5
   * - ``zf_mem_store_glue``
     - glue
     - 8,468
     - 0
     - 13,388
     - passes
     - +245.4
     - +35.9
     - +738.3
     - +31.1
   * - ``zf_mem_store_axi``
     - whole
     - 38,262
     - 0
     - 3,175
     - passes
     - +117.7
     - +15.1
     - +423.5
     - +26.5
   * - ``zf_mem_store_clear``
     - whole
     - 3,357
     - 0
     - 213
     - passes
     - +547.0
     - +37.0
     - +807.1
     - +36.1
   * - ``zf_mem_store_events``
     - whole
     - 4,298
     - 0
     - 655
     - passes
     - +720.7
     - +18.4
     - +1047.5
     - +31.1
   * - ``zf_mem_store_heapq``
     - whole
     - 17,088
     - 0
     - 432
     - passes
     - +88.4
     - +16.4
     - +573.3
     - +31.4
   * - ``zf_mem_store_mdcache``
     - whole
     - 26,843
     - 5
     - 1,180
     - passes
     - +561.8
     - +36.8
     - +999.7
     - +19.5
   * - ``zf_mem_store_pipe``
     - whole
     - 52,846
     - 0
     - 3,047
     - passes
     - +0.0
     - +41.6
     - +132.4
     - +24.9
   * - ``zf_mem_store_runs``
     - whole
     - 15,924
     - 0
     - 1,201
     - passes
     - +261.1
     - +35.9
     - +801.4
     - +27.3
   * - ``zf_mem_store_slots``
     - whole
     - 62,601
     - 0
     - 1,622
     - passes
     - +485.2
     - +32.3
     - +925.1
     - +27.6
   * - ``zf_tag_pipe``
     - whole
     - 226,953
     - 92
     - 3,109
     - passes
     - +0.0
     - +50.5
     - +349.3
     - +21.1
   * - ``zf_up_port``
     - whole
     - 56,900
     - 9
     - 2,540
     - passes
     - +36.2
     - +33.2
     - +380.5
     - +24.1

The equivalence runs below were made on an earlier netlist with the units
kept, before the last timing changes, and were not run again on this
version.

.. list-table:: Equivalence of variant C unit by unit (``equiv-units-c``)
   :header-rows: 1
   :widths: 24 20 56

   * - Module
     - Result
     - Figures
   * - ``zf_ctrl``
     - proved
     - 48 s, without a reset named (an earlier form of the job)
   * - ``zf_recomp``
     - proved
     - 184 s, without a reset named (an earlier form of the job)
   * - ``zf_repl``
     - proved
     - 285 s, without a reset named (an earlier form of the job)
   * - ``zf_slice_down``
     - proved
     - 102 s
   * - ``zf_alloc``
     - no answer
     - 1,201 s of a 1,200 s budget (596 s of 600 s without a reset
       named, where no relation between the registers was found)
   * - ``zf_miss``
     - proved
     - 975 s of a 1,200 s budget (with 600 s the proof ended with no
       answer)
   * - ``zf_data_array``
     - proved
     - 600 s of a 1,200 s budget (with 600 s the proof ended with no
       answer and 12,430 compare points not decided)
   * - ``zf_tag_pipe``
     - no answer
     - 601 s of a 600 s budget
   * - ``zf_up_port``
     - proved
     - 361 s
   * - ``zf_slice``
     - proved
     - 42 s, the top as glue with the nine units as black boxes

``equiv-units-u`` was not run, so no unit of variant U is proved.

The gate-level runs below were made on the flat 128-set netlists of an
earlier version, before the last timing changes, and were not run again.

.. list-table:: Gate-level runs on the synthesized 128-set netlists
   :header-rows: 1
   :widths: 22 12 66

   * - Check
     - Result
     - Figures
   * - ``gate-reset-c``
     - passes
     - 25,500 checks on the 1,500 cycles after reset, none unknown
   * - ``gate-reset-u``
     - passes
     - 25,500 checks on the 1,500 cycles after reset, none unknown
   * - ``gate-random-c``
     - passes
     - seed 1: 285 writes and 315 reads checked, 150 read misses, 133
       write misses and 109 write-backs in 3,747 cycles, 7.7 s of simulation
   * - ``gate-random-u``
     - passes
     - seed 1: 285 writes and 315 reads checked, 176 read misses, 151
       write misses and 91 write-backs in 21,403 cycles, 258 s of simulation

Continuous integration
======================

``.ci/run`` installs the packages the build uses (the compiler cache among
them), checks that the tools are installed and runs ``make ci`` with one job
slot per core. Every check of the run is a make rule of its own, called a
step: each test target, the coverage report, the codec and slice proofs, the
two lint runs, every elaboration build, every simulator testbench and the
planted faults, and also the four builds of the top-level suite: variants C
and U with coverage, which ``test-top`` and ``test-top-smoke`` share, and
both variants without coverage for the traffic cases and the idle-state
cases.
``coverage-report`` reads the counts of the suite's own run and waits for
``test-top``. One make process schedules all steps through its jobserver, and every
make below a step takes its slots from the same pool. Inside a step the work
is split the same way. ``scripts/run_cases.sh`` writes one make rule per case
of the top-level suite, ``scripts/mutants.py run`` writes one per planted
fault, and a make call below the step runs them. No script takes slots from
the jobserver by hand.

A step runs through ``scripts/run_step.sh``, which calls one make target
under a wall-clock limit, writes its output to ``build/ci/<target>.log`` and
notes its exit code, wall-clock and CPU time. The script always succeeds, so
a failed step never stops the others. When every step has ended,
``scripts/run_tests.sh -r`` prints the logs in a fixed order, adds up the
result lines, counts the cases of ``dv/known_failures.txt`` apart and ends
with the start and end of every step, its wall-clock and CPU time and the
line ``total: N passed, M failed``. An elaboration build and
``formal-codec`` print no result line, so the exit code of each counts as one
passed or failed check. ``formal-slice`` prints a ``FAIL:`` line for every
proof that did not pass, so a proof named in ``dv/known_failures.txt`` counts
as a known failure like a test case. A shared build
counts only when it failed. You can run a subset the same way, for example
``make ci CI_BUILDS= CI_TARGETS="test-regs test-model"``.

Make starts the steps in a fixed order as slots come free, the four builds
of the suite first, variant U without coverage ahead, because it leads to
``u_dram_traffic``. Then come the suite, the coverage report and the slice
proofs, whose longest proofs run for half an hour. The other builds of the
slice (``test-top-full`` and ``test-top-sim``) wait for the four, and the
planted faults wait for the unit tests, so that the copies find
the unchanged files of every testbench in the compiler cache. The suite runs
the cases of ``TOP_TESTS_FIRST`` first, longest first. ``c_dram_traffic`` and
``u_dram_traffic`` start together, and only the comparison at the end of
``u_dram_traffic`` waits, for at most 1,200 s, until ``c_dram_traffic`` has
written its reference figure. The suite deletes the figure of an earlier run
before it starts, and the figure is written under another name and then
renamed, so the comparison never reads a stale or partly written one. The
planted faults run at most ``MUTANTS_JOBS`` at once (half the slots), because
each fault's testbench build runs a parallel compile of its own. For the same
reason the lint runs, which start their builds on their own, run one build
at a time in their one slot during CI.

Limits
------

Every case, fault, step and the run as a whole has a wall-clock limit. A
limit sends TERM and, when that is not enough, KILL 10 to 120 s later. A
case, fault or step that reaches its limit fails under its own name as timed
out. When the run limit is reached, every step still running is stopped and
fails as stopped from outside, and the run lists these steps before the
report. A nested ``timeout`` starts a process group of its own, so the step
script also finds the processes of a stopped step by a marker in their
environment and stops them.

.. list-table:: Wall-clock limits
   :header-rows: 1
   :widths: 50 15 35

   * - Scope
     - Limit (s)
     - Variable
   * - One case of the top-level suite
     - 600
     - ``TOP_TESTS_TIMEOUT``
   * - ``c_dram_traffic`` and ``u_dram_traffic``, each
     - 1,500
     - ``TOP_TESTS_LIMITS``
   * - The build and the test of one planted fault, each
     - 1,200
     - ``MUTANTS_TIMEOUT``
   * - A step without a limit of its own
     - 900
     - ``CI_STEP_LIMIT``
   * - ``test-top``
     - 3,300
     - ``CI_LIMITS``
   * - ``test-top-full``, ``test-mutants``
     - 2,400
     - ``CI_LIMITS``
   * - Each of the four builds of the suite
     - 2,400
     - ``CI_LIMITS``
   * - ``test-top-sim``
     - 1,500
     - ``CI_LIMITS``
   * - ``lint-verilator``
     - 1,200
     - ``CI_LIMITS``
   * - ``formal-slice``, ``formal-codec``
     - 3,000 and 1,800
     - ``CI_LIMITS``
   * - One slice invariant proof
     - 3,600
     - ``SLICE_PROOF_LIMIT``
   * - ``make ci`` as a whole
     - 4,800
     - ``CI_LIMIT``
   * - ``make ci`` within ``.ci/run``
     - 5,400
     -

Last run
--------

A run of ``.ci/run`` on a clean clone of the merged design with coverage and
the short proofs, on a machine that also ran two simulations of other work,
took 1,355 s from the first step to the last and 7,752 s of CPU time in its
steps. The longest chain was the variant U build with coverage (516 s) and
``test-top`` (814 s), in which ``u_dram_traffic`` took 799 s on the build
without coverage, started together with ``c_dram_traffic``. No step reached
its limit. The aim of ten minutes on 8 cores was not reached.

.. list-table:: Longest steps of the run of 1,355 s
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Start (s)
     - Wall-clock (s)
     - CPU (s)
   * - Variant U build with coverage
     - 0
     - 516
     - 420
   * - Variant U build without coverage
     - 0
     - 452
     - 364
   * - ``formal-slice`` (the ten short proofs)
     - 0
     - 458
     - 225
   * - ``test-top``
     - 530
     - 814
     - 2,163
   * - ``coverage-report``
     - 1,344
     - 11
     - 12
   * - ``test-top-full``
     - 533
     - 794
     - 633
   * - ``test-mutants``
     - 535
     - 560
     - 1,411
   * - ``lint-verilator``
     - 466
     - 339
     - 231

Two later runs of the next merges took 1,200 s and 1,109 s (7,509 and
7,787 CPU seconds), the last with 0 failed and 9 known failures. Earlier runs
without coverage and proofs took 1,186 s and 1,425 s on a clean clone. A run on a machine shared with other work, at a load average of about
20, took 2,934 s, and its disk ran full for some minutes, which failed four
builds.

Token loss in the earlier runner
--------------------------------

The CI of the earlier build did not finish within the runner's limit of two
hours. Its scripts took slots from the make jobserver themselves, by reading
one token at a time from the jobserver's named pipe with the shell's ``read``
and a time-out of one second, and two of them did so at once. Bash waits for
such a read in ``pselect`` and then reads from the blocking pipe. When one
token comes back while two scripts wait, both wake up, one takes the token
and the other blocks in the read past its time-out. When the next token
comes, the blocked read takes it, finds its time-out passed and returns the
time-out status with the token in its variable. The script took that as no
token, so the token was lost. Once every token was lost, the runner blocked
in its read for ever, and it did not report the steps that had finished
meanwhile. This was reproduced outside the project with eight shells that
wait 2 s for a token, one token given after 0.5 s and eight more after 3.5 s.
In one of three rounds two reads returned the time-out status with a token
in their variable, and those two tokens were gone from the pipe. A make process stopped by a
limit loses the tokens of its running jobs as well, so a step that reaches
its limit leaves the rest of the run with fewer slots. It cannot block the
run, because every make always keeps one slot of its own.
