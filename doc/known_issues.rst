============
Known issues
============

Every unit of the slice is written, has a unit testbench, and is wired into
the top level ``zf_slice`` in both variants. The memory-side store, the miss
engine's install and fill path, the recompression controller and the tag
pipeline's walk path have been rebuilt as pipelines with several operations in
flight, and each meets its rate in its unit testbench. Both variants pass the
basic, ordering, reset and small-footprint cases of the top-level suite, but
the slice hangs once misses pass the array's capacity, the tag pipeline does
not serve maintenance, and no block is recompressed at the top level. The list below gives, one line each, what is not
built, what fails, which target is missed and which weaknesses are known, with
the reason. Test cases that fail on the design as it stands are also named in
``dv/known_failures.txt`` so that the test run lists them apart.

Not built yet
=============

* Tag pipeline: maintenance lookups by address and the whole-slice walk are
  answered with SLVERR, so nothing is cleaned or invalidated. The upstream
  port frees a maintenance step only on a DONE pass.
* Tag pipeline: background pause and drain from the control unit are not
  honoured, and the allocator reservation channel is tied off.
* Memory-side store: a metadata-cache miss stops new lookups until its line
  is installed, so there is no hit under miss and one line fetch at a time.
  Operations already past the lookup continue.
* Clock gating: no datapath register group is gated through ``zf_clock_gate``.
  Gates on the tag pipeline's registers were tried and withdrawn, because the
  synthesis lint then reported same-edge races on the gated registers.
* Coverage, formal invariants of the slice (segment ownership, bounded acyclic
  chains, one tag per block), layout and equivalence runs: they join once
  every unit runs at the top level.
* The C++ harness testbenches run under Verilator only, not under the
  four-state simulator.

Failing tests
=============

Variant C (``test-top``):

* ``c_random_large_footprint``, ``c_growth_empty_pool``, ``c_dram_traffic``,
  ``c_tick_backlog``, ``c_reservation_wait_idle``,
  ``c_pending_victim_set_local``, ``c_victim_search_busy_pool`` and
  ``c_writeback_bandwidth`` hang once the misses pass the array's capacity.
  The replacement state holds no tag bits, so a global victim reaches the tag
  pipeline with tag 0, the write stage answers that the victim was dropped,
  and every pick loses a valid tag from the pools until they are empty.
* ``c_victim_picked_before_install_write`` and ``c_walker_replay_issue_stall``
  stop on the pool list checker, because a tag lost in that way is later taken
  as a set-local victim and the engine relinks its stale neighbours.
* ``c_maint_by_address``, ``c_whole_clean_compare``, ``c_flush_full_queues``,
  ``c_flush_background_pause`` and ``c_writeback_same_block_order`` fail
  because maintenance lookups are not served (see Not built yet).
* ``c_read_hit_latency``, ``c_hit_during_recomp`` and ``c_storeback_duplicate``
  see no recompression: no block ever changes pool in these runs, so nothing
  is offered to the recompression queue. The cause is not yet traced. The
  compressed read of ``c_read_hit_latency`` is therefore a raw hit, and the
  compressed-hit latency is not measured.
* ``c_chained_miss_bandwidth``: 14.54 bytes per cycle of fills into sets with
  full chains against 32.
* ``c_idle_power``: no macro is enabled in the idle window, but the model's
  state still changes in 43 of 64 idle cycles. One source, a checker sequence
  of the tag-miss interface, was rewritten to rest while empty; the remaining
  source is not yet found.
* ``c_pool_lockstep`` and ``u_pool_lockstep``: at request 842 the model
  expects a tick promotion of tag 992 from pool 0 to pool 1 and the design
  picks it as a victim. The design reports no tick promotion or demotion in
  the whole run. Not traced; it is the likely reason why no block is offered
  for recompression.
* ``c_set_local_victim_rotation``: 31 write-backs for 32 dirty blocks of one
  set evicted by 32 misses, so one dirty block is not written back or not
  evicted. This case passed on a build of the design review cases before the
  last tag pipeline and miss engine changes were merged, so it is a
  regression. Not traced.
* ``c_mshr_target_order``: no growth install is seen when a write is merged
  behind a read miss of a compressed block.

Variant U (``test-top``):

* The cases that fill the array, maintenance and recompression fail as in
  variant C (``u_random_large_footprint``, ``u_growth_empty_pool``,
  ``u_maint_by_address``, ``u_flush_full_queues``, ``u_hit_during_recomp``,
  ``u_tick_backlog`` and the others named in ``dv/known_failures.txt``).
* ``u_mshr_taken_twice``: the case never sees 31 fills outstanding at once
  in variant U. Not traced.
* ``u_whole_clean_compare``, ``u_reset_write_read_back``,
  ``u_heap_high_run_base``, ``u_evict_then_read`` and ``u_dram_traffic`` stop
  on the block-transfer handshake assertion: the miss engine changes a
  transfer request while it waits for ready.
* ``u_heap_growth``, ``u_run_4k_boundary``, ``u_heap_exhausted`` and
  ``u_writeback_same_block_order`` fail with the whole-slice clean of variant
  C, so no block reaches the heap.
* ``u_store_line_after_data`` moves too few write-backs to show the order of
  SMT line writes at the top level. The unit case ``line_after_block_data`` of
  ``test-mem_store`` shows it.
* ``u_chained_miss_bandwidth``: 0.42 bytes per cycle against 32.

Targets
=======

* DRAM traffic of variant U: not measured on the RTL, because both builds
  hang in the write pass of ``c_dram_traffic`` and ``u_dram_traffic``. The
  transaction model gives 0.960 against at most 0.7 (``make
  traffic-estimate``), because floats, random data and ascending integers
  stay raw under the word code and most SMT lookups miss the metadata cache.
  The Target workloads document gives the breakdown.
* Compressed-hit latency: not measured, because no block is recompressed at
  the top level (see Failing tests). Raw hits meet their target: 10 cycles
  without a chain and 11 to 18 for 1 to 8 links (``make test-top``,
  ``c_read_hit_latency``).
* Decompression share: ``test-top-full`` reports 0 on the 1 MiB working set
  at 1,024 sets, which meets the target only because no block is compressed
  at the top level. The figure says nothing yet about the selective
  recompression policy.
* Idle power: see Failing tests.
* Miss bandwidth into sets with full chains: 14.54 bytes per cycle against 32
  (``c_chained_miss_bandwidth``) and 0.42 in variant U. Fills of distinct
  blocks into empty sets meet 32.00 in variant C (``c_miss_bandwidth_58``);
  the variant U figure is not measured.
* Clock: the full-size slice misses 575 MHz at the slow corner in both
  variants (``make synth``, see Timing).
* CI time: ``make ci`` on a clean clone took 22 minutes 28 seconds on an idle
  8-core machine against the aim of ten, mostly the two top-level builds, the
  smoke-test build and the planted faults.

Timing
======

``make synth`` stops at the default register-array limit of 4,096 bits on the
tag pipeline's replay queue (16 entries of 419 bits), which is not behind the
RAM wrapper. With the limit raised to 65,536 bits, both variants synthesize
and miss the clock.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack, C (ps)
     - Slack, U (ps)
   * - Tag pipeline write-stage operation into the pointer RAM address
     - -4,586
     - -4,624
   * - Tag pipeline walker into the pointer RAM address
     - -4,442
     - -4,396
   * - Tag pipeline write stage into the set RAM, link RAM, miss engine,
       recompression controller, upstream port and data array
     - -1,448 to -1,736
     - -1,716 to -3,414
   * - Upstream port, AXI address pins through the same-block compare
     - -959
     - -1,144
   * - Replacement engine sequencer into the list registers
     - -1,185
     - -1,231
   * - Replacement engine lists into the state RAM address
     - -1,375
     - -1,651

These slacks are taken before buffering, so wide nets (one cell driving about
50 macro pins) make them pessimistic. The layout estimate of the tool gives
-1,188 ps (C) and -1,336 ps (U). Hold was not timed.

Weaknesses
==========

* Tag pipeline: a finished walk can wait up to 3 cycles for the write stage
  under load, and a chained hit with two partial matches in one node, or a hit
  whose early pointer read lost the port, takes 2 more cycles. Row writes of
  one bank now issue every 5 cycles instead of 4.
* Tag pipeline: a dirty set-local victim whose write-back slot was granted is
  still evicted if it becomes a global victim between the pending check and
  the busy mark.
* Tag pipeline: a data-error drop flags only the beats sent after the damaged
  segment arrives.
* Miss engine: ``query_resp_ready`` stays in the tag-miss interface, held
  high and asserted so, because removing it needs a change on the tag
  pipeline side.
* Miss engine: raw variant U fills bypass the fill decompressor, and the fill
  rate of compressed variant U fills is not measured.
* Recompression controller: a start or commit register loads only when empty,
  so at most one start or commit leaves every two cycles.
* Memory-side store: a write to a poisoned SMT entry leaks the old run. Each
  write-back that updates a cached line restarts one lookup. The eight write
  data slots are flops, not a RAM behind the wrapper.
* Upstream port: with one table entry left, an AR and AW pair can wait up to
  16 cycles so that both are taken together.
* The specification states that an eviction carries the victim's tag bits,
  but the replacement state holds none.
* Planted faults: two survivors are waived. M23 (variant U address range of
  the upstream port) survives because the upstream port testbench builds
  variant C only. M21 (write response of the memory-side store) is judged
  equivalent by reading, because the store's write-response ready is always
  high, but no equivalence proof was run.
* Memory-side store: ``m_axi_bready`` is held high by logic that reduces to a
  constant (``!b_valid_q || b_valid_q``).
* Style: ``zf_mem_store_pipe`` is about 860 lines, above the split the house
  style asks for.
* Repeated code: the design review cases repeat blocks of the corner cases
  and of each other, the memory-side store's top, pipeline and miss modules
  share runs of lines, and ``zf_miss_finish`` repeats a block of
  ``zf_miss_mshr``.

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
* The message ordering model is checked in six configurations, none with every
  feature at once, and neither model has a liveness check.
* Unit testbenches run at 128 sets. The full size is covered by lint, by the
  decompression share run of ``test-top-full`` and by synthesis.
