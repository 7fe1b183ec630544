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
joins them in both variants. The memory-side store, the miss engine's install
and fill path, the recompression controller and the tag pipeline's walk path
run several operations at once and meet their rates in their unit
testbenches. Both variants pass the basic, ordering, reset and
small-footprint cases of the top-level suite, but the slice hangs once misses
pass the array's capacity, the tag pipeline does not yet serve maintenance,
and no block is recompressed at the top level. The slice is not yet usable.

| Part | State |
|---|---|
| Specification, codec format, interface and register map, ordering models | written (`doc/`) |
| Shared package, unit interfaces, SECDED, RAM and clock-gate wrappers | RTL with unit tests |
| Compressor and decompressor | RTL with a unit testbench against the C++ codec and bounded proofs |
| Every cache unit and the memory-side store | RTL with unit tests |
| Top level `zf_slice`, variants C and U | wired; 34 of 82 top-level cases pass (18 of 41 in C, 16 of 41 in U) |
| C++ harness, C++ codec, transaction model | with self-tests; the model is compared with the design's pool movements |
| Planted faults | 30 active rows in `dv/mutants/table.tsv`, run in `make ci`; 2 waived |
| Full-size synthesis | stops at the flow's register-array limit on one tag pipeline queue; with the limit raised, both variants miss 575 MHz |
| Coverage, formal invariants of the slice, layout | not yet run |

Everything not built, failing or not met is in the known-issues list
(`doc/known_issues.rst`).

## Results

Unit and top-level tests run at 128 sets unless the size is given.

| Figure | Value | Requirement | Measured by |
|---|---|---|---|
| Compressor, last input beat to result | 5 cycles | | `make test-codec` |
| Compressor throughput | one block every 8 cycles | | `make test-codec` |
| Decompressor, last segment to first output beat | at most 4 cycles | | `make test-codec` |
| Data array, command to response without conflict | 4 cycles | | `make test-data_array` |
| Replacement engine, tick and insert stream | 3.05 cycles per pair | one miss every 4 cycles | `make test-repl` |
| Recompression on a full queue of compressible blocks | 7.87 cycles per block | 8 | `make test-recomp` |
| Memory-side store, metadata hits | 3.06 cycles per block | 4 | `make test-mem_store` |
| Miss engine, fill install rate | 32.00 bytes per cycle | 32 | `make test-miss` (variants C and U) |
| Tag pipeline, lookup to first port A command | 4 cycles, +1 per chain link (5 to 12 for 1 to 8 links) | | `make test-tag_pipe` |
| Raw read hit, AR handshake to first R beat | 10 cycles without a chain, 11 to 18 for 1 to 8 links | 12, +1 per link | `make test-top` (`c_read_hit_latency`, variant C) |
| Miss bandwidth, distinct blocks into empty sets, DRAM 58 cycles | 32.00 bytes per cycle | at least 32 bytes per cycle | `make test-top` (`c_miss_bandwidth_58`, variant C) |
| Miss bandwidth, as above, DRAM 200 cycles | 17.55 bytes per cycle | reported only | `make test-top` (`c_miss_bandwidth_200`, variant C) |
| Decompressed share of read hits, 1 MiB working set at 1,024 sets | 0, because no block is recompressed at the top level yet | at most 5% | `make test-top-full` (windows an eighth of the stated length) |

Not met or not measured, each with its reason in the known-issues list: the
compressed-hit latency (no block is recompressed at the top level yet), idle
power (no macro enabled, but state still changes in 43 of 64 idle cycles),
miss bandwidth into sets with full chains (14.54 bytes per cycle in variant C),
and the DRAM traffic of variant U. The transaction model expects a traffic
ratio of 0.960 against the target of at most 0.7 (`make traffic-estimate`).
The RTL measurement (`c_dram_traffic`, `u_dram_traffic`) hangs before it
reports. Full-size
synthesis misses 575 MHz at the slow corner in both variants (`make synth`).

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (every unit
and top-level test, including the SystemVerilog unit testbenches under the
team's four-state simulator), `make elab` (the synthesis lint) and `make
mutants` (the planted faults of `dv/mutants/table.tsv`, each applied to a copy
of the tree and run against its test), all in parallel. It ends with a line
`total: N passed, M failed`. Test cases that fail on the design as it stands
are named in `dv/known_failures.txt` and listed with their reasons in the
known-issues list; they do not fail the run. `make synth` synthesizes and
times both variants at full size, `make formal` runs the SymbiYosys proofs and
`make model` the Murphi ordering models; none of the three is part of CI. The
commands of the team's synthesis, simulation, layout and equivalence tools are
kept in `tools/` (see its README).

Requirements: Verilator 5, slang, Yosys with SymbiYosys, g++ with C++17, GNU
make, and for `make model` the Debian package rumur. `make synth` needs
OpenROAD-flow-scripts for the ASAP7 libraries (`FLOW_HOME`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and the `.f` file lists |
| `dv/` | testbenches, C++ codec and transaction model, formal jobs, Murphi models, planted faults, test cases |
| `doc/` | specification, codec format, interface specification, workloads, test plan, design review, known issues |
| `syn/` | timing constraints |
| `sw/` | register header |
| `tools/` | make include, synthesis scripts and notes for the team's EDA tools |
