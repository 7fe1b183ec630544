=============
Design review
=============

The plan of the slice was reviewed before design work by reviewers who had no
part in it and were given only the requirements and the plan, and who worked
concrete cases through it to find faults they could show. Every finding below
was accepted and its fix is part of the Slice specification. Rows 1 to 16 come
from the first review of the plan and rows 17 to 22 from a second review of the
revised plan. Rows 23 to 28 come from a later review of the specification by
model checking. Each is a counterexample that the Ordering models found with
the rule as first written (see the Ordering models, section Counterexamples).

A finding is critical when its case loses or corrupts data, hangs the slice or
breaks the AXI protocol, and major when it misses a stated target or wastes
capacity. The last column names every test that covers the case now: a case of
a unit test target, a run of ``make model`` or ``make model-faults``, or a case
of the model test ``test-model``. Where a test covers only part of the case,
the part is named. Every row also names the top-level cases that run it, each
a case of ``test-top`` at 128 sets named with the prefix of its variant
(``c_`` or ``u_``). Every case named here is registered and runs in the suite,
and no row is without one. Cases that fail on the design as it stands are
named in the Known issues.

For rows 10, 11 and 19 the testbench plants a double-bit error by back door,
flipping two bits of one code word in the RAM model behind the RAM wrapper.
In variant U the cases of rows 7, 8, 12 and 26 first write every block they
later fill, because a block that was never written moves no data.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 35 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 1
     - Two reads hit one compressed block and each opens a store-back MSHR. A
       write merges into the first, which installs raw. The second then
       installs its older image, so the write is lost and the compressed
       segments are released twice.
     - critical
     - A lookup merges into any MSHR that holds its block. A store-back opens
       only when none does. An install checks that the tag still holds the
       pointers its MSHR read and releases exactly those.
     - ``make model`` run ``messages_storeback`` (no error with the fix) and
       ``make model-faults`` run ``fault_mshr_first`` (two store-back MSHRs for
       one block without it). Top level: ``c_storeback_duplicate`` and
       ``u_storeback_duplicate``
   * - 2
     - A read misses and a write to the same block merges into its MSHR. The
       fill merges the write first, so the older read returns the younger
       write's bytes. A growth MSHR has the same fault.
     - critical
     - Targets are performed on the fill buffer in acceptance order, and each
       read is answered before any younger write is merged.
     - ``test-miss`` cases "read, write, read in a miss MSHR" and "write, read,
       write in a growth MSHR" on the miss engine alone, and ``make model`` run
       ``messages_merge``. Top level: ``c_mshr_target_order`` and
       ``u_mshr_target_order``
   * - 3
     - A global victim is picked and unlinked. Before its eviction, an install
       in the same full set takes it as the set-local victim. The eviction
       then removes the new block, or a refused eviction links the tag a
       second time and the pool lists lose members until victim picks hang.
     - critical
     - Picked victims wait in a pending table that set-local choice and
       recompression starts skip. Commands by tag ID carry the tag bits and
       are dropped when the entry holds another block. Removals are reported
       from the write stage, and a set-local eviction with its install is one
       engine operation.
     - Part: ``make model`` runs ``messages_evict`` and ``tag_pipe`` and
       ``make model-faults`` run ``fault_pending_view`` cover the order of
       picks, set-local choices and evictions. ``test-repl`` cases
       ``mix_idle_1`` to ``mix_long_5`` cover refused and dropped evictions of
       picked victims against the pool model. Top level:
       ``c_pending_victim_set_local`` and ``u_pending_victim_set_local``
       (installs into a full set while reclaim picks victims, then every pool
       empty after a clean-invalidate)
   * - 4
     - An eviction invalidates a dirty block, which reaches the write-back
       buffer a few cycles later. A miss to the block in between finds no
       write-back entry and reads the stale memory copy.
     - critical
     - The eviction takes its write-back slot and address-table entry in its
       write stage, or is refused. Misses match the table until the write
       response.
     - Part: ``test-miss`` case "miss behind a write-back" covers the held
       downstream read. ``make model`` run ``messages_evict`` and
       ``make model-faults`` run ``fault_miss_table`` cover the order. Top
       level: ``c_evict_then_read`` and ``u_evict_then_read``
   * - 5
     - Eight write-back slots held until the write response move 1 KiB per
       round trip: 16.5 bytes per cycle at 100 ns and about 5 at 200 cycles,
       against 32 needed.
     - major
     - A slot frees at its last W beat. The address stays in a 32-entry table
       until the response.
     - Top level: ``c_writeback_bandwidth`` (write-back bytes per cycle of a
       dirty-eviction stream at 100 ns, against 32)
   * - 6
     - In variant U a write stream whose fills evict dirty blocks needs one
       compression per fill. Sharing the recompression compressor at 8 cycles
       a block caps fills at 16 bytes per cycle and starves recompression.
     - major
     - A second compressor serves variant U write-backs.
     - Top level: ``u_write_stream_bandwidth`` (the same stream in variant U)
   * - 7
     - With full 8-node chains a miss reads 8 nodes and its install walks them
       again, 17 cycles of one link RAM per miss, and a single set RAM needs 5
       accesses per miss. Both fall short of the miss rate.
     - critical
     - The set row holds a valid bit and a partial tag for every chained slot,
       so misses walk only on a partial match and installs find free slots
       without a walk. Set and link RAMs are split into four banks, each link
       bank with its own walker and node list.
     - Top level: ``c_chained_miss_bandwidth`` and ``u_chained_miss_bandwidth``
       (block data bytes per cycle of fills into sets with full chains,
       against 32)
   * - 8
     - Four head moves, an insert and a victim pick take about 10 cycles of a
       single-port pool RAM per miss, while misses arrive every 4 cycles.
     - major
     - Pool link RAMs are banked by tag ID and the next two IDs behind every
       head are held in flops. Backlog is counted.
     - Part: ``test-repl`` case ``stream_rate`` measures tick and insert pairs
       with victim picks on the engine alone against a limit of 4 cycles per
       pair. Top level: ``c_tick_backlog`` and ``u_tick_backlog`` (block data
       bytes per cycle of fills of a miss stream, against 32, and background
       work settled after it)
   * - 9
     - The lowest non-empty pool holds only busy blocks (growth MSHRs waiting
       for segments). The rotation bound runs out, idle blocks in higher pools
       are never tried, and growth waits forever.
     - major
     - After its per-pool bound the search moves on to the next pool.
     - Part: ``test-model`` case ``victim_search_bounds`` (a pool 0 of busy
       blocks, the victim found in pool 2 after 97 rotations, model only) and
       ``test-repl`` case ``rotation_bound`` (the engine leaves a pool of busy
       blocks after 97 rotations). Top level: ``c_victim_search_busy_pool`` and
       ``u_victim_search_busy_pool`` (32 growths at once on a full array, with
       no check that pool 0 is empty)
   * - 10
     - A double error hides a tag entry's size and valid bit. Pointers past the
       true size are stale but check clean, and never-written pointer words
       are arbitrary, so releasing them gives one segment two owners.
     - critical
     - The entry is cleared, nothing is released and its storage is counted as
       leaked.
     - Top level: ``c_tag_entry_double_error`` and
       ``u_tag_entry_double_error`` (a primary entry of a dirty block damaged,
       then read)
   * - 11
     - A double error in a link next pointer cuts off a node holding dirty
       block A (value v1). A is fetched again, written to v2 and written
       back. Later the cut-off tag is evicted and writes v1 over v2.
     - critical
     - An eviction of a chained tag walks its chain first. A tag no longer on
       the chain is dropped without write-back, its storage released and
       counted.
     - Top level: ``c_link_double_error_orphan`` and
       ``u_link_double_error_orphan`` (the link of a node holding two dirty
       blocks damaged, one of them written again and evicted, then the array
       refilled so that reclaim picks the cut-off tags)
   * - 12
     - With full MSHRs and a full recompression queue, a write waiting in the
       request table is performed after the whole-slice walk has passed its
       set, answered OKAY and erased by the reinitialization. Segments still
       in the release fence reach the rebuilt free lists twice.
     - critical
     - After acceptance stops, the operation waits for the request table,
       MSHRs, tick backlog, recompression, write-back reads and release fence
       to empty before it walks and reinitializes.
     - Part: ``test-ctrl`` cases ``maint_whole_MAINT_CLEAN``,
       ``maint_whole_MAINT_INVALIDATE`` and
       ``maint_whole_MAINT_CLEAN_INVALIDATE`` check on the control unit alone
       that the walk starts only after the drain and that reinitialization
       follows the write-backs. Top level: ``c_flush_full_queues`` and
       ``u_flush_full_queues``
   * - 13
     - In variant U a reset restarts the bump pointer, which hands block X's
       old run to block Y while the SMT in memory still maps X there. A read
       of X returns Y's data.
     - critical
     - The first enable after reset clears the SMT region and resets the heap
       before upstream acceptance opens.
     - Part: ``test-mem_store`` case ``smt_clear`` (stale SMT entries cleared
       by the enable after a reset, every block then reads zero). Top level:
       ``u_reset_mid_traffic`` and ``u_reset_write_read_back`` (reset under
       traffic, then new blocks written over the old heap, read back and
       decoded through the SMT)
   * - 14
     - Per-size free stacks never merge. A block written back at sizes 1, 2, 3
       and 4 in turn holds 10 heap segments, and write-backs hang on a heap
       that is mostly free.
     - critical
     - A first placement takes a run of exactly its size, a later growth a run
       of capacity 4, and a shrinking block keeps its run, so no block needs
       more than 7 segments. Exhaustion waits, logs, raises the interrupt and
       continues when the heap limit is raised.
     - ``test-mem_store`` cases ``growth`` (one block written back at sizes 1
       to 4 in turn and shrunk, at most 7 segments in two runs) and
       ``heap_exhaustion``, and ``test-model`` cases ``store_run_life``,
       ``run_allocation`` and ``heap_exhaustion``. Top level: ``u_heap_growth``
       and ``u_heap_exhausted``
   * - 15
     - A metadata cache keeping one entry per way reads a 32-byte SMT line for
       nearly every miss. That alone is 0.25 of an uncompressed block and
       puts the mixed workload at 0.95 to 1.0 of the uncompressed build.
     - critical
     - The metadata cache holds whole SMT lines. The expected ratio of the
       stated workload is computed with the C++ codec and model before the
       store RTL is written.
     - Top level: ``u_dram_traffic``, with ``c_dram_traffic`` as the reference
   * - 16
     - A miss stream ends with a full recompression queue and a tick backlog.
       At 8 cycles a block, SRAM macros are still enabled at idle cycle 64.
     - critical
     - Background work pauses after 16 cycles without an upstream request,
       finishes the operation in flight and resumes with the next request.
     - Part: ``test-ctrl`` case ``background_pause`` (pause 17 to 20 cycles
       after the last request) and ``test-recomp`` cases ``pause`` (the job in
       flight ends with a cancelled commit) and ``pause_ends_jobs`` (paused
       within 32 cycles with the job table nearly full). Top level:
       ``c_idle_power``
   * - 17
     - In variant U a 3-segment run bump-allocated at heap bytes 4032 to 4127
       crosses a 4 KiB boundary, so its burst breaks the AXI rule.
     - critical
     - When a bump allocation would cross a boundary, the 1 to 3 segments
       before it are pushed onto the stack of that capacity and the run starts
       at the boundary. The heap bound counts these remainders.
     - ``test-mem_store`` case ``four_k_rule`` and ``test-model`` case
       ``run_allocation``. Top level: ``u_run_4k_boundary``
   * - 18
     - A whole-slice flush stops acceptance, so 16 cycles later background
       work pauses while the flush waits for the tick backlog and
       recompression to drain, and the slice hangs. A miss waiting for
       segments with no further request pauses reclaim the same way.
     - critical
     - Background work may pause only when the request table and MSHRs are
       empty, no reservation is waiting and no maintenance operation is
       active, in addition to the 16 quiet cycles.
     - ``test-ctrl`` cases ``pause_needs_idle`` (no pause while an MSHR is in
       use or maintenance runs), ``pause_waits_reservation`` and the
       ``maint_whole_*`` cases (no idle pause during a whole-slice operation),
       ``make model`` run ``messages_pressure`` and ``make model-faults`` run
       ``fault_pause`` (reclaim paused under a waiting reservation). Top level:
       ``c_flush_background_pause`` and ``u_flush_background_pause``,
       ``c_reservation_wait_idle`` and ``u_reservation_wait_idle``
   * - 19
     - A double-bit data error turns into valid data: recompression encodes
       the damaged word into a clean image, a masked write re-encodes it with
       a fresh code, and a write-back sends it to memory with no error.
     - critical
     - Recompression aborts and leaves the block raw. A masked write keeps the
       word uncorrectable with a poisoned code and answers SLVERR. A write-back
       with a damaged word is not sent, is logged and raises the interrupt,
       and memory keeps the older value (a stated limitation).
     - On the units alone: ``test-recomp`` case ``abort_uncorrectable``,
       ``test-data_array`` case ``double_error_masked_write_poisoned`` (the
       poisoned code, not the SLVERR answer) and ``test-miss`` case "damaged
       write-back" (not written, logged). Top level: ``c_data_error_recomp``,
       ``c_data_error_masked_write`` and ``c_data_error_write_back``, and the
       same three in variant U
   * - 20
     - A dirty block is cleaned and its write-back is outstanding. The block is
       written again and evicted, and the second write-back uses another AXI
       ID. Memory can apply them out of order and keep the older data.
     - critical
     - An eviction or clean of a dirty block whose address is in the
       write-back address table is refused and retried when that write
       response arrives.
     - ``test-miss`` case "second write-back refused" (refusal and retry after
       the response), ``make model`` run ``messages_evict`` and
       ``make model-faults`` run ``fault_refuse_in_table``. Top level:
       ``c_writeback_same_block_order`` and ``u_writeback_same_block_order``
   * - 21
     - A 32-bit SMT entry leaves 26 bits for the run base, which limits the
       heap to 2 GiB.
     - major
     - SMT entries are 64 bits with a 40-bit run base, four to a line. The
       metadata cache holds 128 lines of 4 entries in 32 sets of 4 ways.
     - Part: ``test-model`` cases ``smt_entry_packing`` and
       ``stack_spill_refill`` (run bases far above 26 bits in SMT entries and
       stack beats, model only). Top level: ``u_heap_high_run_base`` covers
       only SMT, heap and stacks placed near the top of the 48-bit space,
       because a run base above 26 bits needs more than 2 GiB of heap
   * - 22
     - A full set always replaces the first entry of its tail node. One slot
       thrashes while dead blocks elsewhere in the set never leave.
     - major
     - The set row holds a 5-bit victim pointer over the 32 entries. The
       set-local victim is the first valid, idle entry at or after it that is
       not a pending victim, and the pointer moves past it.
     - Part: ``test-model`` case ``victim_pointer_rotation`` (model only). Top
       level: ``c_set_local_victim_rotation`` (variant C, where the write-back
       address shows the victim)
   * - 23
     - A write merges into an MSHR after the MSHR has started writing its block
       through port B. It is merged into the fill buffer and gets its B
       response, but the installed block misses it, so a later read returns
       the older data.
     - critical
     - An MSHR takes targets only until its port B write starts. A later
       lookup leaves the pipeline, is retried when the MSHR frees and hits the
       installed block.
     - ``make model`` run ``messages_merge`` (no error with the fix) and
       ``make model-faults`` run ``fault_seal``. Top level:
       ``c_mshr_merge_after_port_b_write`` and
       ``u_mshr_merge_after_port_b_write``
   * - 24
     - In variant U a clean and then an eviction of one block put two
       write-backs into the same run. The store answers the first once its
       data write is issued, so both writes are in DRAM together, complete
       out of order and leave the older data.
     - critical
     - A DRAM write to a run or an SMT line is issued only after every earlier
       write to it has its response. A freed run is reused only after its
       last read and its last write.
     - ``make model`` run ``messages_store_u`` and ``make model-faults`` run
       ``fault_store_order``. Top level: ``c_store_write_back_order`` and
       ``u_store_write_back_order``
   * - 25
     - A lookup in the walker must pass the issue stage again, where an
       eviction of the same set waits for the set that the walker keeps busy.
       Neither can move, and the pipeline stops.
     - critical
     - The walker returns its operation to the set read stage directly, ahead
       of the operation at the issue stage. The walked operation never waits
       for its own set.
     - ``make model`` run ``tag_pipe`` and ``make model-faults`` run
       ``fault_replay``. Top level: ``c_walker_replay_issue_stall`` and
       ``u_walker_replay_issue_stall``
   * - 26
     - Two misses to different sets in consecutive cycles both see the last
       free MSHR at their compare stage, and the second takes an MSHR that is
       no longer free.
     - critical
     - Every check that takes a resource, changes state or sends an operation
       away to wait is made at the write stage against the tables of that
       cycle. The compare stage takes only the tag matches and the MSHR
       block-address match.
     - ``make model`` run ``tag_pipe`` and ``make model-faults`` run
       ``fault_mshr_view``. Top level: ``c_mshr_taken_twice`` and
       ``u_mshr_taken_twice``
   * - 27
     - A miss sees its block in the write-back address table at its compare
       stage. The write response arrives before the miss reaches its write
       stage, and the miss then waits for a wake-up that has already passed.
     - critical
     - As in row 26, the write-back address table is checked at the write
       stage.
     - ``make model`` run ``tag_pipe`` and ``make model-faults`` run
       ``fault_table_view``. Top level:
       ``c_writeback_response_before_write_stage`` and
       ``u_writeback_response_before_write_stage``
   * - 28
     - An install chooses its set-local victim at its compare stage. The
       replacement engine picks that block as a global victim before the
       install's write stage, and the install evicts a picked victim.
     - critical
     - As in row 26, busy and the pending-victim table are checked at the
       write stage.
     - ``make model`` run ``tag_pipe`` and ``make model-faults`` run
       ``fault_pending_view``. Top level:
       ``c_victim_picked_before_install_write`` and
       ``u_victim_picked_before_install_write``
