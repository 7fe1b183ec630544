============
Known issues
============

The slice is being built unit by unit. The shared definitions, the primitives
and the codec come first. Everything below is not built yet, so no test of it
has run.

* Upstream port (``zf_up_port``): not written, because its ordering rules wait
  for the Ordering models to be checked.
* Tag pipeline (``zf_tag_pipe``): not written, because its ordering rules wait
  for the Ordering models to be checked.
* Allocator (``zf_alloc``): not written, because it follows the primitives.
* Replacement engine (``zf_repl``): not written, because it follows the
  primitives.
* Recompression controller (``zf_recomp``): not written, because it needs the
  codec and the tag pipeline interface.
* Miss engine (``zf_miss``): not written, because its ordering rules wait for
  the Ordering models to be checked.
* Memory-side store (``zf_mem_store``): not written, because the expected DRAM
  traffic of the Target workloads must be computed first.
* Data array (``zf_data_array``): not written, because it follows the RAM
  wrappers and SECDED primitives.
* Control (``zf_ctrl``): not written, because it follows the units it
  controls.
* Top level (``zf_slice``): not written, because no unit below it exists yet.
* Transaction-level harness: not written, because it needs the top level.
* Coverage: not run, because it needs the top level and the harness.
* Formal invariants (segment ownership, acyclic bounded chains, one tag per
  block): not written, because the units they cover do not exist. Only the
  codec's round-trip proof is being written.
* Mutants: none drawn, because the units they are drawn from do not exist.
* Layout: not run, because it needs the top level.
