============
Known issues
============

Every unit of the slice is written, has a unit testbench, and runs at the top
level ``zf_slice`` in both variants. Most cases of the top-level suite pass in
both variants, among them every maintenance, ordering, latency and
store-answer case. What remains is listed below, one line each, with the
reason: what is not built, which tests fail, which targets are missed and
which weaknesses are known. Test cases and proofs that fail on the design as
it stands are also named in ``dv/known_failures.txt`` so that the test run
lists them apart.

Not built yet
=============

* Layout: ``make pnr`` lays out the 128-set build block by block (47
  blocks, see the verification plan, section Layout) and fails on three of
  them, so the layout sign-off is not met. Every block of both variants
  routes with no unrouted net and no router DRC violation. 44 blocks meet
  setup and hold at both corners. These miss, in the run of ``make pnr`` on
  this version:

  - ``zf_data_array`` of variant C: WC setup -68.0 ps with 27 failing ends
    and BC hold -2.1 ps with 2 failing ends. The setup misses are input
    paths from the recompression port's command into the lanes' merge
    registers and the banks' write registers, through the mask reduction
    and a load enable of some 260 flops, with long hold buffer chains on
    the inputs because the clock tree reaches the registers 500 ps or more
    after the clock port. The best figure was -2.9 ps WC setup (1 end)
    with -10.0 ps BC hold (12 ends), on the same RTL in an earlier run
    without the skew bound that this version sets for the block. Two
    attempts after the command ready and response paths were mended did
    not close it.
  - ``zf_data_array`` of variant U: WC setup -30.0 ps with 45 failing ends,
    the same input paths into the banks' row and write registers.
  - ``zf_tag_pipe`` of variant C: WC setup -15.6 ps with 5 failing ends,
    from the data array's response (``data.rsp``) into the decompressor's
    hold registers. With the setup margin of its repairs it passed once at
    +32.5 ps on an earlier synthesis of the same RTL, and variant U passes
    in this run. Synthesis with the units kept is not repeatable to the
    cell (the upstream port gave 56,415 and 57,581 cells in two runs of the
    same RTL), so the margin of this block depends on the run.

  ``make pnr-whole`` (the whole slice in one layout) is not a release check
  and was not run on this version. The units of ``PNR_WHOLE`` are laid out
  whole past 40,000 cells, and a path from one block to another is timed
  only in two parts against the port budgets.
* Equivalence: ``make equiv`` proves each kept unit of the 128-set netlist
  against its own RTL module and the top as glue. In variant C, ``zf_ctrl``,
  ``zf_recomp``, ``zf_repl``, ``zf_slice_down``, ``zf_up_port``,
  ``zf_data_array``, ``zf_miss`` and the glue are proved equal; ``zf_alloc``
  (1,200 s) and ``zf_tag_pipe`` (600 s) gave no answer within their budget.
  No unit of variant U is proved, because its netlist with the units kept
  was not synthesized. These runs were made on the RTL before the last
  timing changes.
* The top-level harness builds under the team simulator from the same
  sources as the Verilator build, but the back door for planted double-bit
  errors needs Verilator's symbol table. In the simulator build the error
  cases are registered and fail at once, and ``test-top-sim`` runs the seven
  basic cases only.
* Proofs: the replacement engine's membership proof and the upstream port's
  order proof are bounded at depth 8, which covers only short traces, and
  the upstream port's answer-time bound is not proved. Membership is not
  proved with damaged RAM words, so the sweep of lost members and a refill's
  cut beside a removal are covered in simulation only (``generation_wrap_*``
  and ``cut_beside_removal_*`` of ``make test-repl``).
  The miss engine's uniqueness proof assumes its tag-side half (an open
  that opens an MSHR follows a clean query of its block, with no other such
  open of the block since), which a simulator checker watches in every
  top-level case; no proof runs the two units together.
* Segment ownership in the allocator is a bounded proof of depth 7 at the
  proof size (``alloc_own``, about 21 minutes), which runs only in ``make
  formal-slice``. Induction did not decide in two attempts (a 3-deep step
  still running after 12 minutes, PDR with 14 of 85 properties after 29
  minutes). The cross-unit half is proved on the tag write stage with the
  allocator's grant rule, the pointer reads and the recompression commit's
  old pointers taken as assumptions; no proof runs the two units together.
  The codec's two round-trip proofs (about 1,050 s each) and the cover runs
  of the miss, replacement and upstream proofs (8 to 25 minutes each) run
  only in ``make formal-slice`` and ``make formal-codec``.

Failing tests
=============

Variant C (``test-top``):

* ``c_writeback_bandwidth``: 24.32 bytes per cycle of write-backs against
  32 on the suite's seed, and 24.49 over seeds 1 to 52, with a spread of
  0.13 between seeds. The write port of the fill buffer bounds the case.
  Every write miss takes four fill beats and one merge cycle that writes
  both banks, and no fill beat is written during a merge, so the 16,384
  beats and 4,096 merges of the measured stream fill 95.6 % of its cycles
  and the case cannot exceed 25.6 bytes per cycle. A merge that shares its
  cycle with fill beats, or fill beats skipped where the write covers the
  whole sector, was not tried. Taking the R beats of variant C through
  registers moved the suite's seed from 24.55 to 24.48, but the mean over
  seeds 13 to 52 moved by less than 0.03, and no stall of the fill path,
  port B or port D changed beyond 2 % (counted on seeds 1 to 52). Port D
  commands wait one cycle for a bank granted to port B in 13.7 % of cases.
  Two other grant orders of the allocator raised those waits and lowered
  the rate (22.79 and 22.15 bytes per cycle), so the allocator keeps its
  round-robin order.
* ``c_chained_miss_bandwidth``: 29.14 bytes per cycle of fills into sets
  with full chains against 32 on the suite's seed, and 29.18 on average
  over seeds 1 to 32 (28.47 to 29.79). Of 2,019 installs in the miss
  stream, 519 find the walker of their link bank taken at the compare
  stage, go round the replay queue, wait 24 cycles on average for the
  walker and take 43 to 45 cycles to their answer, which is 64 % of all
  install cycles (a victim among the ways takes 5.3 cycles, a walked
  chained victim 11.5). Making fills wait at issue for their walker was
  built and lowered the rate to 22.42, because one waiting install blocks
  those behind it. The stream is bound by the 32 MSHRs, and a freed MSHR
  is opened again 12 cycles later on average. The case counts from the first request to the
  end of the drain, so start and end latency alone cap it near 31.7. The
  answer pacing does not hold this stream, because a read miss counts only
  until its port B write starts. The last answer waits until at most four
  installs are left behind it, because the installs lag their answers here
  and the idle window needs the wait: a scratch build whose last answer
  waited for no install paused at idle cycle 68 on the suite's seed.
  ``c_idle_after_chained_misses`` pauses at idle cycles 23 to 36 on seeds
  1 to 8.
* ``c_tick_backlog``: 31.74 bytes per cycle of fills against 32 with ticks
  queued on the suite's seed. Its window caps it near 31.9, and the last
  answer waits until at most four installs are left behind it.
* ``c_fills_in_flight``: with 64 requests in flight on the DRAM traffic
  workload, the design makes 11,691 fills and the transaction model, fed in
  the design's handshake order, 11,750 (``make test-top``, suite's seed).
  The case asks for equality. The design takes up to 8 victims in one
  reclaim round (six are seen) where the model takes one victim after each
  request, and the Slice specification bounds the victims pending at once,
  not the size of a round. A hit on a pool head between the design's round
  and the model's later victim makes the two evict different blocks, which
  gives differences in both directions (``c_fills_full_set`` and
  ``u_fills_full_set`` show the batch directly and pass). The case
  therefore cannot pass as written.

* ``c_idle_after_dirty_evictions`` and ``_rated``: read misses over every
  set that evict dirty blocks, at DRAM latencies of 150 to 250 and 60 to
  200 cycles. The idle checks pass (pause by idle cycle 14 and 17, no macro
  enable and no open gate in idle cycles 65 to 128), but the cases fail
  their own check that a write-back is under way at the last R beat. The
  second miss into a set often evicts the block that the first one brought
  in, which is clean, and the misses run in set order, so the last misses
  of the workload evict clean blocks (222 write-backs for 256 misses on
  seed 1), and their write-backs have all left by the last R beat. The
  ``_fast`` form at 20 to 40 cycles passes on its seed and on 14 of seeds
  1 to 16. The 8-set cases and
  ``c_idle_after_dirty_sets_rated`` and ``_fast``, whose last misses evict
  dirty blocks, pass.

Variant C (``make test-top-long``, outside ``make ci`` for their length):

* ``c_fills_against_model`` (about 7 minutes): with one request at a time
  9 of 49,152 requests differ (27,145 fills against 27,148), for the same
  reason as ``c_fills_in_flight``.

Variant U (``test-top``):

* ``u_miss_bandwidth_58``: 30.13 bytes per cycle against 32 on the suite's
  seed and on seeds 1 to 8. The case's 256 SMT lines do not fit the
  128-line metadata cache, so every line is read once from DRAM, and the
  SMT line reads take one downstream read beat in every 17. That bounds
  the block data to about 30.1 bytes per cycle, which the case reaches.
* ``u_write_stream_bandwidth``: 14.0 bytes per cycle of write-backs
  against 32 (8.62 before the store took 32 operations, 16 write data slots
  and 16 line reads and writes in flight). Nearly every write-back misses
  the metadata cache and writes a dirty victim line. The store alone
  answers such write-backs one every 6.50 cycles (``make test-mem_store``,
  ``metadata_write_miss_rate``). At the top level each request also brings
  the fill of the written block, and which unit sets the 8.46 cycles per
  request was not measured.
* ``u_chained_miss_bandwidth``: 24.99 bytes per cycle against 32 on the
  suite's seed, and 25.06 on average over seeds 1 to 32 (24.55 to 25.49).
  Besides the install time of variant C, the fills take each tag's SMT
  lines in runs of eight, which the stream prefetch does not catch in time,
  so a block read waits for its line reads: 128 cycles on average from
  block read request to last fill segment at a DRAM latency of 58. The
  measured fills are stored raw and do not pass the fill gather, and
  streaming a compressed fill into the decompressor as its segments arrive
  did not move the figure.
* ``u_tick_backlog``: 29.82 bytes per cycle against 32 on the suite's seed
  (29.84 on average over seeds 1 to 8, 29.75 to 29.95), near the bound of
  about 30.1 that SMT line reads set on the read data channel.
* ``u_dram_traffic``: the DRAM traffic target is missed (see Targets). The
  case runs to its end, the closing whole-slice clean completes and every
  block decodes through the SMT.

Targets
=======

* DRAM traffic of variant U: the ratio to variant C without compression is
  above its target of at most 0.7 (figures in the README, Results). Two
  attempts were made: the SMT line prefetch and overlapped metadata misses,
  and then a study of the metadata cache on the transaction model's
  lookups. A layout of eight 32-bit entries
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

Timing
======

``make synth`` at full size (1,024 sets) gives, by the layout estimate of
the synthesis at the slow corner:

.. list-table::
   :header-rows: 1

   * - Variant
     - Worst slack
     - Worst path
   * - C
     - +56 ps (met)
     - tag pipeline, the stage 3 operation register (``s3_op_q``) into the
       stage 4 match register (``s4_found_q``)
   * - U
     - +35 ps (met)
     - memory-side store, the heap queue's head (``head_q``) into the head
       request of the operation queue (``head_req_q``)

In variant U the replacement engine's path from the read row of a tag RAM
into the damaged-word count (``corrected_owed_q``) comes next, at +42.3 ps. The memory-side store's line queue keeps a registered copy of
its head entry's operation reference, and the read location of its data
RAM is chosen by the waiting state rather than by the decision.

The memory-side store's path from the operation queue's head pointer into
the read data register of the metadata cache's tag RAM, which missed by
77 ps, was restructured: the queue keeps a flag for each held slot and picks
the oldest waiting operation in plain slot order, so the pick no longer
passes through the head arithmetic. The store's heap span is registered
before its clamp, because the borrow of that wide subtract missed by 10 ps
in between. The tag pipeline path from ``s3_op_q`` to ``s4_found_q`` keeps
its own copies of each bank's walk and finds the set-local victim without a
rotation. Between synthesis runs on slightly different trees the worst
slack has moved by up to 80 ps while the RTL of the worst path stayed the
same (variant U gave +44, +14 and +27 ps on the trees before the last
changes), so the margin of either variant is not large.

Before buffering, with ideal clocks and wires by fan-out alone, several
paths across unit borders showed negative slack in variant C in an earlier
synthesis (these figures were not read again on this tree), though
the layout estimate meets them: the tag pipeline's job queue through port
A's command valid into the data array's bank write data (-475 ps), the
upstream port's write data hold register (-411), the miss engine's
write-back read level (-303) and the recompression controller's job state
(-290), because port A's command valid is logic on both sides of the
border; the replacement engine's busy answer into its list update (-535);
the allocator's fence head into the segment use and free counts (-272 and
-70), because the head pointer fans out into the 16-entry group mux; the
miss engine's install wait flags from ``m_axi_wready`` (-227); and the
upstream port's wake flags from ``s_axi_arvalid`` (-243). Those figures
are far worse than the estimate on wide nets, and the layout is the
judge.

Single units synthesized alone meet the clock by the layout estimate: the
tag pipeline by 20 ps (it missed by 3 ps before), the replacement engine by
32 ps (and a 1,589 ps clock by 15 ps), the allocator by 58 ps, the
memory-side store by 32 ps and the error log by 302 ps.

Hold is timed on the same netlists at the fast corner with an ideal clock
(``make synth-hold``): worst +11.359 ps in C and +0.307 ps in U, with no
negative slack. The worst paths end at the write-back buffer macros of the
miss engine, whose hold requirement is 50 ps, from the write-back
decompressor's output flops in C and from a data array lane's response
register in U. The layout repairs hold after the clock tree, and the miss engine meets
hold at both corners in ``make pnr``.

Weaknesses
==========

* Answer hold: a store-back asks for its segments without a hold and gives
  up its install when refused, and a failed store-back or growth counts as
  work left until its segments are returned. A store-back or growth whose
  tag was cleared by a tag entry error installs as a new block and can still
  wait for a victim's write-back slot after the last answer (found by
  reading, no case). Under a shortage of segments store-backs are now
  skipped where they waited before. The C++ slice model always stores back,
  and the suite showed no difference from it.
* What the answer hold costs (``c_idle_dirty_costs`` and
  ``u_idle_dirty_costs``, DRAM latency 60 to 200, seeds 1 to 4, against a
  scratch build with the hold tied low): a lone read miss gains about 15
  cycles in both variants, the read behind a batch of 12 read misses with
  dirty victims 15 cycles in variant C and 9 to 78 in variant U, and the
  dirty-eviction stream rate about 2 % in variant U and nothing in variant
  C. In variant U the held time is mostly SMT line reads and metadata
  updates that must end before the pause. In 5 of 8 of those runs the
  "lone dirty-victim" misses made no write-back, so that figure is mostly
  for clean victims, and the case does not check it.
* Recompression in a pause: a job that has not been granted segments when
  background work pauses is cancelled (counted as aborted) and its block
  stays raw until it is offered again. The pause is also raised during a
  maintenance walk, so jobs are cancelled there too. That the jobs left end
  by idle cycle 64 was measured (the latest pause in the
  ``idle_background`` cases came at idle cycle 37), not proved.
* ``c_fills_pool_lockstep`` (``make test-top-long``, outside CI) was reported
  failing at request 45,727 on the design before this round's mends, and was
  not run again.
* Recompression and installs: no recompression job starts while a filled
  block waits for its port B write or once the upstream port has been quiet
  for 16 cycles, so blocks installed during a long miss stream stay raw
  until traffic without such fills comes. In a full slice the jobs that
  then start can all end aborted (seen on seed 1 of
  ``u_idle_after_read_hits`` before the fill gather streamed compressed
  fills, which changed its timing so that it now commits). The full-size
  decompression share and the DRAM traffic figures did not move.
  Installs and recompression still share a data bank whenever the
  allocator has only one bank open, because it fills the banks already in
  use first.
* Answer pacing: the walker holds the first read of a filled miss while
  five read misses are answered ahead of their installs (in variant C, of
  their port B writes), or as many as there are free write-back slots where
  that is fewer. In variant U a burst of sector misses into a slice whose
  installs lag therefore sees its answers wait for the installs. In
  ``u_miss_bandwidth_58`` the limit of 5 holds a first read in 4 cycles of
  the stream.
* Answer hold in variant U: the last answer waits until every fill install
  behind it is answered, because a dirty victim of an install left behind
  would make the memory-side store read its metadata at the memory's
  latency. A lone read miss into an empty set therefore answers 15 cycles
  later than a miss that leaves another request open. Knowing before the
  install that its victim is clean would lift this, and was not built.
* Tag pipeline walk copies: the search and write stages' copies of their
  bank's walk (932 bits each at full size) load in every cycle, with
  neither a clock gate nor a load enable. In idle cycles their inputs hold,
  so they do not toggle, but their clock pins are driven.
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
  cycles after it takes the open. The fast raw read hit sends its first
  read before the pointer check is known; when the sector's pointers need
  correction, that read's response is dropped and the hit goes through the
  job queue with the corrected pointers, a cycle later. The dropped read
  still counts a corrected data error of the segment it reads, so such an
  error can be counted twice, or for a segment the hit does not own. No
  case checks what the dropped read does with an uncorrectable error in
  that segment.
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
  a reference take 3.73 cycles against the four of the miss rate, so the
  margin is 0.27 of a cycle. When a refill reads the state word of a tag
  whose reference is in flight, it takes the bit from the reference, and no
  test covers that guard. After eight cuts of one pool since its last
  sweep, the engine holds every operation while it reads the state and
  previous words of all tag IDs, one per cycle (32,768 cycles at full
  size). Damaged words found by the sweep are neither repaired nor counted.
  A damaged state word cuts every pool at its lookahead. The second-oldest queued operation
  is fetched without a pending-table lookup, so a pending victim's eviction
  can cost up to three useless RAM reads. The random mixes of the unit test
  send one operation at a time; only the stream cases overlap them.
* Replacement engine: the damaged-word counts of one cycle above one counter
  step (seven) are carried into later steps. ``damaged_words_carried_corrected``
  and ``damaged_words_carried_uncorrectable`` of ``make test-repl`` reach nine
  and eight words in one cycle with a fixed stimulus (seed 191), and fail if
  a timing change brings the peak to seven or below, so the stimulus would
  then need a new seed. The comment on ``ERRORS_W`` in the replacement package
  counts three tag-bit reads per cycle, while the tag store makes at most
  two. Of the top-level cases, only ``minimum_reset_power_ups`` fails with a
  reset fault planted in the carry registers, and it sees the fault through
  the power-up values, not through the carry.
* Miss engine: the image buffer of variant U has 32 rows of 256 bits, of
  which 24 are used. A write-back lane reads at most every other cycle, so
  already-compressed blocks are read at half rate per lane. The write merge
  queue (2 Kbit) stays in flops behind a clock gate, because its byte-strobe
  merge needs a masked write that the RAM wrapper lacks.
* Memory-side store: a failed stack spill drops its beat and every beat of
  the same stack spilled after it, so their free runs are lost from the
  heap (``u_spill_error_refill`` and ``u_spill_cut_waiting`` pass; before
  the fixes a refill handed out the stale runs of a failed beat a second
  time, and a spill that waited while its stack was cut was written above
  the cut beat). The ready runs keep up to 14 segments off the stacks, so near
  exhaustion a write-back can wait beside an unused ready run of another
  capacity. The stream detector compares 16-bit line offsets, so two
  streams 65,536 lines apart start needless prefetches.
  ``u_stream_alias_lines`` passes and reads 67 SMT lines, 3 of them not
  needed (``make test-top``, suite's seed).
* Memory-side store: one dirty victim metadata line is held at a time for
  write-back, and at most one line miss is open per metadata set. Both were
  built, measured and taken back, because each lowered
  ``u_miss_bandwidth_58`` (to 30.09 and 30.21); why was inferred, not traced.
  The prefetch settings were tuned on ``u_miss_bandwidth_58`` only.
* Upstream port: the B and R response outputs are held at OKAY while no
  response is valid, because their registers sit behind clock gates without
  a reset. ``make gate-reset-c`` and ``make gate-reset-u`` pass (25,500
  checks each, none unknown) and ``make gate-random-c`` and ``-u`` pass, on
  the RTL before the last timing changes.
* Miss engine and upstream port: every MSHR free wakes every lookup that
  waits for an MSHR, so in ``c_writeback_bandwidth`` 6,008 of 14,200 opens
  are refused and each costs a tag pipeline pass. A wake by the count of
  free MSHRs, in refusal order, was built and measured: refused opens fell
  by half to three quarters, but no rate rose (``c_chained_miss_bandwidth``
  29.34, ``u_miss_bandwidth_58`` 28.43, ``u_chained_miss_bandwidth``
  17.31, because MSHR lifetimes grew for a reason not traced), so it was
  not taken. Write-back wake-ups also wake every waiter, because waiters
  for a slot and for one block's write response share one retry code.
* Upstream port: an entry freed by a response can take a new request two
  cycles later instead of one. Taking it one cycle later was built and
  moved ``c_miss_bandwidth_58`` to 31.89, so it was taken back. In variant
  C, synthesis warns that the store's error-log input registers have no
  load; those entries are never valid there.
* Top-level suite: the read hit rates of ``c_dram_traffic`` and
  ``u_dram_traffic`` are below the transaction model's, and variant C makes
  more fills than the model fed in push order (figures in Target workloads,
  Measured figures). Reads and writes accepted while a fill of their block
  is open count as misses, as the Interface specification says. The extra
  fills come from the harness, which lets writes be accepted far ahead of
  earlier reads and so splits sector pairs (see ``c_fills_in_flight``).
  These two cases do not run the model in handshake order. The ratio of the
  two variants agrees with the model's all the same.
* Top-level suite: the transaction model reserves an install's segments at the
  install where the Slice specification reserves them at the miss, so a miss
  into a full set takes one global victim fewer in the model; moving the
  reservation made the checker's replay fail, so the model was left as it
  is.
* Compressed read hit: size 3 meets the raw hit on the same tag plus 6 with
  no margin (17 against 11 in ``c_hit_latency_by_size`` and
  ``u_hit_latency_by_size``, 128 sets). A segment read that meets another
  port in its data bank can lose the bank for one cycle, which gave 18
  cycles before the decompressor was shortened. Giving port A priority in
  the banks removes that cycle but breaks the bank fairness bound that the
  data array's ``fairness_one_bank`` checks, so it was not taken. The
  1,024-set builds were not measured with this case.
* Allocator: the segment allocator stages up to 8 pointers off the bank
  stacks ahead of use, so a segment released after staging can be handed
  out after never-used ones that were already staged. Free lists in the
  Slice specification take released entries first. No case shows it; the
  segment model has no staging and does not check the order exactly.
* Error reports: a read that finds damaged segment pointers leaves their
  entries to the drop queued behind it. If a tag entry error clears the tag
  first, only its kind 2 entry is made, and if a chain cut makes the tag an
  orphan first, the pointers are logged when an eviction finds the orphan.
  A start or install that reads damaged pointers of another block in the same
  tag ID leaves them to that block's own read or eviction. A clean or
  clean-invalidate by address of a dirty block with damaged pointers drops
  the block, logs the pointers and completes with OKAY. Under a burst of
  pointer errors the tag pipeline's error queue sends one entry per damaged
  pointer, so it drains up to four cycles per queued drop and its credits can
  hold the pipeline briefly. The memory-side store's decision holds one
  damaged line behind the kind-11 entries of another, and a further line
  found meanwhile sets OVERFLOW instead of making entries (its errors are
  still counted). No case reaches that third line, and no top-level case sees
  a lost report. These were found by reading.
* Top-level suite: the miss bandwidth cases time their window by address
  handshakes, not by data beats, which moves the figure by a few cycles.
  Counter wrap has no case, because it needs over four billion events.
* The back-door error injector finds RAMs by fragments of their instance
  names, so renaming an instance makes those cases fail with the list of RAMs
  printed. The pointer RAM is 78 bits wide in the RTL against 76 in the
  Slice specification's RAM table, which may be tile padding.
* Coverage: 120 cases (the two traffic cases, ``c_idle_power``, the two
  pause and resume cases, the six ``idle_installs`` cases, the 50
  ``idle_after`` cases, the five ``idle_after_dirty_sets`` and
  ``_consecutive`` cases, the 30 ``idle_background`` cases, the 22
  ``idle_writes`` cases and the two ``minimum_reset_power_ups`` cases) run
  on builds without coverage, and the coverage figures leave out what only
  they reach. They are kept in a hand-written list
  (``TOP_TESTS_PLAIN_CASES``), because they compare the whole model state or,
  in the power-up cases, would write one coverage file per power-up.
  In the clean-clone run all 27 cover points of the checkers were hit,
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
