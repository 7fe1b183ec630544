============
Known issues
============

Every unit of the slice is written, has a unit testbench, and runs at the top
level ``zf_slice`` in both variants. Victims carry their tag bits, blocks move
between pools on ticks and are recompressed at the top level, the tag pipeline
serves maintenance by address and for the whole slice, and the idle-power
target is met. Most cases of the top-level suite pass in both variants. What
remains is listed below, one line each, with the reason: what is not built,
which tests fail, which targets are missed and which weaknesses are known.
Test cases that fail on the design as it stands are also named in
``dv/known_failures.txt`` so that the test run lists them apart.

Not built yet
=============

* Clock gating covers the walker datapath registers of the tag pipeline and
  the bank access and write data registers of the data array. Other register
  groups are not gated.
* The upstream port's free-entry pick and its same-ID links are not yet
  registered (see Timing).
* Coverage and the slice invariant proofs have make targets (``make
  coverage``, ``make formal-slice``) but are not part of ``make ci``. The
  layout and equivalence runs are not written.
* The top-level harness builds under the team simulator for variant C only,
  without the back-door error cases, because the back door needs Verilator's
  symbol table.

Failing tests
=============

Variant C (``test-top``):

* ``c_miss_bandwidth_58``: 31.91 bytes per cycle against 32 (2,054 cycles
  for the middle half of the stream against 2,048). It measured 32.00 before
  the tag pipeline's issue stage moved to registered bank flags and the
  upstream port began to hold a new entry for its same-block link. Which of
  these costs the six cycles is not traced.
* ``c_read_hit_latency``: a compressed read hit takes 19 cycles against 18
  (12 + 6). Raw hits meet their target.
* ``c_set_local_victim_rotation``: 31 write-backs for 32 dirty blocks of one
  set evicted by 32 misses. The block at the head of the searched pool was
  never a set-local victim, and the tag pipeline now excludes it only while a
  victim search runs, but one block is still missed. Not traced further.
* ``c_mshr_target_order``: no growth install after a write to a recompressed
  block. The recompression commits, so either another block was committed or
  the write did not take the growth path. Not traced.
* ``c_flush_full_queues``: one read pushed after a whole-slice START is
  accepted while the operation runs, and no recompression is dropped in the
  case's window.
* ``c_chained_miss_bandwidth``: 13.65 bytes per cycle of fills into sets with
  full chains against 32. Only 16 to 19 of the 32 MSHRs are busy, because the
  tag pipeline takes about one install every 8.8 cycles into full chains.
* ``c_writeback_bandwidth``: 12.73 bytes per cycle of write-backs against 32.
* ``c_tick_backlog``: 25.08 bytes per cycle of fills against 32 with ticks
  queued behind each other.
* ``c_dram_traffic``: the case needed about 1,260 s on a loaded machine,
  past the runner's limit of 600 s, so it stays listed. On the last
  clean-clone run it passed in 197 s and reported 121.3 DRAM read bytes per
  upstream read (compression off, the reference of the traffic target).
* ``c_tag_entry_double_error`` and ``c_link_double_error_orphan``: kinds 2 and
  4 are logged with the block address instead of the set index in place. The
  rest of each case passes.
* ``c_data_error_masked_write``: a damaged word on a raw read hit gets SLVERR,
  but is neither logged nor counted, and no interrupt is raised.
* ``c_data_error_write_back``: a write-back discarded for a damaged word is
  logged as kind 8 but not counted in ``UNCORRECTABLE_ERRORS``.

Variant U (``test-top``):

* ``u_maint_by_address`` and ``u_whole_clean_compare``: the whole-slice clean
  never finishes. A probe showed every unit drained except the tag pipeline,
  where one hit slot stays busy after its job has ended. Which job leaks the
  slot is not traced. ``u_whole_clean_compare`` passed earlier in the day,
  before compressed hits reached the tag pipeline's data unit at the top
  level.
* ``u_random_large_footprint``: 356 recompressions started against 354
  committed and 1 aborted once the slice is quiet, so one job is lost or not
  counted. Variant C passes the same case.
* ``u_heap_high_run_base``: runs past its limit of 400,000 cycles, and the
  decoded DRAM image then lacks blocks. It passed on a build earlier in the
  day. Not traced.
* ``u_mshr_taken_twice``: the case reads blocks that were never written, and
  in variant U such blocks move no data, so 31 fills never wait downstream at
  once. The memory-side store also takes at most 16 requests at a time. The
  case needs written blocks in variant U.
* ``u_flush_full_queues``: 32 fills outstanding are never reached, for the
  same reason.
* ``u_miss_bandwidth_58``: 24.09 bytes per cycle against 32, 9.49 at 200
  cycles. Each fill waits for an SMT line read before its block read, and the
  figures fit 32 MSHRs that each wait about two DRAM round trips.
* ``u_chained_miss_bandwidth``: 13.82 bytes per cycle of fills into sets with
  full chains against 32, about the rate of variant C.
* ``u_write_stream_bandwidth``: 8.26 bytes per cycle of write-backs against 32.
* ``u_tick_backlog``: 23.96 bytes per cycle of fills against 32 with ticks
  queued behind each other.
* ``u_dram_traffic``: stops in its warm-up on two handshake assertions: the
  memory-side store's block-transfer read data changes while it waits, and the
  fill decompressor's command changes before it is taken. It also needs the
  variant C reference, see ``c_dram_traffic``.
* Four double-bit error cases fail as in variant C
  (``u_tag_entry_double_error``, ``u_link_double_error_orphan``,
  ``u_data_error_masked_write``, ``u_data_error_write_back``).

Unit tests:

* ``stream_victims_rate`` (``test-repl``): a tick, an insert and a victim take
  4.14 cycles against one miss every 4 cycles. Each pool head's look-ahead
  refills with one read in flight.

Proofs (``make formal-slice``, not in ``make ci``):

* ``tag_write_one_tag_install`` and ``tag_write_one_tag_other`` (one tag per
  block) ran past 50 minutes without an answer, and ``tag_write_miss_walked``
  and ``tag_write_miss_not_walked`` were stopped after 44 minutes without one.
  The target therefore fails.

Targets
=======

* DRAM traffic of variant U: not measured on the RTL (see ``u_dram_traffic``).
  The variant C reference is 121.3 DRAM read bytes per upstream read. The
  transaction model gives a ratio of 0.960 against at most 0.7 (``make
  traffic-estimate``), because floats, random data and ascending integers
  stay raw under the word code and most SMT lookups miss the metadata cache.
  The Target workloads document gives the breakdown.
* Compressed-hit latency: 19 cycles against 18 (``c_read_hit_latency``).
* Decompression share: ``test-top-full`` reports 0 at 1,024 sets on the
  1 MiB working set. The working set fits the array, so the measured window
  has no miss, no tick moves a block and nothing is recompressed. The figure
  meets the target but says little about the recompression policy.
* Miss bandwidth: variant C meets 32 bytes per cycle into empty sets only to
  within 0.3 % (``c_miss_bandwidth_58``), variant U reaches 24.09. Into sets
  with full chains 13.65 in variant C.
* Write-back bandwidth: 12.73 bytes per cycle in variant C and 8.26 in variant
  U against 32.
* Replacement engine rate: 4.14 cycles per miss against 4 in its unit
  testbench.
* Clock: the full-size slice misses 575 MHz at the slow corner in both
  variants (see Timing). Two attempts were made: the first synthesis run, and
  the pipelining of the replay queue, the walker, the issue stage and the
  upstream port's same-block compare.
* CI time: ``make ci`` on a clean clone took 2,602 s (43 minutes) on 8 cores
  against the aim of ten. ``test-top`` took 2,502 s of it: 13 minutes for the
  two builds, then 30 minutes for cases whose own times add up to 1,808 s,
  so the case runner ran them nearly one at a time instead of eight. The make
  jobserver reported a lost token at the end of the run, which points at the
  shared jobserver that the case runner draws from. ``u_dram_traffic`` alone
  runs 600 s to its time-out after the 197 s of ``c_dram_traffic``.

Timing
======

``make synth`` now runs at the default register-array limit of 4,096 bits in
both variants, because queues above it keep their entries in RAM banks behind
the wrapper. The layout estimate of the synthesis tool, with buffers counted,
gives a worst slack of -556 ps in variant C and -532 ps in variant U. In both
variants the worst path runs from the tag pipeline's write-stage operation
register through about 55 cells of write-stage decisions into the completion
queue.

.. list-table:: Ideal-wire slacks before buffering
   :header-rows: 1

   * - Path
     - Slack, C (ps)
     - Slack, U (ps)
   * - Tag pipeline walker into the pointer RAM address
     - -1,181
     - -1,064
   * - Tag pipeline write-stage set bank through the issue stage into the
       pointer RAM address
     - -1,545
     - -1,418
   * - Tag pipeline write stage into the queues
     - -1,195
     - -1,117
   * - Tag pipeline write-stage park into the walker registers
     - -1,074
     - -881
   * - Upstream port registered same-block compare into the hold
     - -348
     - -507
   * - Upstream port inputs into the request table
     - -351
     - -269

The pointer RAM address paths end on a 48-pin net that costs about 1.7 ns
before buffering, so most of their slack is fan-out. The replacement engine's
paths were not re-timed after its changes. Hold was not timed.

Weaknesses
==========

* Synthesis lint: ``make elab`` passes with 69 same-edge race warnings, all
  in the enable cones of the two new clock gates. The gate latches its enable
  while the clock is high, and the unit tests pass in both simulators, but
  the warnings stand.
* Tag pipeline: a by-address maintenance step on a busy block or a pending
  victim retries at once, so it cycles through the pipeline until the block
  is free. A whole-slice step on a set with n dirty blocks takes n + 1 passes.
* Tag pipeline: the registered bank flags keep a bank blocked one cycle more
  after an operation without a RAM write, or after its walker frees.
* Tag pipeline: a data-error drop flags only the beats sent after the damaged
  segment arrives.
* Tag pipeline: stored tag entries put the tag bits at the top of the word,
  while the Slice specification's Tag entry table puts them at bit 0. The
  order is not visible at the ports.
* Replacement engine: a double-bit error in the stored tag bits sends the
  victim out with wrong bits. The write stage drops it, so the block leaves
  the pools, and a later set-local eviction of it relinks stale neighbours.
  The per-cycle error count is 3 bits wide and can overflow when several
  reads carry errors in one cycle. The tag-bit RAM adds about 1.2 Mbit at
  full size.
* Miss engine: ``query_resp_ready`` stays in the tag-miss interface, held
  high and asserted so. The engine sends a fill request every 2 to 3 cycles
  and hands installs to the tag pipeline one at a time.
* Memory-side store: one dirty victim metadata line is held at a time for
  write-back, and at most one line miss is open per metadata set.
* Upstream port: with one table entry left, an AR and AW pair can wait up to
  16 cycles so that both are taken together.
* Planted faults: one survivor is waived. M23 (variant U address range of the
  upstream port) survives because the upstream port testbench builds variant
  C only.
* Style: ``zf_mem_store_pipe`` is about 860 lines, of which about 290 are
  logic.
* The back-door error injector finds RAMs by fragments of their instance
  names, so renaming an instance makes those cases fail with the list of RAMs
  printed.

Stated limitations
==================

* A double-bit error in a tag entry, or a link pointer that cuts a chain, can
  make a later read return the older DRAM copy with OKAY. The event is logged
  and raises the interrupt.
* A write-back that contains a damaged word is not written, so DRAM keeps the
  block's older value. The event is logged as kind 8.
* A poisoned word (check bits 0 and 1 inverted) that takes one more error in
  a check bit can decode as a wrong single-bit correction.
* The codec round trip is proved only on reduced block spaces (depth 35),
  because the full 1,024-bit block did not close in 15 minutes. Sizes are
  proved over every block (depth 20). The full block is covered by simulation.
* The slice invariant proofs run at 8 sets. Segment ownership is a bounded
  proof of depth 7 with the fence and staging ring cut to 4 entries, and the
  write-stage proofs take one step from any state under the assumptions the
  test plan lists.
* The message ordering model is checked in six configurations, none with every
  feature at once, and neither model has a liveness check.
* Unit testbenches run at 128 sets. The full size is covered by lint, by the
  decompression share run of ``test-top-full`` and by synthesis.
