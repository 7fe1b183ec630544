============
Known issues
============

Every unit of the slice is written, has a unit testbench, and is wired into
the top level ``zf_slice`` in both variants. The slice initializes and passes
its smoke test (a write miss and two reads), but most top-level tests still
hang or fail. The list below gives, one line each, what is not built, what
fails, which target is missed and which weaknesses are known, with the reason.
Test cases that fail on the design as it stands are also named in
``dv/known_failures.txt`` so that the test run lists them apart.

Not built yet
=============

* Measurement of the four targets of the requirements: the target tests of
  the top-level suite exist but fail before or while they measure (see
  Failing tests).
* Coverage, formal invariants of the slice (segment ownership, bounded
  acyclic chains, one tag per block) and the planted-fault table: they join
  once every unit runs at the top level. The fault script exists, but no
  fault has been drawn yet: the draw is made once over all units, after the
  top-level tests pass.
* Synthesis, layout and equivalence runs: not set up.
* The C++ harness testbenches run under Verilator only, not under the
  four-state simulator: the adapter for the simulator's C++ flow is not
  written.

Failing tests
=============

* Top-level suite (``test-top``): 27 of 47 cases fail (13 of 25 in variant C,
  14 of 22 in variant U). Random traffic returns the two beats of a sector
  swapped on some raw hits right after an install, large footprints and
  growth with an empty pool still hang on the cycle watchdog, and the
  maintenance, recompression and most variant U cases fail. Fewer than a
  quarter of AR and AW pairs to one sector are accepted in the same cycle,
  which ``*_read_after_write_same_cycle`` requires.
* ``c_idle_power``: after 64 idle cycles the macros were enabled 342 times and
  design state changed in every cycle, against none, because background work
  and the units' status logic keep running.
* ``c_read_hit_latency``: a raw hit with no chain measured 12 cycles, which
  meets the target, but hits on chain links measured 17 to 24 cycles for 1 to
  8 links against 13 to 20, because every walk adds a fixed 5 cycles.
* ``c_dram_traffic`` and ``u_dram_traffic``: the traffic ratio cannot be
  measured while random traffic hangs, and the transaction model predicts a
  miss (see Targets).
* ``c_decompression_share`` passes with a share of 0, but on a 128 KiB
  footprint at 128 sets to keep the run short, not on the stated 1 MiB
  working set at full size.

* ``hit_primary_latency`` (``test-tag_pipe``): 6 cycles from lookup to the
  first port A command against the 4 of the unit budget, because the pointer
  read and its correction are registered before port A. At the top level the
  raw hit still meets 12 cycles.
* ``hit_chain_0_latency`` to ``hit_chain_7_latency`` (``test-tag_pipe``): a
  chain walk adds a fixed 5 cycles before the first node, because the walked
  operation returns through set read and compare.

Targets
=======

* DRAM traffic of variant U: the expected ratio on the mixed workload is 0.960
  against at most 0.7 (transaction model, ``make traffic-estimate``), because
  floats, random data and ascending integers stay raw under the word code and
  most SMT lookups miss the metadata cache. The Target workloads document
  gives the proposed change.
* Miss bandwidth: the miss engine is estimated at 15 to 20 bytes per cycle,
  short of 32, because one walker serves all MSHRs and installs are written
  one segment at a time. Not measured.
* Recompression rate: one job in flight takes about 42 cycles per block
  against the compressor's 8, because the controller waits for each step.

Incomplete units
================

* Tag pipeline: maintenance lookups are answered with SLVERR, background
  pause is not handled, the allocator reservation channel is tied off,
  orphaned tags are counted but not released, and a compressed block with a
  data error is not dropped.
* Tag pipeline: a victim that becomes a pending global victim while its
  install waits for a write-back slot is evicted anyway.
* Tag pipeline: untested paths include compressed hits, store-back, growth,
  evictions, SECDED errors and random traffic.
* Miss engine: the variant U paths (fills through the decompressor,
  write-backs through the compressor) are untested, and the unit testbench
  built for variant U fails 13 of 39 cases under the four-state simulator.
* Memory-side store: one request at a time (about 94 cycles per operation in
  its unit test), one waiting write-back at most, and the error paths are
  untested.
* Memory-side store: an SMT entry is updated when its run write is issued, so
  an evicted metadata line can reach DRAM before the block data it maps.
* Memory-side store: a write to a poisoned SMT entry treats the block as
  having no run, so the old run leaks.
* Upstream port: an R burst starts only after the entry's completion, and
  the answer of a by-address maintenance step is the OR of its answers.
* Control unit: errors are logged in handshake order, not event order.

Timing not yet checked
======================

* Upstream port: the 64-entry same-block compare runs from the AXI pins in
  the handshake cycle.
* Replacement engine: two paths (sequencer decision into the list flops, and
  read result through the write-queue match into the RAM address) are likely
  too long for 575 MHz.
* Tag pipeline: the set-local victim pick at the write stage and the walker's
  decode-to-next-address path.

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
* Unit testbenches run at 128 sets. The full size is covered by lint only.
