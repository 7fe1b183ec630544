===============
Ordering models
===============

The ordering rules of the upstream port, the tag pipeline, the miss engine and
the memory-side store are checked in two Murphi models before their RTL is
written. The message model follows the messages between the units for two
blocks that share a set. The tag pipeline model follows the pipeline cycle by
cycle with all the tables it reads. Both are explicit-state models checked with
rumur, which turns a model into a C verifier. They check ownership, data,
order and deadlock at the smallest sizes at which requests collide. The rules
they made necessary are listed under Decided rules, for the Slice
specification.

Message model
=============

The message model is ``dv/murphi/zf_messages.m``. It holds blocks A and B,
which map to one set. A step of the model is one message between two units, or
one pass of an operation through the tag pipeline taken as a whole. Every
receiving side is written as a case over its states, and a message that
arrives in a state that does not expect it stops the run with an error.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - State held by the model
   * - Upstream port
     - Request table with acceptance age, the predecessor with the same ID
       and direction, and the same-block hold. A by-address clean takes part
       like a request.
   * - Tag pipeline
     - The set's tag entries (valid, block, dirty, size 0 to 4,
       incompressible, pointer set). Lookups, installs, evictions and
       recompression starts and commits each take one atomic pass.
   * - Allocator
     - The segment pool, every pointer set with its owner, and the release
       fence, which holds a released pointer set until the data-array reads
       decided before the release have completed.
   * - Miss engine
     - MSHRs of kind miss, store-back and growth, with fill buffer, target
       list in acceptance order, reservation and recorded pointers. One
       write-back data slot and a write-back address table of two entries.
   * - Replacement engine
     - One pending global victim. Pools and ticks are not modelled, so a
       victim is any resident block that is not busy.
   * - Recompression
     - One recompression in flight with its abort flag.
   * - Downstream, variant C
     - Flat DRAM. Fills and write-backs complete in any order.
   * - Downstream, variant U
     - The memory-side store with the SMT entries in DRAM, a metadata cache
       of one line, three runs and an operation queue in arrival order. DRAM
       writes to one address may complete in either order.

Block A carries the data. Its value 0 is the all-zero block (size 0), value 1
compresses to one segment and value 2 is incompressible. Every write to A
writes the next value modulo 3, so a read that misses the last write before
it returns another value.
Block B holds value 1 throughout. Writes to B set its dirty bit but keep its
data. A flat reference memory is updated in acceptance order, and every read
must return the reference value that its block had when the read was accepted.

.. list-table:: Properties of the message model
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Check
   * - Ownership
     - Every pointer set has exactly one owner (a tag, an MSHR reservation or
       the write-back slot of an eviction) and none once released. The
       segment pool is never overdrawn. A block sits in at most one tag entry,
       one MSHR and one write-back table entry. A miss MSHR holds a block that
       is not resident. A store-back or growth install finds the pointers its
       MSHR recorded. In variant U every run in use has one owner.
   * - Data
     - Every read returns the reference value. A data command on a pointer
       set that has been released is an error.
   * - Order
     - R and B leave in acceptance order per ID and direction, checked
       against the acceptance age. Same-block requests are performed in
       acceptance order. An AR and an AW in one cycle are accepted read
       first, which the model covers by accepting them one after the other.
   * - Deadlock
     - Rumur's deadlock detection: a reachable state in which no rule can
       change the state is an error. Requests keep arriving while the
       request table has room, so a hang shows once the table has filled.

Several steps that only add interleavings are folded together.

* A response leaves as soon as every older response of its ID has left.
* MSHR targets are walked when they merge or when the fill arrives.
* Store-back and growth read and decompress the block when the MSHR opens.
  Nothing can release those segments meanwhile, because the MSHR keeps the
  block busy.
* After a recompression start, the segment read, the compression and the
  commit are one step. A hit or write between start and commit is still seen
  by the abort flag.
* The port D read of a write-back and its W beats are one step.
* A lookup that would leave the pipeline and be retried waits at its lookup
  until the cause is gone. In this model a refused lookup has no effect, so
  this equals a retry with a wake-up that is never lost. The tag pipeline
  model checks the wake-ups themselves.
* Write targets of an MSHR get their B response when they are walked. The
  Slice specification sends it after the install, which allows fewer orders.
* A miss whose block is in the write-back address table waits at its lookup.
  The Slice specification opens the MSHR and holds its downstream read, which
  gives the same order.
* Recompression takes segments even while a reservation waits. The Slice
  specification aborts it then, which allows fewer orders.

The model runs in six configurations, because all features at once give more
states than a run can cover in five minutes. The run script sets the
configuration through the constants at the top of the file.

.. list-table:: Message model runs
   :header-rows: 1
   :widths: 18 9 8 9 8 9 39

   * - Run
     - Variant
     - Tag entries
     - Segments
     - MSHRs
     - Requests
     - Content
   * - ``messages_merge``
     - C
     - 1
     - 9
     - 1
     - 4
     - Block A only. Misses, merging of up to four targets in any mix of
       reads and writes, store-back and growth with merged targets,
       recompression start, abort and commit against hits and writes.
   * - ``messages_storeback``
     - C
     - 1
     - 9
     - 2
     - 3
     - Block A only. The duplicate store-back case: two compressed read hits
       and a write while the first store-back is open.
   * - ``messages_collide``
     - C
     - 1
     - 9
     - 2
     - 2
     - A and B (B read only). Two misses in one set, installs that evict
       each other as set-local victims, dirty victims and their write-backs.
   * - ``messages_evict``
     - C
     - 1
     - 9
     - 1
     - 2
     - A and B (B read only). Everything in the message model except the
       second MSHR: cleans, global victims and the pending-victim table,
       set-local victims, the write-back table at the write stage, a miss
       waiting for a write response, the refusal of a second write-back,
       recompression.
   * - ``messages_pressure``
     - C
     - 2
     - 8
     - 1
     - 2
     - A and B resident together (B read only). Reservations that wait for
       reclaim, global victims and the background pause.
   * - ``messages_store_u``
     - U
     - 1
     - 9
     - 1
     - 2
     - Block A only, with evictions and metadata-line replacements at any
       time. Cleans and evictions with posted write-backs, misses that read
       through the store, SMT line write-back and refetch, run placement and
       growth.

All runs use one AXI ID, which is the strictest case for response order. The
segment count is chosen so that a one-entry set never waits for segments held
by an install that waits for that same entry. With 8 segments and one entry, a
store-back of A that waits for segments and a miss install of B that waits for
A as its set-local victim block each other. The full-size slice cannot reach
this state, because a set holds 32 entries and only 31 other MSHRs can keep
entries busy.

Tag pipeline model
==================

The tag pipeline model is ``dv/murphi/zf_tag_pipe.m``. One rule firing is one
clock edge, at which every stage moves: the write stage takes effect, the
compare stage passes its operation on or hands it to the walker, the set read
passes to compare, and the issue stage sends its operation to the set read if
no operation of its set is in the set read, compare or write stage or in the
walker. The issue stage then takes the next operation in source order:
installs, evictions, recompression commits, recompression starts and upstream
lookups.

Set 0 holds blocks 0 and 1 in a single chained slot, and set 1 holds block 2
in a single primary way. A lookup or eviction on set 0 while the slot is valid
finds a partial match and walks one node. The model has one MSHR, one
write-back table entry, one pending victim and one recompression. Between
clock edges the environment can accept an upstream request, return a fill,
complete the data commands of a hit, return a write response, pick a global
victim, offer a block for recompression and finish a compression. Each run
accepts at most four upstream requests (block 2 is only read), and starts over
from reset once the budget is spent and everything has drained.

.. list-table:: Properties of the tag pipeline model
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Check
   * - Ownership
     - A block held by an MSHR is not resident. No MSHR is taken twice. A
       set-local eviction never removes a picked global victim, and a picked
       victim is out of its pool. A block with a hit in flight is resident.
   * - Data
     - Each operation records the row version at its set read, and its write
       stage asserts that no other write reached the row in between (no lost
       row update). Every write toggles a data bit of its block, and a
       recompression commit that is not aborted must carry the data the
       block has now.
   * - Order
     - At most one operation per set between set read and write stage, walks
       included. Same-block requests issue in acceptance order unless the
       older one is parked in an MSHR.
   * - Deadlock
     - Rumur's deadlock detection. A request that waits for a wake-up that
       has passed, or an operation that can never leave the issue stage,
       leaves a state from which nothing changes.

What the models leave out
=========================

* Request bursts, sectors, byte strobes and SLVERR. Data is one value per
  block.
* Errors of every kind: downstream errors, SECDED and poisoned data, cut
  chains and orphaned tags.
* Whole-slice maintenance and invalidation by address. Only clean by address
  is in the message model, one at a time.
* Replacement pools, ticks, reference bits and the victim search bound. A
  global victim is any resident block that is not busy.
* The recompression queue. A block is offered and started in one step.
* The heap limit, heap exhaustion and the free-run stacks of variant U. The
  store has three runs, which never run out.
* Link node allocation, chain order and the victim pointer. The message model
  takes the first qualifying entry, and the tag pipeline model has one slot
  per set.
* In the tag pipeline model: compressed blocks, store-back and growth, cleans,
  and the walk that a set-local choice needs to reach a chained slot. Its
  issue stage holds one operation, so an operation that waits for its set
  also holds back operations on the other set. The Slice specification lets
  those pass.
* Liveness. Rumur's liveness check was tried on a message model
  configuration of 12.5 million states and on the tag pipeline model, and
  finished on neither within five minutes. Progress therefore rests on
  deadlock detection, which does not find a cycle of states that makes no
  progress.

Running the models
==================

You run both models with ``make model``. It needs the ``rumur`` package and a C
compiler, and stops with an error if rumur is not installed. The run script
``dv/murphi/run_models.sh`` writes each configuration to ``build/model/``,
generates its verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs
it with a limit of 300 seconds per run (``MODEL_TIMEOUT`` changes it). A run
that finds an error, does not finish or does not build fails, and the target
ends with the line ``model: N passed, M failed``. The verifier output, with any
error trace, is in ``build/model/<run>.log``.

``make model-faults`` runs the models with one rule at a time put back into
its unsafe form. Each of these runs passes only if it finds its counterexample,
so it shows that the checks can fail. Neither target is part of CI.

Results
=======

The figures below are from one ``make model`` on an 8-core machine shared with
other jobs. Time is the verifier's exploration time. Generating and compiling
the verifiers adds about 8 seconds per run, and the whole target took
2 minutes 24 seconds of wall time.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Run
     - States
     - Rules fired
     - Time (s)
     - Result
   * - ``messages_merge``
     - 616,359
     - 1,356,042
     - 3
     - no error
   * - ``messages_storeback``
     - 106,732
     - 235,303
     - 0
     - no error
   * - ``messages_collide``
     - 466,206
     - 1,501,482
     - 3
     - no error
   * - ``messages_evict``
     - 2,417,874
     - 9,667,332
     - 11
     - no error
   * - ``messages_pressure``
     - 3,437,586
     - 12,607,005
     - 18
     - no error
   * - ``messages_store_u``
     - 2,221,254
     - 9,820,474
     - 16
     - no error
   * - ``tag_pipe``
     - 24,053,415
     - 52,771,557
     - 36
     - no error

Decided rules
=============

The models needed these rules where the design left an order open or stated
a rule too weak to hold. The first four were tightened after a
counterexample.

1. An MSHR takes new targets only until it starts writing its block through
   port B. A lookup that finds it after that point leaves the pipeline and is
   retried when the MSHR frees, and it then hits the installed block.
2. The memory-side store may answer a write-back once the block's SMT entry is
   updated and its data write is issued. A DRAM write to an address (a run or
   an SMT line) is then issued only after every earlier write to that address
   has its response, and a freed run returns to a free stack only after its
   last read and its last write have completed.
3. The walker returns its operation to the set read stage directly, ahead of
   the operation that waits at the issue stage, which waits one more cycle.
   The walked operation owns its set's busy state, so it never waits for its
   own set.
4. A check that takes a resource, changes state or sends an operation away to
   wait for a wake-up is made at the write stage against the tables as they
   are in that cycle: a free MSHR, the write-back address table, the
   pending-victim table, busy and the abort flag. The compare stage may take
   only the tag match and the block-address match against the MSHRs, which the
   set-busy rule protects.
5. A by-address clean waits while an MSHR holds its block. Its port D read
   counts as a data command, so its block is busy and younger requests to it
   wait until the read is done. A clean does not set the abort flag.
6. A data-array read counts against the release fence from the write stage
   that decides it, even if its port issues it some cycles later.
7. An eviction hands its pointers to the write-back data slot at its write
   stage, and they are released through the fence when the port D read has
   completed.
8. A store-back or growth MSHR starts from the block's dirty bit and sets it
   when a write target merges. The install writes the result.

Counterexamples
===============

Every counterexample below was found with the rule in its first form and
disappeared with the decided rule. Each one is a directed top-level test
described in ``dv/tests/cases/ordering/``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 8 30

   * - Counterexample
     - Run
     - Rule
     - Test case
   * - A write merges into an MSHR after its block was written through port
       B, gets its B response, and is lost. A later read returns the older
       data.
     - ``fault_seal``
     - 1
     - ``mshr_merge_after_port_b_write.txt``
   * - Variant U: a clean and then an eviction of the same block put two
       write-backs into one run. DRAM completes them out of order and a read
       returns the older data.
     - ``fault_store_order``
     - 2
     - ``store_write_back_order.txt``
   * - A lookup in the walker needs the issue stage to re-enter, while an
       eviction of the same set waits there for the set that the walker
       keeps busy. The pipeline stops.
     - ``fault_replay``
     - 3
     - ``walker_replay_issue_stall.txt``
   * - Two misses to different sets in consecutive cycles both see the last
       free MSHR at compare, and the second takes an MSHR that is no longer
       free.
     - ``fault_mshr_view``
     - 4
     - ``mshr_taken_twice.txt``
   * - A miss sees its block in the write-back table at compare. The write
       response arrives before its write stage, and the miss then waits for
       a wake-up that has passed.
     - ``fault_table_view``
     - 4
     - ``writeback_response_before_write_stage.txt``
   * - An install chooses its set-local victim at compare. The replacement
       engine picks that block as a global victim before the write stage,
       and the install evicts a picked victim.
     - ``fault_pending_view``
     - 4
     - ``victim_picked_before_install_write.txt``

Faults of the design review
===========================

The models also find the faults that the Design review fixed when the fix is
taken out. These runs are part of ``make model-faults``, and the tests that
cover them are named in the Design review.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Run
     - Fix taken out
     - Counterexample found
   * - ``fault_mshr_first``
     - A lookup checks the MSHRs only when the tags miss
     - Two store-back MSHRs for one compressed block
   * - ``fault_miss_table``
     - A miss ignores the write-back address table
     - Read of stale DRAM behind a dirty eviction
   * - ``fault_refuse_in_table``
     - A second write-back of a block in the table is allowed
     - Two write-backs of one block land out of order
   * - ``fault_pause``
     - Background work pauses whenever no request arrives
     - A reservation waits for reclaim that has paused
