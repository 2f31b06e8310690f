// ============================================================================
// tb_stat.cpp : statistics stimulus and counter reference
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>

#ifndef TB_Z
#define TB_Z 40
#endif
#ifndef TB_N_PROC
#define TB_N_PROC 12
#endif

namespace {

constexpr int kWordBits = 4 * TB_Z;
constexpr int kEvents = 10;
constexpr int kBins = TB_N_PROC + 1;
constexpr int kWords = 15;
constexpr int kUpdatesWord = 14;
constexpr int kCycles = 12000;
constexpr int kPreloadCycle = 3000;
constexpr uint64_t kMax32 = 0xFFFFFFFFull;
constexpr uint64_t kMax48 = 0xFFFFFFFFFFFFull;

// Counter order as the snapshot words 4 to 13 number them
struct Counter {
  uint64_t live = 0, snapshot = 0, max = kMax32;
  void Step(uint64_t inc, bool take, bool clear) {
    if (take) snapshot = live;
    if (take && clear) {
      live = inc;
    } else {
      live = (live + inc > max) ? max : live + inc;
    }
  }
};

struct State {
  std::mt19937 rng{97531};
  Counter corr, dec, events[kEvents], bins[kBins], updates;
  int checks = 0, mismatches = 0;
  int saturated_seen = 0;
  int updates_saturated_seen = 0;
  int wide_saturated_seen = 0;
  bool in_reset = true;
  // Pending inputs of the current drive
} s;

void Compare(const std::string &what, uint64_t seen, uint64_t expected) {
  s.checks++;
  if (seen != expected) {
    if (s.mismatches < 10) {
      std::printf("  %s: 0x%llx, expected 0x%llx\n", what.c_str(), static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(expected));
    }
    s.mismatches++;
  }
}

}  // namespace

extern "C" void tb_observe(int word, int value) {
  uint64_t v = static_cast<uint32_t>(value);
  uint64_t expected = 0;
  if (word < 2) {
    expected = word == 0 ? (s.corr.snapshot & kMax32) : (s.corr.snapshot >> 32);
  } else if (word < 4) {
    expected = word == 2 ? (s.dec.snapshot & kMax32) : (s.dec.snapshot >> 32);
  } else if (word == kUpdatesWord) {
    expected = s.updates.snapshot;
  } else {
    expected = s.events[word - 4].snapshot;
  }
  Compare("counter word " + std::to_string(word), v, expected);
  if (word >= 4 && v == kMax32) s.saturated_seen++;
  if (word == kUpdatesWord && v == kMax32) s.updates_saturated_seen++;
  if ((word == 1 || word == 3) && v == (kMax48 >> 32)) s.wide_saturated_seen++;
}

// Without the histogram every bin reads as zero.
extern "C" void tb_observe_hist(int bin, int value) {
#ifdef TB_NO_HIST
  Compare("histogram bin " + std::to_string(bin), static_cast<uint32_t>(value), 0);
#else
  Compare("histogram bin " + std::to_string(bin), static_cast<uint32_t>(value), s.bins[bin].snapshot);
#endif
}

extern "C" void tb_cycle_done() {}

extern "C" void tb_preload(long long value, long long wide_value) {
  for (auto &c : s.events) c.live = static_cast<uint64_t>(value);
  for (auto &c : s.bins) c.live = static_cast<uint64_t>(value);
  s.updates.live = static_cast<uint64_t>(value);
  s.corr.live = static_cast<uint64_t>(wide_value);
  s.dec.live = static_cast<uint64_t>(wide_value);
}

extern "C" int tb_drive(int cycle, unsigned char *rst, int *events, unsigned char *exit_valid, int *corr_bits,
                        int *dec_bits, unsigned char *hist_valid, int *hist_bin, int *updates,
                        unsigned char *take, unsigned char *clear) {
  if (cycle >= kCycles) return 0;
  s.corr.max = s.dec.max = kMax48;

  // Reset at the start and once in mid-traffic
  const bool reset = cycle < 3 || (cycle >= 8000 && cycle < 8002);
  *rst = reset;

  // Busy phases and quiet phases, snapshots both rare and back to back
  const bool busy = (cycle / 500) % 2 == 0;
  int e = 0;
  for (int k = 0; k < kEvents; k++) {
    if (s.rng() % (busy ? 2 : 9) == 0) e |= 1 << k;
  }
  *events = e;
  *exit_valid = s.rng() % 3 != 0;
  *corr_bits = static_cast<int>(s.rng() % (kWordBits + 1));
  *dec_bits = s.rng() % 8 == 0 ? static_cast<int>(s.rng() % (kWordBits + 1)) : kWordBits;
  *hist_valid = s.rng() % 2;
  *hist_bin = static_cast<int>(s.rng() % kBins);
  *updates = static_cast<int>(s.rng() % (TB_N_PROC + 1));
  const bool burst = cycle % 1000 < 6;
  *take = burst || s.rng() % 40 == 0;
  *clear = s.rng() % 2;

  // After the preload the counters run into saturation before a snapshot.
  if (cycle >= kPreloadCycle && cycle < kPreloadCycle + 1000) {
    *take = cycle % 1000 >= 990;
    *clear = cycle % 1000 == 995;
  }

  // The counters are forced across the edge of this cycle, so it stays quiet.
  if (cycle == kPreloadCycle) {
    e = 0;
    *events = 0;
    *exit_valid = 0;
    *hist_valid = 0;
    *take = 0;
  }

  if (reset) {
    s.corr = Counter{};
    s.dec = Counter{};
    s.corr.max = s.dec.max = kMax48;
    for (auto &c : s.events) c = Counter{};
    for (auto &c : s.bins) c = Counter{};
    s.updates = Counter{};
    return 1;
  }
  const uint64_t ev_corr = *exit_valid ? static_cast<uint64_t>(*corr_bits) : 0;
  const uint64_t ev_dec = *exit_valid ? static_cast<uint64_t>(*dec_bits) : 0;
  s.corr.Step(ev_corr, *take, *clear);
  s.dec.Step(ev_dec, *take, *clear);
  for (int k = 0; k < kEvents; k++) s.events[k].Step((e >> k) & 1, *take, *clear);
  for (int b = 0; b < kBins; b++) s.bins[b].Step(*hist_valid && *hist_bin == b, *take, *clear);
  // Update counts move with the histogram event only, with or without the bins
  s.updates.Step(*hist_valid ? static_cast<uint64_t>(*updates) : 0, *take, *clear);
  return 1;
}

extern "C" int tb_finish() {
  const bool saturation_seen =
      s.saturated_seen > 0 && s.wide_saturated_seen > 0 && s.updates_saturated_seen > 0;
  std::printf("statistics: %d checks, %d mismatches, saturated snapshots seen: %s\n", s.checks, s.mismatches,
              saturation_seen ? "yes" : "no");
  const int failed = (s.mismatches != 0) + !saturation_seen;
  std::printf("%d passed, %d failed\n", 2 - failed, failed);
  return failed;
}
