============
Known issues
============

Every unit of the slice is written, has a unit testbench, and runs at the top
level ``zf_slice`` in both variants. Most cases of the top-level suite pass in
both variants, among them every maintenance, error, ordering, latency and
idle-power case. What remains is listed below, one line each, with the
reason: what is not built, which tests fail, which targets are missed and
which weaknesses are known. Test cases that fail on the design as it stands
are also named in ``dv/known_failures.txt`` so that the test run lists them
apart.

Not built yet
=============

* Clock gating covers the walker datapath registers of the tag pipeline and
  the bank access and write data registers of the data array. Other register
  groups are not gated.
* Coverage and the slice invariant proofs have make targets (``make
  coverage``, ``make formal-slice``) but are not part of ``make ci``. The
  layout and equivalence runs are not written.
* The top-level harness builds under the team simulator from the same
  sources as the Verilator build, but the back door for planted double-bit
  errors needs Verilator's symbol table. In the simulator build the error
  cases are registered and fail at once, and ``test-top-sim`` runs the seven
  basic cases only.
* The tag-miss interface still carries ``query_ready`` and
  ``query_resp_ready``, which one side ignores. The tag pipeline reads the
  MSHR match at a fixed three cycles, which the Interface specification
  states and the checker asserts. Removing the two signals touches the
  interface, the tag pipeline's issue stage, the checker and three
  testbenches, and was not done.

Failing tests
=============

Variant C (``test-top``):

* ``c_writeback_bandwidth``: 15.29 bytes per cycle of write-backs against 32.
  The miss engine writes back at 32.00 in its own testbench (``make
  test-miss``), but the misses that cause the write-backs reach it from the
  tag pipeline only once per 8.4 cycles.
* ``c_chained_miss_bandwidth``: 13.65 bytes per cycle of fills into sets with
  full chains against 32. The tag pipeline accepts about one install every
  8.8 cycles into full chains. Installs outrank evictions in its issue stage,
  so the miss engine hands them over one at a time.
* ``c_tick_backlog``: 25.04 bytes per cycle of fills against 32 with ticks
  queued. The replacement engine never holds the tag pipeline back, but its
  pending-victim table is full for about a third of the run, because the tag
  pipeline's issue stage ranks victims below installs and replays. Holding
  four victims instead of two did not help (24.88).

Variant U (``test-top``):

* ``u_miss_bandwidth_58``: 30.31 bytes per cycle against 32 (14.2 at 200
  cycles). The case's 256 SMT lines do not fit the 128-line metadata cache,
  so every line is read once from DRAM, and the SMT line reads take one
  downstream read beat in every 17. That bounds the block data to about 30.1
  bytes per cycle. The memory-side store now fetches SMT lines ahead of a
  stream of fills, which raised the figure from 24.09.
* ``u_write_stream_bandwidth``: 8.27 bytes per cycle of write-backs against
  32. The write-back compressor takes half a segment per cycle, which caps raw
  write-backs in variant U at 16 bytes per cycle; the tag pipeline's miss
  rate limits the rest, as in variant C.
* ``u_chained_miss_bandwidth``: 13.82 bytes per cycle against 32, about the
  rate of variant C.
* ``u_tick_backlog``: 23.96 bytes per cycle against 32, for the same reason as
  in variant C.
* ``u_dram_traffic``: the DRAM traffic target is missed (see Targets). The
  case runs to its end, the closing whole-slice clean completes and every
  block decodes through the SMT.

Unit tests:

* ``u_write_back_rate_32`` (``test-miss``, and ``sim_u_write_back_rate_32``
  under the team simulator): raw write-backs in variant U reach 16.00 bytes
  per cycle against 32, the rate of the one write-back compressor. Two
  compressors and a second image buffer would be needed.

Proofs (``make formal-slice``, not in ``make ci``):

* ``tag_write_one_tag_install`` and ``tag_write_one_tag_other`` (one tag per
  block) ran past 50 minutes without an answer, and ``tag_write_miss_walked``
  and ``tag_write_miss_not_walked`` were stopped after 44 minutes without one.
  The target therefore fails. The proofs were not run again on the merged
  design.

Targets
=======

* DRAM traffic of variant U: 0.953 of variant C without compression against
  at most 0.7 (``make test-top``, ``c_dram_traffic`` and ``u_dram_traffic``,
  128 sets, last clean-clone run). On an earlier merge the ratio was 0.954:
  per upstream read, variant C moved 121.30 bytes and variant U 115.71, of
  which 84.93 were block data and 30.78 SMT lines. Block data alone
  would give 0.700, so the SMT line reads decide the miss: the metadata cache
  hit 13,798 of 120,195 lookups on the 16 MiB footprint. The transaction
  model gives 0.956 at the same size (``make traffic-estimate``). The Target
  workloads document gives the breakdown.
* Miss bandwidth of variant U: 30.31 bytes per cycle against 32
  (``u_miss_bandwidth_58``, 30.02 on an earlier merge). Two attempts were
  made: overlapped metadata misses with hits under them, and the SMT line
  prefetch. Variant C meets the target at 32.03 (``c_miss_bandwidth_58``);
  the case times its window by address handshakes, so this figure can move a
  few cycles either way.
* Miss bandwidth into sets with full chains: 13.65 (C) and 13.82 (U) bytes
  per cycle against 32.
* Write-back bandwidth: 15.29 bytes per cycle in variant C and 8.27 in
  variant U against 32.
* Decompression share: ``test-top-full`` reports 0 at 1,024 sets on the
  1 MiB working set. The working set fits the array, so the measured window
  has no miss, no tick moves a block and nothing is recompressed. The figure
  meets the target but says little about the recompression policy.
* Clock: the full-size slice misses 575 MHz at the slow corner in both
  variants (see Timing). Two attempts were made before, and the write-stage
  completions are now registered as a third step.
* CI time: ``make ci`` on a clean clone took 1,186 s (20 minutes) and
  6,211 CPU seconds on 8 cores, and 1,425 s in a second run of the same
  tree, against the aim of ten minutes. Its longest
  chain is the variant U build of the suite (313 s), then ``c_dram_traffic``
  (295 s) and ``u_dram_traffic`` (497 s), which waits for the reference
  figure of the first and runs the stated workload. Two attempts were made:
  running the checks in parallel, and scheduling every step, case and fault
  through one make jobserver.

Timing
======

``make synth`` runs at the default register-array limit of 4,096 bits in both
variants, because queues above it keep their entries in RAM banks behind the
wrapper. On the design before this round of changes, the layout estimate of
the synthesis tool, with buffers counted, gave a worst slack of -556 ps in
variant C and -532 ps in variant U. In both variants the worst path ran from
the tag pipeline's write-stage operation register through about 55 cells of
write-stage decisions into the completion queue.

The write stage and the early hit now enter the completion queue from
registers. ``make synth SYNTH_VARIANTS=c`` on the tag pipeline's changes gave
-443 ps, with the worst paths from the same operation register into the job
queue count (-443 ps), the replay queue count (-428 ps) and the error and open
queue rows (-427 ps). Registering the early-hit job would cut the first of
these but costs one cycle on the compressed hit. Variant U and the merged
design were not synthesized again.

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
   * - Tag pipeline write-stage park into the walker registers
     - -1,074
     - -881
   * - Upstream port registered same-block compare into the hold
     - -348
     - -507
   * - Upstream port inputs into the request table
     - -351
     - -269
   * - Upstream port AW handshake into the 64 same-ID successor flags
     - -401
     -
   * - Control unit maintenance state through AR acceptance into the same-ID
       predecessor registers
     - -498
     -
   * - Upstream port issue arbiter through the tag pipeline's lookup ready
     - -336
     -

The pointer RAM address paths end on a 48-pin net that costs about 1.7 ns
before buffering, so most of their slack is fan-out. The upstream port's
free-entry pick and its same-ID links now come from registers (+313 and
+409 ps). The last three rows of the table are handshake fan-outs, measured
in a later full-slice run of variant C only; the other rows come from the
earlier run of both variants. Registering the AR and AW
channels would cut them at one cycle of latency. The replacement engine,
synthesized alone at 1,024 sets outside the repository, meets 575 MHz by
7 ps in the layout estimate, with its ``busy`` input budgeted at a fifth of
the period. In the slice that input arrives later from the tag pipeline's
compare, so that path is not checked. Hold was not timed.

Weaknesses
==========

* Synthesis lint: ``make elab`` passes with 69 same-edge race warnings, all
  in the enable cones of the two clock gates. The gate latches its enable
  while the clock is high, and the unit tests pass in both simulators, but
  the warnings stand.
* Tag pipeline: a masked write that meets a damaged word is answered with
  SLVERR, but is neither logged nor counted in ``UNCORRECTABLE_ERRORS``,
  against the row "Data word, masked write" of the Slice specification's
  error table. Found by reading the RTL; no case checks it yet.
* Tag pipeline: a by-address maintenance step on a busy block or a pending
  victim retries at once, so it cycles through the pipeline until the block
  is free. A whole-slice step on a set with n dirty blocks takes n + 1 passes.
* Tag pipeline: the registered bank flags keep a bank blocked one cycle more
  after an operation without a RAM write, or after its walker frees.
* Tag pipeline: a compressed hit holds its hit-channel beats until the
  store-back answer arrives, although they do not need it. Retry and hit
  completions reach the upstream port one cycle later since the completions
  are registered.
* Tag pipeline: the hit-slot check fires only once no hit job is left
  anywhere, not per slot.
* Tag pipeline: a data-error drop flags only the beats sent after the damaged
  segment arrives. A damaged tag dropped by a lookup that is sent round again
  is not logged.
* Tag pipeline: stored tag entries put the tag bits at the top of the word,
  while the Slice specification's Tag entry table puts them at bit 0. The
  order is not visible at the ports.
* Replacement engine: a member behind a damaged link keeps its pool, and a
  set-local eviction of it relinks its neighbours and lowers the pool count
  wrongly. A removal whose own link words are damaged is skipped, so the tag
  ID stays listed and a later install into it appends it twice.
* Replacement engine: a tick with a set-local replacement takes exactly the
  four cycles of the miss rate, with no margin, and no other operation starts
  while references are in flight. The carry of more than seven damaged words
  in one cycle is checked only by its assertion. The tag-bit RAMs add about
  1.2 Mbit at full size.
* Miss engine: the write merge queue adds 2 Kbit of flops, and a write takes
  the fill buffer's read port ahead of a read when both want it.
* Memory-side store: one dirty victim metadata line is held at a time for
  write-back, and at most one line miss is open per metadata set. The
  prefetch's settings (six lines ahead, eight forward, 48 back, two entries
  kept free) were tuned on ``u_miss_bandwidth_58`` only, and its stream
  detector does a 39-bit subtract and a compare in one cycle that has not
  been synthesized.
* Memory-side store: signal groups are still passed by name between
  ``zf_mem_store``, ``zf_mem_store_pipe`` and ``zf_mem_store_decide``, and
  ``zf_mem_store_pipe`` holds about 620 lines of logic.
* Upstream port: an entry freed by a response can take a new request two
  cycles later instead of one. In variant C, synthesis warns that the
  store's error-log input registers have no load; those entries are never
  valid there.
* Top-level suite: the read hit rates of ``c_dram_traffic`` and
  ``u_dram_traffic`` (0.246 and 0.179) are below the transaction model's
  (about 0.35). The likely cause, not traced, is that the RTL case keeps up to
  64 requests in flight and a read that merges into an open fill counts as a
  miss, while the model serves one request at a time.
* Top-level suite: the miss bandwidth cases time their window by address
  handshakes, not by data beats, which moves the figure by a few cycles.
* The back-door error injector finds RAMs by fragments of their instance
  names, so renaming an instance makes those cases fail with the list of RAMs
  printed.
* CI: a step stopped by its limit loses the job slots its make was holding,
  so the rest of the run has fewer slots, though it cannot hang. The CPU time
  of a stopped step is under-counted. The unit testbench builds start their
  own parallel compiles beside the shared slots. A shared build that failed
  is built a second time inside ``test-top``. The planted-fault copies take
  several GB of disk while they run.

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
