============
Known issues
============

Every unit of the slice is written, has a unit testbench, and runs at the top
level ``zf_slice`` in both variants. Most cases of the top-level suite pass in
both variants, among them every maintenance, ordering, latency, store-answer
and idle-power case. What remains is listed below, one line each, with the
reason: what is not built, which tests fail, which targets are missed and
which weaknesses are known. Test cases and proofs that fail on the design as
it stands are also named in ``dv/known_failures.txt`` so that the test run
lists them apart.

Not built yet
=============

* Layout: at 128 sets the slice has 563,148 cells in variant C and 739,760
  in variant U, past the 40,000 cells up to which the requirements ask for a
  whole-block layout. The whole-slice layout of variant C (``make pnr``) was
  stopped by the machine's memory limit in global placement after 49
  minutes, and variant U was not laid out. Unit by unit (``make
  pnr-units-c``, from the same configuration and constraints),
  ``zf_slice_down``, ``zf_ctrl`` and ``zf_recomp`` pass every sign-off check
  at both corners; ``zf_repl`` missed 575 MHz by 720 ps after the clock tree
  and its routing still had 2,136 violations when it was stopped; the
  upstream port, allocator, miss engine, data array and tag pipeline are past
  40,000 cells each and were not laid out. These runs were made on the RTL
  before the pipelining of the last round (see the test plan, Layout,
  equivalence and gate-level checks).
* Equivalence: ``make equiv`` gave no answer within its hour on the 128-set
  netlist, flat or with the units kept. The three routed units are proved
  equal only to their synthesized modules.
* The top-level harness builds under the team simulator from the same
  sources as the Verilator build, but the back door for planted double-bit
  errors needs Verilator's symbol table. In the simulator build the error
  cases are registered and fail at once, and ``test-top-sim`` runs the seven
  basic cases only.
* Proofs not written: membership of every valid tag in exactly one pool or
  the pending table (and with it the generation wrap), at most one
  write-back and one MSHR per block in the miss engine, and the upstream
  port's ordering and answer bound. The MSHR file takes any open without a
  check of its own, so uniqueness rests on the tag pipeline asking the miss
  engine first and passing one operation per set at a time, and a proof
  needs the two units together.
* Segment ownership in the allocator is a bounded proof of depth 7 at the
  proof size (``alloc_own``, about 21 minutes), which runs only in ``make
  formal-slice``. Induction did not decide in two attempts (a 3-deep step
  still running after 12 minutes, PDR with 14 of 85 properties after 29
  minutes). The cross-unit half is proved on the tag write stage with the
  allocator's grant rule, the pointer reads and the recompression commit's
  old pointers taken as assumptions; no proof runs the two units together.
  The codec's two round-trip proofs (about 1,050 s each) run only in ``make
  formal-codec``.

Failing tests
=============

Variant C (``test-top``):

* ``c_writeback_bandwidth``: 24.55 bytes per cycle of write-backs against
  32. Write-back opens now wait for a slot in a queue of four, and refused
  opens fell from 1,527 to 959 of 7,714. Port D waits for a bank held by
  port B in 22 % of its commands, because installs take the segments and so
  the banks that write-backs have just freed, so reading a victim takes
  about 4.9 cycles. Every MSHR free wakes every lookup that waits for an
  MSHR, so 6,008 of 14,200 opens in this case are refused and each costs a
  tag pipeline pass.
* ``c_chained_miss_bandwidth``: 29.44 bytes per cycle of fills into sets
  with full chains against 32. A lookup refused for want of an MSHR now
  ticks the pools once (``c_ticks_per_primary_miss`` passes). A fill MSHR
  lives 128 cycles on average, of which 98 are the wait for fill data while
  the read data channel is saturated, and no open was refused while an MSHR
  was free. In the cycles with fewer than 16 fills out, 7.8 MSHRs are free
  and 11.1 wait for install answers: installs into full chains take 10.6
  cycles in the tag pipeline, and refused lookups come back late because
  every MSHR free wakes every waiting lookup. The case counts from the first
  request to the end of the drain, so start and end latency alone cap it
  near 31.7.
* ``c_tick_backlog``: 31.74 bytes per cycle of fills against 32 with ticks
  queued, for the same reasons; its window caps it near 31.9.
* ``c_fills_in_flight``: with 64 requests in flight on
  the DRAM traffic workload, the design makes 11,695 fills and the
  transaction model, fed in the design's handshake order, 11,749. The case
  asks for equality; the 0.5 % residue is not traced. Fed in push order the
  model made 8.7 % fewer fills, because the harness's read and write queues
  let writes be accepted thousands of requests ahead of earlier reads, which
  splits the two requests of a sector pair; that was the cause of the
  listed 8.5 % excess.

* ``c_fills_against_model`` (run by name only, about 35 minutes, so
  ``test-top`` leaves it out): with one request at a time the design and
  the model fetch the same blocks on the write pass and the first 8,895
  requests of the stream, and 12 of the 49,152 requests differ (27,152
  fills against 27,148), the first at request 41,663, where the model had
  evicted the block and the design had not. The difference is not traced.

Variant U (``test-top``):

* ``u_miss_bandwidth_58``: 29.98 bytes per cycle against 32. The case's
  256 SMT lines do not fit the 128-line metadata cache, so every line is
  read once from DRAM, and the SMT line reads take one downstream read beat
  in every 17. That bounds the block data to about 30.1 bytes per cycle,
  which the case nearly reaches (30.12 in the store's own trial, 29.98 in
  the clean-clone run, 29.53 before the store's write path and timing
  changes).
* ``u_write_stream_bandwidth``: 8.62 bytes per cycle of write-backs against
  32. Write-backs in eviction order miss the metadata cache nearly every
  time. While a request waits, the store's request ready is low in 85 % of
  the cycles: the operation queue is full in 50 % of them (about 5 of its 16
  entries wait on line misses) and every write data slot is taken in 36 %,
  and the line writer is busy about half the time. With metadata hits the
  store takes one raw write-back every 4.00 cycles (``make test-mem_store``,
  ``metadata_write_rate``).
* ``u_chained_miss_bandwidth``: 19.72 bytes per cycle against 32, and
  ``u_tick_backlog``: 28.76, for the reasons given for variant C, and
  because a block read waits for the store's metadata lookup.
* ``u_dram_traffic``: the DRAM traffic target is missed (see Targets). The
  case runs to its end, the closing whole-slice clean completes and every
  block decodes through the SMT.

Targets
=======

* DRAM traffic of variant U: 0.958 of variant C without compression
  against at most 0.7 (``make test-top``, ``c_dram_traffic`` and
  ``u_dram_traffic``, 128 sets; 121.0 and 115.9 DRAM read bytes per
  upstream read in the clean-clone run). Two attempts were made: the SMT line
  prefetch and overlapped metadata misses, and then a study of the metadata
  cache on the transaction model's lookups. A layout of eight 32-bit entries
  per line would cut line reads by about 8 % (about 0.936), a cache of 1,024
  entries by 8 to 11 %, and a directory of all-zero lines by 13.7 % at 128
  sets but 0.4 % at full size. Block data alone is 0.700 to 0.705 of the
  reference, so even with no SMT bytes at all the target would not be met:
  it needs the data itself to compress better on this workload. The
  transaction model gives 0.956 at the same size (``make
  traffic-estimate``).
* Miss bandwidth of variant U into empty sets, into sets with full chains,
  with ticks queued, and write-back bandwidth in both variants: see Failing
  tests.
* Clock: the full-size slice misses 575 MHz at the slow corner in both
  variants (see Timing).
* CI time: the last clean-clone ``make ci`` took 40 minutes against the aim
  of half an hour that the requirements set once every unit runs at the top
  level. Its full-size step took 1,568 s: it builds both variants at 1,024
  sets and then runs the three decompression share cases. In that run the
  suite ran the 35-minute single-request fill comparison as well, which
  timed out and failed the run; the suite now leaves it out.

Timing
======

``make synth`` at full size on the design as it stands misses 575 MHz at
the slow corner in both variants, by the layout estimate of the synthesis:

.. list-table::
   :header-rows: 1

   * - Variant
     - Worst slack
     - Worst path
   * - C
     - -487 ps (-919 on the design before this round of pipelining)
     - replacement engine, pending table's load register
       (``u_pending.load_q``) into the pool lists (``u_lists.list_q``)
   * - U
     - -364 ps (-899 before)
     - replacement engine, victim search's pool register
       (``u_search.pool_q``) into the pool lists

Because the clock is out of reach, synthesis spends no effort on the paths
that are not the worst, and its report lists only the worst path of each
kind. The table below gives the worst endpoints of each unit in the netlist
of variant C, timed again before buffering with ideal clocks and wires by
fan-out alone. Those figures are far worse than the estimate on wide nets,
and paths through a net of hundreds of loads (the tag pipeline's pointer RAM
write data, the replacement engine's operation queue into the tag pipeline)
show two to three nanoseconds there that the estimate does not.

.. list-table:: Worst endpoints per unit before buffering, variant C
   :header-rows: 1

   * - Unit
     - Endpoint, from
     - Slack (ps)
   * - Replacement engine
     - pool lists, from the pending table and the victim search
     - -487 (layout estimate)
   * - Miss engine
     - MSHR install wait and retry flags, from ``m_axi_bid``; write-back
       table valid, from ``m_axi_bvalid``
     - -590, -526, -484
   * - Upstream port
     - write data hold register, from the tag pipeline's context queue head
     - -488
   * - Data array
     - bank write data and poison flags, from the tag pipeline's job queue
       head
     - -486, -468
   * - Recompression controller
     - job order count and state, from the tag pipeline's job queue head
     - -418, -403
   * - Allocator
     - segment and node stack caches, from the stack depth and free count;
       free count, from the fence head
     - -417, -338, -337
   * - Control unit
     - error log entries, from the log's own count
     - -75

Single units synthesized alone at full size with the slice's port budgets
meet the clock by the layout estimate, but for one tag pipeline path: the
tag pipeline misses by 3 ps (the fast raw read hit's command valid, from the
pointer RAM through the error check to port A, after two attempts from
-263 ps), and the replacement engine meets by 16 ps (from -198), the miss
engine by 5 ps in C and 4 ps in U, the memory-side store by 36 ps, the
allocator by 10 ps, the compressor with the recompression controller by
23 ps and the decompressor by 5 ps. Most paths that miss in the slice cross
a unit border, where each side was given its port budget alone. The layout
of ``zf_repl`` alone, on the RTL before the last changes, missed by 720 ps
after the clock tree.

Hold is timed on the same netlists at the fast corner with an ideal clock
(``make synth-hold``): worst -0.572 ps in C and +2.785 ps in U. The
violators in C are write data pins of the write-back buffer macros, whose
hold requirement is 50 ps, and the layout repairs hold after the clock tree.
Weaknesses
==========

* Planted faults: M12 survives and is waived, the first of at most two
  waivers. The compressor's compare registers load on a clock whose gate has
  the same enable as their load condition, so the fault cannot change them.
  Faults on other load conditions that equal their gate's enable would
  survive in the same way.
* Clock gates: the proofs read a model of the gate that passes the clock
  through, so no proof checks that a gate opens for every load. The
  synthesis lint accepts the gate as a latched enable only because the cell's
  pins carry the names of a library clock-gating cell. One gate serves all
  64 entries of the upstream port's request table.
* Tag pipeline: a lookup keeps one tick per primary miss by remembering
  which request-table index has sent its tick, and forgets it when that
  request completes with anything but a retry, so the rule rests on the
  upstream port's index staying with the request until then. About 5 % of
  first passes in ``c_writeback_bandwidth`` bounce and cost a pass. The
  issue gap after a write-back open assumes that the miss engine answers two
  cycles after it takes the open. The fast raw read hit uses the pointers
  before correction and only when none has an error, so a hit whose pointer
  was corrected takes the job queue and a few cycles more.
* Tag pipeline: a by-address maintenance step on a busy block or a pending
  victim retries at once, so it cycles through the pipeline until the block
  is free. A whole-slice step on a set with n dirty blocks takes n + 1 passes.
* Tag pipeline: a masked write that damages both segments of its block makes
  two log entries and two counts. A damaged write answer waits until the
  error queue has room beyond the pipeline's credits. A data-error drop
  carries its segment pointer in the drop operation's pointer field. The
  hit-slot checker binds to the queues and the data unit by hierarchical
  name.
* Tag pipeline: a damaged tag dropped by a lookup that is sent round again
  was listed as not logged; reading the write stage, the walker, the replay
  path and the early hit found no path that clears an entry without logging
  it, and no case shows it.
* Replacement engine: with one reference per miss, a tick, a replacement and
  a reference take 3.58 cycles against the four of the miss rate, so the
  margin is 0.42 of a cycle. When a refill reads the state word of a tag
  whose reference is in flight, it takes the bit from the reference, and no
  test covers that guard. A pool's generation wraps after 16 cuts, after
  which a member lost 16 cuts earlier counts as listed again. A damaged state
  word cuts every pool at its lookahead. The second-oldest queued operation
  is fetched without a pending-table lookup, so a pending victim's eviction
  can cost up to three useless RAM reads. The random mixes of the unit test
  send one operation at a time; only the stream cases overlap them.
* Miss engine: the image buffer of variant U has 32 rows of 256 bits, of
  which 24 are used. A write-back lane reads at most every other cycle, so
  already-compressed blocks are read at half rate per lane. The write merge
  queue (2 Kbit) stays in flops behind a clock gate, because its byte-strobe
  merge needs a masked write that the RAM wrapper lacks.
* Memory-side store: a failed stack spill leaves a beat in DRAM whose later
  refill loads stale entries as free runs, which could hand one run out
  twice. No case covers it. The ready runs keep up to 14 segments off the
  stacks, so near exhaustion a write-back can wait beside an unused ready
  run of another capacity. The stream detector compares 16-bit line
  offsets, so lines 65,536 lines apart can start needless prefetches.
* Memory-side store: one dirty victim metadata line is held at a time for
  write-back, and at most one line miss is open per metadata set. Both were
  built, measured and taken back, because each lowered
  ``u_miss_bandwidth_58`` (to 30.09 and 30.21); why was inferred, not traced.
  The prefetch settings were tuned on ``u_miss_bandwidth_58`` only.
* Upstream port: the B and R response outputs are held at OKAY while no
  response is valid, because their registers sit behind clock gates without
  a reset. The gate-level reset check found them unknown after reset in
  both variants; after the change ``make gate-reset-c`` passes (25,500
  checks, none unknown), and ``make gate-reset-u`` was not run again.
* Upstream port: an entry freed by a response can take a new request two
  cycles later instead of one. Taking it one cycle later was built and
  moved ``c_miss_bandwidth_58`` to 31.89, so it was taken back. In variant
  C, synthesis warns that the store's error-log input registers have no
  load; those entries are never valid there.
* Top-level suite: the read hit rates of ``c_dram_traffic`` and
  ``u_dram_traffic`` (about 0.25 and 0.18) are below the transaction
  model's. Reads and writes accepted while a fill of their block is open
  count as misses, as the Interface specification says. The RTL also makes
  about 8.5 % more fills than the model fed in push order (93,102 against
  85,796), because the harness lets writes be accepted far ahead of earlier
  reads, which splits sector pairs (see ``c_fills_in_flight``); these two
  cases were not run again with the model in handshake order. The ratio of
  the two variants is not affected (0.953 on the RTL, 0.956 in the model).
* Top-level suite: the miss bandwidth cases time their window by address
  handshakes, not by data beats, which moves the figure by a few cycles.
  Counter wrap has no case, because it needs over four billion events.
* The back-door error injector finds RAMs by fragments of their instance
  names, so renaming an instance makes those cases fail with the list of RAMs
  printed. The pointer RAM is 78 bits wide in the RTL against 76 in the
  Slice specification's RAM table, which may be tile padding.
* Coverage: five cases (the two traffic cases, ``c_idle_power`` and the two
  pause and resume cases) run on builds without coverage, and the coverage
  figures leave out what only they reach. The cases that compare the whole
  model state are kept in a hand-written list (``TOP_TESTS_PLAIN_CASES``).
  In the clean-clone run all 24 cover points of the checkers were hit,
  ``fifo_full_seen`` of the control unit's checker among them (by
  ``c_errlog_overflow``).
* CI: a step stopped by its limit loses the job slots its make was holding,
  so the rest of the run has fewer slots, though it cannot hang. ``make -n
  test-top`` runs the suite, because its recipe calls make. Editing
  ``scripts/run_cases.sh`` while it runs breaks that run. The planted-fault
  copies take several GB of disk while they run. ``u_dram_traffic`` can
  reach its limit of 1,500 s on a heavily loaded machine.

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
* The slice invariant proofs run at the proof size of the shared package
  (``ZF_PROOF_SIZE``: 8 sets, 4 primary ways, 2 chain links, a 6-bit tag,
  16 segments per set, 4 MSHRs). The write-stage proofs take one step from
  any state under the assumptions the test plan lists. At the proof size the
  control unit does not elaborate (its address registers need addresses
  wider than 32 bits), and the tag pipeline, allocator, replacement engine
  and upstream port testbenches do not run as written; the recompression
  controller and data array testbenches pass, and the miss engine's fail only
  in cases that need more than 4 MSHRs or measure rates.
* The message ordering model is checked in six configurations, none with every
  feature at once, and neither model has a liveness check.
* Unit testbenches run at 128 sets. The full size is covered by lint, by the
  decompression share run of ``test-top-full`` and by synthesis.
