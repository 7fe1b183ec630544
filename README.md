# Zofingen-LLC

Zofingen-LLC is a compressed system-level cache slice for a many-core server
SoC. It sits between the cluster L2s and a DDR5 controller: an AXI4 256-bit
slave upstream, an AXI4 256-bit master downstream and APB4 for control, all on
one clock of 575 MHz. Blocks of 128 bytes are stored as 0 to 4 segments of 32
bytes in a 2 MiB data array, reached through primary and chained tags, and a
word-granular LZ codec compresses blocks as they leave their replacement pool.
Variant C decompresses before the downstream port. Variant U moves compressed
blocks to a memory-side store that keeps a sector mapping table in DRAM.

```
            AXI4 slave (256)                         APB4
                  |                                    |
           +--------------+                      +-----------+
           | zf_up_port   |                      |  zf_ctrl  |--> irq
           +--------------+                      +-----------+
                  |                                    |
           +--------------+   +----------+   +---------------+
           | zf_tag_pipe  |---| zf_alloc |   |   zf_repl     |
           +--------------+   +----------+   +---------------+
              |       |                              |
              |   +---------+   +---------------+   +-----------+
              |   | zf_miss |---| zf_compressor |---| zf_recomp |
              |   +---------+   | zf_decompr.   |   +-----------+
              |       |         +---------------+
           +----------------+        |
           | zf_data_array  |   (variant U) zf_mem_store
           +----------------+        |
                                AXI4 master (256)
```

## Status

Every unit is written and tested on its own, and the top level `zf_slice`
joins them in both variants. The slice initializes and passes its smoke test,
but most tests of the top-level suite still fail, so the slice is not yet
usable.

| Part | State |
|---|---|
| Specification, codec format, interface and register map, ordering models | written (`doc/`) |
| Shared package, unit interfaces, SECDED, RAM and clock-gate wrappers | RTL with unit tests |
| Compressor and decompressor | RTL with a unit testbench against the C++ codec and bounded proofs |
| Every cache unit and the memory-side store | RTL with unit tests |
| Top level `zf_slice`, variants C and U | wired; smoke test passes, 27 of 47 top-level cases fail |
| C++ harness, C++ codec, transaction model | with self-tests |
| Coverage, formal invariants of the slice, mutants, layout | not yet run |

Everything not built, failing or not met is in the known-issues list
(`doc/known_issues.rst`).

## Results

| Figure | Value | Measured by |
|---|---|---|
| Compressor, last input beat to result | 5 cycles | `make test-codec` |
| Compressor throughput | one block every 8 cycles | `make test-codec` |
| Decompressor, last segment to first output beat | at most 4 cycles | `make test-codec` |
| Data array, command to response without conflict | 4 cycles | `make test-data_array` |
| Replacement engine, tick and insert stream | 3.05 cycles per pair | `make test-repl` |
| Raw read hit, no chain, AR handshake to first R beat | 12 cycles | `make test-top` (`c_read_hit_latency`, which fails on chained hits) |
| Decompressed share of read hits, 128 KiB footprint at 128 sets | 0 | `make test-top` (`c_decompression_share`; a reduced form of the stated 1 MiB workload) |

The other targets of the requirements are not measured yet. The expected DRAM
traffic ratio of variant U on the mixed workload is 0.960 against the target
of at most 0.7. It was computed with the transaction model (`make
traffic-estimate`), not measured on the RTL. The Target workloads document
gives the breakdown and the proposed change.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (every unit
test; it ends with a line `total: N passed, M failed`) and `make elab` (the
synthesis lint). The SystemVerilog unit testbenches also run under the team's
four-state simulator (`test-sim`). `make formal` runs the SymbiYosys proofs and `make model`
the Murphi ordering models; neither is part of CI yet. Test cases that fail
on the design as it stands are named in `dv/known_failures.txt` and listed
with their reasons in the known-issues list. The commands of the
team's synthesis, simulation, layout and equivalence tools are kept in
`tools/` (see its README).

Requirements: Verilator 5, slang, Yosys with SymbiYosys, g++ with C++17, GNU
make, and for `make model` the Debian package rumur.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and the `.f` file lists |
| `dv/` | testbenches, C++ codec and transaction model, formal jobs, Murphi models, test cases |
| `doc/` | specification, codec format, interface specification, workloads, test plan, design review, known issues |
| `sw/` | register header |
| `tools/` | make include and notes for the team's EDA tools |
