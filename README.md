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

Every unit is written, tested on its own, and runs at the top level
`zf_slice` in both variants. Maintenance by address and for the whole slice,
the error cases with planted single-bit and double-bit errors, the memory-side
store's answers, per-ID ordering, one tick per primary miss, the read-hit
latencies, the idle-power case on its stated workload and the idle cases
after streams of read misses pass at the top level. The idle rule holds at
the top level after read misses that evict dirty blocks, write misses,
whole-slice cleans, store-backs, growth and recompression, at DRAM latencies
of 20 to 250 cycles: the last answer waits for the work behind it that could
not end within the idle window, a recompression job without segments is
cancelled by the pause, and both variants pause by idle cycle 47 at the latest
with no macro enable past idle cycle 64. Damaged
segment pointers are logged and counted one entry per pointer by whichever
operation drops the block, recompression starts and store-back and growth
installs among them. Every datapath register group of the clock-gate table
sits behind a clock gate. Both variants meet 575 MHz at full size by the
synthesis's layout estimate, variant C by 56 ps and variant U by 35 ps.
The slice still misses several rate targets and the DRAM traffic target of
variant U, and its layout and equivalence sign-off are not complete, so
this is not a release; all of it is in the known-issues list.

| Part | State |
|---|---|
| Specification, codec format, interface and register map, ordering models | written (`doc/`) |
| Shared package, unit interfaces, SECDED, RAM and clock-gate wrappers | RTL with unit tests |
| Compressor and decompressor | RTL with a unit testbench against the C++ codec and bounded proofs |
| Every cache unit and the memory-side store | RTL with unit tests |
| Top level `zf_slice`, variants C and U | 325 of 336 top-level cases pass in a clean-clone `make ci` (154 of 160 in C, 171 of 176 in U), the rest are known failures |
| C++ harness, C++ codec, transaction model | with self-tests; pool movements are compared with the model under single-outstanding traffic. `c_pool_lockstep` and `u_pool_lockstep` (4,000 requests each) pass. `c_fills_pool_lockstep` (`make test-top-long`, 49,152 requests) was reported failing at request 45,727 and was not run again, and `c_fills_against_model` differs in 9 of 49,152 requests, because the model takes the victims of a reclaim round one at a time |
| Planted faults | 30 active rows in `dv/mutants/table.tsv`, run in `make ci`: 29 killed, M12 waived with its reason |
| Full-size synthesis | both variants at the default limits, with hold at the fast corner; both meet 575 MHz |
| Layout at 128 sets (`make pnr`) | every block of both variants laid out and routed clean; 44 of 47 blocks meet timing at both corners, the data array (both variants) and the tag pipeline (variant C) miss setup by 16 to 68 ps, so `make pnr` fails (see the known-issues list). The miss engine, the only block whose RTL changed since, was laid out again on this RTL in both variants and passes; the other 45 blocks were not laid out again |
| Equivalence and gate-level checks | 8 of 10 unit proofs of variant C pass, `zf_alloc` and `zf_tag_pipe` have no answer yet, variant U is not proved; the gate-level reset and random checks pass in both variants, on the RTL before the last timing changes |
| Coverage | counted in the suite's own run in `make ci`: 98.5 % of lines and 97.4 % of branches of the RTL, against at least 90 %, and all 27 cover points of the checkers hit |
| Slice invariant proofs | at the proof size of the shared package; `make ci` runs the 17 that end within minutes, and all pass, among them the one-tag-per-block proofs, the miss engine's uniqueness proof and the bounded replacement membership and upstream order proofs; `make formal-slice` adds the allocator's bounded ownership proof and the cover runs |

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
| Replacement engine, tick, insert and victim stream | 3.76 cycles per miss | one miss every 4 cycles | `make test-repl` (`stream_victims_rate`) |
| Replacement engine, tick and set-local replacement per miss | 2.02 cycles, 3.73 with a reference | one miss every 4 cycles | `make test-repl` (`stream_replace_rate`, `stream_replace_refs_rate`) |
| Recompression on a full queue of compressible blocks | 7.87 cycles per block | 8 | `make test-recomp` |
| Memory-side store, metadata hits | 2.75 cycles per block | 4 | `make test-mem_store` (`metadata_hit_rate`) |
| Memory-side store, raw write-backs with metadata hits | 4.00 cycles per block | 4 | `make test-mem_store` (`metadata_write_rate`) |
| Memory-side store, about half the lookups missing | 4.59 cycles per block | reported only | `make test-mem_store` (`metadata_miss_rate`) |
| Memory-side store, write-backs missing the metadata cache | 6.50 cycles per block | reported only | `make test-mem_store` (`metadata_write_miss_rate`) |
| Miss engine, fill install rate | 32.00 bytes per cycle | 32 | `make test-miss` (variants C and U, raw and compressed fills) |
| Miss engine, write-back rate | 32.00 bytes per cycle in both variants | 32 | `make test-miss` (`write_back_rate_32`, variants C and U) |
| Tag pipeline, lookup to first port A command | 5 cycles, +1 per chain link (6 to 13 for 1 to 8 links) | | `make test-tag_pipe` |
| Tag pipeline, fills into full chains | 2.41 cycles per fill | 4 | `make test-tag_pipe` (`full_chain_fill_rate`) |
| Raw read hit, AR handshake to first R beat | 11 cycles without a chain, 12 to 19 for 1 to 8 links | 12, +1 per link | `make test-top` (`c_read_hit_latency`, `c_hit_latency_by_size`, `u_hit_latency_by_size`) |
| Compressed read hit, worst codec size | 17 cycles at size 3 against a raw hit of 11 on the same tag (size 0: 12, size 1: 15, size 2: 16), variants C and U | raw hit on the same tag + 6 | `make test-top` (`c_hit_latency_by_size`, `u_hit_latency_by_size`) |
| Ticks per primary miss, 1,024 misses into full chains on 64 IDs | 1 (C and U) | 1 | `make test-top` (`c_ticks_per_primary_miss`, `u_ticks_per_primary_miss`) |
| Miss bandwidth, distinct blocks into empty sets, DRAM 58 cycles | 32.0 (C), 30.13 (U) bytes per cycle | at least 32 | `make test-top` (`c_miss_bandwidth_58`, `u_miss_bandwidth_58`) |
| Miss bandwidth, as above, DRAM 200 cycles | 17.88 (C), 16.13 (U) bytes per cycle | reported only | `make test-top` (`c_miss_bandwidth_200`, `u_miss_bandwidth_200`) |
| Miss bandwidth into sets with full chains | 29.14 (C), 24.99 (U) bytes per cycle | at least 32 | `make test-top` (`c_chained_miss_bandwidth`, `u_chained_miss_bandwidth`) |
| Fill bandwidth with ticks queued | 31.74 (C), 29.82 (U) bytes per cycle | at least 32 | `make test-top` (`c_tick_backlog`, `u_tick_backlog`) |
| Write-back bandwidth at the top level | 24.32 (C), 14.02 (U) bytes per cycle | at least 32 | `make test-top` (`c_writeback_bandwidth`, `u_write_stream_bandwidth`) |
| Idle power, idle cycles 64 to 128 | no state change, no macro enable, no open clock gate | none | `make test-top` (`c_idle_power`; `u_pause_resume_ticks` in variant U) |
| Idle after 64 read misses answered back to back, pause by idle cycle | 16 to 17 (C, suite's seed), 4 (U, seeds 1 to 8), DRAM latencies of 20, 100 and 300 cycles | 64 | `make test-top` (`c_idle_installs`, `u_idle_installs`, `*_idle_installs_near`, `*_idle_installs_far`) |
| Idle after read misses that evict dirty blocks, pause by idle cycle | 47 (C), 4 (U), DRAM latencies of 20 to 250, suite's seeds, no macro enable in idle cycles 65 to 128 | 64 | `make test-top` (`*_idle_after_dirty_evictions*`, `*_idle_after_dirty_sets_*`, `u_idle_after_dirty_consecutive*`) |
| Idle after write misses, a read and write mix ending in a B, whole-slice cleans and (U) rewrites of compressed blocks, pause by idle cycle | 4 (C and U, DRAM latencies of 60 to 200 and 150 to 250, suite's seeds), no macro enable in idle cycles 65 to 128 | 64 | `make test-top` (`*_idle_writes_*`) |
| Idle after store-backs, growth and recompression, pause by idle cycle | 37 (C), 34 (U), DRAM latencies of 20 to 250, suite's seeds, no macro enable in idle cycles 65 to 128 | 64 | `make test-top` (`*_idle_background_*`) |
| DRAM read bytes per upstream read, mixed workload on the suite's seeds | 121.03 (C without compression), 115.5 (U, of which 84.80 block data and 30.66 SMT lines) | | `make test-top` (`c_dram_traffic`, `u_dram_traffic`) |
| DRAM traffic of variant U over variant C without compression | 0.9540 | at most 0.7 | `make test-top` (`u_dram_traffic`) |
| Decompressed share of read hits, 1 MiB working set at 1,024 sets | 0 (no miss in the window, so nothing is recompressed) | at most 5% | `make test-top-full` (`c_decompression_share_full`, windows an eighth of the stated length) |
| Decompressed share of read hits, 1 MiB working set with skewed reuse and cold misses at 1,024 sets | 0.0466 (C and U), with 3,889 recompressions committed in the window | at most 5% | `make test-top-full` (`c_decompression_share_skewed_full`, `u_decompression_share_skewed_full`) |
| Worst slack at 575 MHz, slow corner, layout estimate | +56 ps (C), +35 ps (U), full size | 0 | `make synth` |
| Layout at 128 sets, blocks meeting setup and hold at WC and BC with every net routed and no router violation | 44 of 47 (17 of 19 in C, 27 of 28 in U), `zf_miss` of both variants from a layout on this RTL | all | `make pnr` (`PNR_BLOCKS=zf_miss` for the miss engine) |
| Worst hold slack, fast corner, ideal clock before layout | +11.359 ps (C), +0.307 ps (U), same RTL as the slack | reported only, repaired in layout | `make synth` (`make synth-hold`) |

Not met, each with its reason in the known-issues list: miss bandwidth in
variant U, into sets with full chains and with ticks queued, write-back
bandwidth, the DRAM traffic of variant U, and the layout of the 128-set
build.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (every unit
and top-level test, including the SystemVerilog unit testbenches under the
team's four-state simulator), line and branch coverage counted in the
top-level suite's own run (at least 90 % of each), the codec's size proof and
the slice invariant proofs that end within minutes, `make elab` (the
synthesis lint) and `make mutants` (the planted faults of
`dv/mutants/table.tsv`, each applied to a copy of the tree and run against
its test). Every check is a make step of its own,
and one make jobserver of `JOBS` slots schedules all of them, the cases of the
top-level suite and the planted faults. Each step, case and fault runs under
a wall-clock limit and fails as timed out when it reaches it, and `make ci`
stops at 80 minutes. Logs are in `build/ci`, and the run ends with a line
`total: N passed, M failed`. You can run a subset, for example
`make ci CI_BUILDS= CI_TARGETS="test-regs test-model"`. The last clean-clone run
took 32 minutes (1,913 s) on 8 cores.
Its longest step was the full-size step, which builds both variants at
1,024 sets and runs the three decompression share cases. Test cases
that fail on the design as it stands are named in `dv/known_failures.txt` and
listed with their reasons in the known-issues list; they do not fail the run.
`make test-top-long` runs the two long comparisons of fills and pool
movements with the model under single-outstanding traffic (about 7 minutes
each), which are outside CI for their length.
`make synth` synthesizes and times both variants at full size (1,024 sets),
with hold at the fast corner, `make formal-codec` runs every SymbiYosys proof
of the codec, `make formal-slice` every slice invariant proof, including the
allocator's bounded ownership proof of about 20 minutes, `make coverage` the
top-level suite and its coverage report, and `make model` the Murphi ordering
models.

`make pnr` runs at 256 KiB with 128 sets, from the same configuration
(`syn/pnr/config.mk`) and constraints (`syn/zf_slice.sdc`) as `make synth` at
full size, through OpenROAD-flow-scripts on ASAP7 at the WC and BC corners.
At 128 sets the slice is past 40,000 cells, so `make pnr` lays it out block
by block: it synthesizes each variant once with the units kept, plans the
blocks (each unit of up to 40,000 cells whole, the larger ones split into
their sub-units and the logic between them, except the data array, the tag
pipeline, the miss engine and the upstream port, which are laid out whole),
and lays out and checks every block. The verification plan, section Layout, says how. On 8
cores the whole run takes about an hour per variant (`PNR_JOBS` sets how
many blocks run at once). `make equiv` checks the netlists against the RTL, and `make
gate` runs the synthesized 128-set netlist from an unknown state through
reset and one short random top-level case. Synthesis, layout, equivalence,
the gate-level checks, the long proofs and the ordering models are not part
of CI. The commands of the team's synthesis, simulation, layout and
equivalence tools are kept in `tools/` (see its README).

Requirements: Verilator 5, slang, Yosys with SymbiYosys, g++ with C++17, GNU
make, and for `make model` the Debian package rumur. `make synth` needs
OpenROAD-flow-scripts for the ASAP7 libraries (`FLOW_HOME`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and the `.f` file lists |
| `dv/` | testbenches, C++ codec and transaction model, formal jobs, Murphi models, planted faults, test cases |
| `doc/` | specification, codec format, interface specification, workloads, test plan, design review, known issues |
| `syn/` | timing constraints, hold check and layout settings |
| `sw/` | register header |
| `tools/` | make include, synthesis scripts and notes for the team's EDA tools |
