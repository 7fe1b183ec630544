// Idle state after the rate streams

#include <cstdio>
#include <string>
#include <vector>

#include "zf_top_idle.h"
#include "zf_top_rig.h"
#include "zf_top_streams.h"

namespace zf::top {

namespace {

// Idle rule from the last R beat of the stream
void check_idle(LoggedRig& logged, const char* workload) {
  TopRig& rig = logged.rig;
  const uint64_t last_r = logged.log.last_r;
  idle_window(rig, last_r, workload);
  report_downstream(rig.context, logged.log, rig.bench().cycle(), last_r, "the last R beat");
}

// Read misses into sets with full chains
void idle_after_chained_misses(TestContext& context) {
  LoggedRig logged(context, bandwidth_options());
  TopRig& rig = logged.rig;
  if (!rig.start() || !store_chained_blocks(rig)) return;
  const std::vector<UpRequest> fill = chained_fill_stream();
  measure_stream(rig, fill);

  // Run the miss stream
  const std::vector<UpRequest> misses = chained_miss_stream();
  logged.log.restart();
  const StreamRate rate = measure_stream(rig, misses);
  if (!rate.cycles) return;
  std::printf("  block data fills %.2f bytes per cycle, last R beat at cycle %llu\n",
              rate.fill_per_cycle, static_cast<unsigned long long>(logged.log.last_r));

  check_idle(logged,
             strf("%zu read misses into sets with full chains", misses.size()).c_str());

  // Confirm every read of both streams missed
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const size_t reads = fill.size() + misses.size();
  std::printf("  read misses %u, evictions %u since reset\n", read_misses,
              rig.counter(ZF_CNT_EVICTIONS));
  context.require(read_misses == reads,
                  strf("every read of both streams missed (%u of %zu)", read_misses, reads));
  rig.finish();
}

// Read misses at the upstream rate with ticks queued behind them
void idle_after_tick_backlog(TestContext& context) {
  LoggedRig logged(context, bandwidth_options());
  TopRig& rig = logged.rig;
  if (!rig.start() || !store_tick_blocks(rig, kTickBacklogBlocks)) return;

  // Run the miss stream
  const std::vector<UpRequest> misses = tick_miss_stream(kTickBacklogBlocks);
  rig.regs().clear_counters();
  logged.log.restart();
  const StreamRate rate = measure_stream(rig, misses);
  if (!rate.cycles) return;
  std::printf("  block data fills %.2f bytes per cycle, last R beat at cycle %llu\n",
              rate.fill_per_cycle, static_cast<unsigned long long>(logged.log.last_r));

  check_idle(logged, strf("%zu read misses with ticks queued", misses.size()).c_str());

  // Confirm the stream missed throughout and queued ticks
  const uint32_t read_misses = rig.counter(ZF_CNT_READ_MISSES);
  const uint32_t waited = rig.counter(ZF_CNT_TICK_BACKLOG);
  std::printf("  ticks that waited %u, read misses %u\n", waited, read_misses);
  context.require(read_misses == misses.size(),
                  strf("every read of the stream missed (%u of %zu)", read_misses,
                       misses.size()));
  context.require(waited > 0, "ticks waited during the stream");
  rig.finish();
}

}  // namespace

void register_idle_stream_tests(TestRegistry& registry) {
  registry.add(variant_name("idle_after_chained_misses"), idle_after_chained_misses, 707);
  registry.add(variant_name("idle_after_tick_backlog"), idle_after_tick_backlog, 708);
}

}  // namespace zf::top
