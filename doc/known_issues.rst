============
Known issues
============

Every unit of the slice is written and has a unit testbench, but the top level
that joins them does not run yet. The list below gives, one line each, what
is not built, what fails, which target is missed and which weaknesses are
known, with the reason. Test cases that fail on the design as it stands are
also named in ``dv/known_failures.txt`` so that the test run lists them apart.

Not built yet
=============

* Top level ``zf_slice`` and the shipped builds of variants C and U: the
  wiring of the units is in progress, so no test runs the slice end to end.
* Top-level tests (scoreboard runs, resets in mid-traffic, corner cases,
  ordering cases, design-review cases): they need the top level.
* Measurement of the four targets of the requirements: they are measured at
  the top level.
* Coverage, formal invariants of the slice (segment ownership, bounded
  acyclic chains, one tag per block) and the planted-fault table: they join
  once every unit runs at the top level. The fault script exists, but no
  fault has been drawn, because the draw is made once over all units.
* Synthesis, layout and equivalence runs: not set up.
* The C++ harness testbenches run under Verilator only, not under the
  four-state simulator: the adapter for the simulator's C++ flow is not
  written.

Failing tests
=============

* ``hit_primary_latency`` (``test-tag_pipe``): 7 cycles from lookup to the
  first port A command against the 4 the read-hit budget allows, because the
  data commands pass an idle queue stage.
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
* Tag pipeline: untested paths include write hits, compressed hits,
  store-back, growth, evictions, recompression, busy and pending skips,
  replays, SECDED errors and random traffic.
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
