============
Known issues
============

Every unit of the slice is written, has a unit testbench, and runs at the top
level ``zf_slice`` in both variants. Most cases of the top-level suite pass in
both variants, among them every maintenance, ordering, latency and
idle-power case. What remains is listed below, one line each, with the
reason: what is not built, which tests fail, which targets are missed and
which weaknesses are known. Test cases and proofs that fail on the design as
it stands are also named in ``dv/known_failures.txt`` so that the test run
lists them apart.

Not built yet
=============

* The layout and equivalence runs are not written.
* The top-level harness builds under the team simulator from the same
  sources as the Verilator build, but the back door for planted double-bit
  errors needs Verilator's symbol table. In the simulator build the error
  cases are registered and fail at once, and ``test-top-sim`` runs the seven
  basic cases only.
* ``make ci`` runs the slice invariant proofs that end within minutes and the
  codec's size proof. Four slice proofs (``alloc_own``, ``tag_write_chain``
  and the two one-tag tasks) and the codec's two round-trip proofs take 20
  minutes or more and run only in ``make formal-slice`` and ``make
  formal-codec`` (see the test plan, Slice invariant proofs).

Failing tests
=============

Variant C (``test-top``):

* ``c_writeback_bandwidth``: 24.76 bytes per cycle of write-backs against
  32. Victims lose issue cycles to the write stage's pointer RAM writes, and
  17 to 27 % of write-back opens are refused because no write-back slot is
  free or the address table is full, which sends the victim back to its
  pool.
* ``c_chained_miss_bandwidth``: 30.85 bytes per cycle of fills into sets
  with full chains against 32. The replacement engine holds its ready low
  in only 18 of 12,924 cycles. About one MSHR open in two is refused, so
  all 32 MSHRs seem busy and each is held about 133 cycles against the 128
  that 32 bytes per cycle allows (an estimate, MSHR lifetimes were not
  measured). Every refused lookup is sent round again and ticks the pools
  again, so the engine sees about two ticks per miss.
* ``c_tick_backlog``: 31.74 bytes per cycle of fills against 32 with ticks
  queued. The tag pipeline is nearly saturated by lookups that are sent round
  again for want of an MSHR (about two lookups per fill), and each of them
  ticks the pools again.

Variant U (``test-top``):

* ``u_miss_bandwidth_58``: 29.53 bytes per cycle against 32. The case's
  256 SMT lines do not fit the 128-line metadata cache, so every line is
  read once from DRAM, and the SMT line reads take one downstream read beat
  in every 17. That bounds the block data to about 30.1 bytes per cycle.
  The case measured 30.31 before the latest changes of the other units. The
  memory-side store gives 29.53 on the same seed with or without its own
  latest change, so the drop came with the other units and was not traced.
* ``u_write_stream_bandwidth``: 8.07 bytes per cycle of write-backs
  against 32. The memory-side store holds its request ready low in about
  86 % of the cycles while a fill or write-back request waits, and the tag
  pipeline's miss rate limits the rest, as in variant C. The miss engine
  itself writes raw blocks back at 32 bytes per cycle in its own testbench.
* ``u_chained_miss_bandwidth``: 20.29 bytes per cycle against 32, and
  ``u_tick_backlog``: 28.68, for the reasons given for variant C.
* ``u_dram_traffic``: the DRAM traffic target is missed (see Targets). The
  case runs to its end, the closing whole-slice clean completes and every
  block decodes through the SMT.
* ``u_downstream_errors``: a clean whose block write answers SLVERR completes
  with no log entry and no ``IRQ_STATUS.DOWNSTREAM_ERROR``. The memory-side
  store answers a write-back when it issues the write, so the clean completes
  before the write response arrives, against the Interface specification
  (Maintenance), which completes a clean only after every write-back has its
  response. A failed fill in the same case is logged right.

Proofs (``make formal-slice``, outside ``make ci``):

* ``tag_write_one_tag_install`` and ``tag_write_one_tag_other`` (one tag per
  block) did not decide within 3,000 s and 2,400 s on a machine at a load
  average of about 25, although both now watch one freely chosen tag instead
  of every pair of entries.

Targets
=======

* DRAM traffic of variant U: 0.954 of variant C without compression
  against at most 0.7 (``make test-top``, ``c_dram_traffic`` and
  ``u_dram_traffic``, 128 sets, clean-clone CI run). Per upstream read,
  variant C moved 121.0 bytes and variant U 115.5, of which 84.67 were block
  data and 30.80 SMT lines. Two attempts were made: the SMT line
  prefetch and overlapped metadata misses, and then a study of the metadata
  cache on the transaction model's lookups. A layout of eight 32-bit entries
  per line would cut line reads by about 8 % (about 0.936), a cache of 1,024
  entries by 8 to 11 %, and a directory of all-zero lines by 13.7 % at 128
  sets but 0.4 % at full size. Block data alone is 0.700 to 0.705 of the
  reference, so even with no SMT bytes at all the target would not be met:
  it needs the data itself to compress better on this workload. The
  transaction model gives 0.956 at the same size (``make
  traffic-estimate``).
* Miss bandwidth of variant U into empty sets: 29.53 bytes per cycle
  against 32 (``u_miss_bandwidth_58``). Variant C meets the target at
  32.0 (``c_miss_bandwidth_58``); the case times its window by address
  handshakes, so this figure can move a few cycles either way.
* Miss bandwidth into sets with full chains: 30.85 (C) and 20.29 (U)
  bytes per cycle against 32, up from 13.65 and 13.82 before the tag
  pipeline's issue stage was rebuilt.
* Fill bandwidth with ticks queued: 31.74 (C) and 28.68 (U) against 32.
* Write-back bandwidth: 24.76 bytes per cycle in variant C and 8.07 in
  variant U against 32.
* Decompression share: ``test-top-full`` reports 0 at 1,024 sets on the
  1 MiB working set. The working set fits the array, so the measured window
  has no miss, no tick moves a block and nothing is recompressed. The figure
  meets the target but says little about the recompression policy.
* Clock: the full-size slice misses 575 MHz at the slow corner (see Timing).
* CI time: ``make ci`` on a clean clone took 1,355 s (23 minutes) and 7,752 CPU
  seconds on 8 cores, against the aim of ten minutes, with coverage and the
  short proofs now part of it. Two later runs, of the next merges, took 1,200 s and 1,109 s (7,787 CPU seconds). Its longest chain is the variant U build with
  coverage (516 s), then ``test-top`` (814 s), in which ``u_dram_traffic``
  takes 799 s. Two attempts were made before: running the checks in
  parallel, and scheduling every step, case and fault through one make
  jobserver; this run adds starting the two traffic cases together.

Timing
======

``make synth`` runs at the default register-array limit of 4,096 bits in both
variants, because queues above it keep their entries in RAM banks behind the
wrapper. The last full run, ``make synth SYNTH_VARIANTS=c`` on the design
with the clock gates and the tag pipeline's error changes but before the tag
pipeline's issue stage was rebuilt, gave a worst slack of -664 ps in the
layout estimate, from the tag pipeline's write-stage operation register into
the job queue count. The run before it, on the earlier tag pipeline with
registered completions, gave -443 ps on the same path, so the error changes
of the write stage added to it. Variant U and the design as it stands were
not synthesized.

.. list-table:: Slacks before buffering, variant C
   :header-rows: 1

   * - Path
     - Earlier (ps)
     - Last run (ps)
   * - Control unit maintenance state through AR acceptance into the same-ID
       predecessor registers
     - -498
     - -124, from the new step-valid flop
   * - Upstream port AW handshake into the 64 same-ID successor flags
     - -401
     - -155, worst input now ``s_axi_arvalid``
   * - Upstream port issue arbiter through the tag pipeline's lookup ready
     - -336
     - -315 into the entry stage, -93 into the lock
   * - Tag pipeline walker into the pointer RAM address
     - -1,181
     - not reported
   * - Tag pipeline write-stage set bank through the issue stage into the
       pointer RAM address
     - -1,545
     - not reported

Several clock-gate enables arrive late in that run: the data-array bank
access gate at -847 ps, the port command gate at -839 ps and the
recompression job-record gate at -594 ps. The registers behind them are as
late (the port command register's own input is at -961 ps), so the gates do
not make those paths worse. The upstream port's send, held-word and
image-write gates (-558, -576 and -614 ps) now open from registered state,
which a synthesis of the upstream port alone put at +12 ps; the full run was
not repeated. The replacement engine's fetched removal decides in the cycle
its words arrive and has not been synthesized. Hold was not timed.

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
* Tag pipeline: a lookup refused an MSHR ticks the pools again on every
  pass, so under MSHR pressure a primary miss is more than one tick (ticks
  waiting in ``c_tick_backlog`` rose from 2,445 to 8,383 with the new issue
  stage). About 5 % of first passes in ``c_writeback_bandwidth`` bounce and
  cost a pass. The issue gap after a write-back open assumes that the miss
  engine answers two cycles after it takes the open. The per-set compares
  and the open gap add logic to the issue pick, which drives the pointer RAM
  address, and are not synthesized.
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
* Memory-side store: heap exhaustion (kind 7) is logged with detail 0,
  where the Interface specification gives the capacity needed. Stack spill
  and refill entries take the address from the current spill and refill
  registers when the response arrives, which is right only while one stack
  transfer is in flight, and no case makes such an entry.
* Memory-side store: one dirty victim metadata line is held at a time for
  write-back, and at most one line miss is open per metadata set. Both were
  built, measured and taken back, because each lowered
  ``u_miss_bandwidth_58`` (to 30.09 and 30.21); why was inferred, not traced.
  The prefetch settings were tuned on ``u_miss_bandwidth_58`` only. After a
  dropped metadata line is read again, ``METADATA_CACHE_MISSES`` stays 0
  and ``METADATA_CACHE_HITS`` counts 1.
* Upstream port: an entry freed by a response can take a new request two
  cycles later instead of one. Taking it one cycle later was built and
  moved ``c_miss_bandwidth_58`` to 31.89, so it was taken back. In variant
  C, synthesis warns that the store's error-log input registers have no
  load; those entries are never valid there.
* Top-level suite: the read hit rates of ``c_dram_traffic`` and
  ``u_dram_traffic`` (about 0.25 and 0.18) are below the transaction
  model's. Reads and writes accepted while a fill of their block is open
  count as misses, as the Interface specification says, and the RTL also
  makes about 8.5 % more real fills than the model (93,102 against 85,796),
  whose cause was not found. The ratio of the two variants is not affected
  (0.953 on the RTL, 0.956 in the model).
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
  Two cover points were never hit (``error_seen`` in the decompressor
  checker and ``fifo_full_seen`` in the control unit's checker).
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
* The slice invariant proofs run at 8 sets. Segment ownership is a bounded
  proof of depth 7 with the fence and staging ring cut to 4 entries, and the
  write-stage proofs take one step from any state under the assumptions the
  test plan lists.
* The message ordering model is checked in six configurations, none with every
  feature at once, and neither model has a liveness check.
* Unit testbenches run at 128 sets. The full size is covered by lint, by the
  decompression share run of ``test-top-full`` and by synthesis.
