// ============================================================================
// tb_rxalign.cpp : aligner stimulus and reference from the aligner rules
// ============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

extern "C" {
#include "scw_frame.h"
}

#ifndef TB_Z
#define TB_Z 40
#endif

#ifndef TB_SWEEP_STEP
#define TB_SWEEP_STEP 1
#endif

namespace {

constexpr int kZ = TB_Z;
constexpr int kWordBits = 4 * kZ;
constexpr int kFrameWords = 72;
constexpr int kAwBits = 64;
constexpr int kLatency = 6;
constexpr int kLlrW = 6;
constexpr int kResetCycles = 2;

// ----------------------------------------------------------------------------
// Reference aligner
// ----------------------------------------------------------------------------
struct Observation {
  bool valid = false;
  int word_idx = 0;
  bool aw_hit = false;
  bool aw_polarity = false;
  bool lock_start = false;
  std::vector<int> llr;
  bool lock = false;
  bool lock_gain = false;
  bool lock_loss = false;
  bool aw_miss = false;
  bool gap_word = false;
};

class ReferenceAligner {
 public:
  explicit ReferenceAligner(uint64_t align_word) : align_word_(align_word) {
    prbs_.resize(kFrameWords * kWordBits);
    scw_frame_prbs(prbs_.data(), static_cast<int>(prbs_.size()));
    Reset();
  }

  void Reset() {
    state_ = kHunt;
    hits_ = 0;
    misses_ = 0;
    offset_ = 0;
    word_idx_ = 0;
    frame_hit_ = false;
    frame_polarity_ = false;
    previous_.assign(kWordBits, 0);
    previous_valid_ = false;
  }

  bool locked() const { return state_ == kLocked; }

  Observation Push(const std::vector<int> &input, bool valid) {
    std::vector<int> current(kWordBits);
    for (int i = 0; i < kWordBits; i++) {
      int v = valid ? input[i] : 0;
      current[i] = (v == -32) ? -31 : v;
    }
    std::vector<int> window(2 * kWordBits);
    for (int j = 0; j < kWordBits; j++) {
      window[j] = previous_valid_ ? previous_[j] : 0;
      window[kWordBits + j] = current[j];
    }

    Observation obs;
    bool search = false;
    if (state_ != kHunt) word_idx_ = (word_idx_ + 1) % kFrameWords;

    if (state_ == kHunt) {
      search = true;
    } else if (state_ == kConfirm) {
      if (word_idx_ == 0) {
        int polarity = 0;
        if (!Match(window, offset_, &polarity)) {
          search = true;
        } else if (hits_ == 2) {
          state_ = kLocked;
          misses_ = 0;
          frame_hit_ = true;
          frame_polarity_ = polarity;
          obs.lock_gain = true;
          obs.lock_start = true;
          obs.valid = true;
        } else {
          hits_++;
        }
      }
    } else {
      bool dropped = false;
      if (word_idx_ == 0) {
        int polarity = 0;
        // A missed frame keeps the polarity of the last hit.
        frame_hit_ = Match(window, offset_, &polarity);
        if (frame_hit_) frame_polarity_ = polarity;
        if (frame_hit_) {
          misses_ = 0;
        } else {
          obs.aw_miss = true;
          if (++misses_ == 4) {
            obs.lock_loss = true;
            dropped = true;
            search = true;
          }
        }
      }
      obs.valid = !dropped;
    }

    if (search) {
      state_ = kHunt;
      for (int o = 0; o < kWordBits; o++) {
        int polarity = 0;
        if (Match(window, o, &polarity)) {
          state_ = kConfirm;
          hits_ = 1;
          offset_ = o;
          word_idx_ = 0;
          break;
        }
      }
    }

    if (obs.valid) {
      obs.word_idx = word_idx_;
      obs.aw_hit = frame_hit_;
      obs.aw_polarity = frame_polarity_;
      obs.llr.resize(kWordBits);
      for (int i = 0; i < kWordBits; i++) {
        int v = window[offset_ + i];
        bool in_aw = word_idx_ == 0 && i < kAwBits;
        if (!in_aw && prbs_[word_idx_ * kWordBits + i]) v = -v;
        obs.llr[i] = v;
      }
    }
    obs.lock = state_ == kLocked;

    previous_ = current;
    previous_valid_ = true;
    return obs;
  }

 private:
  enum State { kHunt, kConfirm, kLocked };

  bool Match(const std::vector<int> &window, int offset, int *polarity) const {
    int distance = 0;
    for (int k = 0; k < kAwBits; k++) {
      int sign = window[offset + k] < 0;
      distance += sign ^ static_cast<int>((align_word_ >> k) & 1u);
    }
    *polarity = distance >= kAwBits - 8;
    return distance <= 8 || distance >= kAwBits - 8;
  }

  uint64_t align_word_;
  std::vector<unsigned char> prbs_;
  State state_;
  int hits_, misses_, offset_, word_idx_;
  bool frame_hit_, frame_polarity_;
  std::vector<int> previous_;
  bool previous_valid_;
};

// ----------------------------------------------------------------------------
// Scenarios
// ----------------------------------------------------------------------------
struct FrameSpec {
  int polarity = 0;
  int flips = 0;
  bool destroyed = false;
};

struct InputWord {
  bool rst = false;
  bool en = true;
  bool valid = true;
  std::vector<int> llr;
};

struct Scenario {
  std::string name;
  int offset = 0;
  std::vector<FrameSpec> frames;
  int tail_words = 8;
  std::set<int> gap_words;
  int reset_word = -1;
  int disable_word = -1;
  bool all_minus_32 = false;
  // Directed expectations as input word numbers. The tail reaches one more
  // check after the last frame, which counts as a miss when in lock.
  bool directed = false;
  std::vector<int> gain_words;
  std::vector<int> loss_words;
  int aw_misses = -1;
};

int FrameWord(const Scenario &s, int frame) {
  (void)s;
  return 2 + kFrameWords * frame;
}

std::vector<InputWord> BuildWords(const Scenario &s, uint64_t align_word, std::mt19937 &rng) {
  const int start = kWordBits + s.offset;
  const int frames = static_cast<int>(s.frames.size());
  const int total_words = (start + frames * kFrameWords * kWordBits) / kWordBits + 1 + s.tail_words;
  std::vector<int> bits(total_words * kWordBits);
  for (auto &b : bits) b = rng() & 1;

  std::vector<unsigned char> prbs(kFrameWords * kWordBits);
  scw_frame_prbs(prbs.data(), static_cast<int>(prbs.size()));
  for (int f = 0; f < frames; f++) {
    const FrameSpec &spec = s.frames[f];
    const int base = start + f * kFrameWords * kWordBits;
    for (int n = kAwBits; n < kFrameWords * kWordBits; n++) bits[base + n] ^= prbs[n];
    if (spec.destroyed) continue;
    std::vector<int> aw(kAwBits);
    for (int k = 0; k < kAwBits; k++) aw[k] = static_cast<int>((align_word >> k) & 1u) ^ spec.polarity;
    std::vector<int> order(kAwBits);
    for (int k = 0; k < kAwBits; k++) order[k] = k;
    std::shuffle(order.begin(), order.end(), rng);
    for (int k = 0; k < spec.flips; k++) aw[order[k]] ^= 1;
    for (int k = 0; k < kAwBits; k++) bits[base + k] = aw[k];
  }

  std::vector<InputWord> words;
  for (int r = 0; r < kResetCycles; r++) {
    InputWord w;
    w.rst = true;
    w.llr.assign(kWordBits, 0);
    words.push_back(w);
  }
  for (int t = 0; t < total_words; t++) {
    InputWord w;
    w.llr.resize(kWordBits);
    for (int i = 0; i < kWordBits; i++) {
      int magnitude = 1 + static_cast<int>(rng() % 31);
      int bit = bits[t * kWordBits + i];
      if (bit && (s.all_minus_32 || rng() % 8 == 0)) {
        w.llr[i] = -32;
      } else {
        w.llr[i] = bit ? -magnitude : magnitude;
      }
    }
    if (s.gap_words.count(t)) {
      w.valid = false;
      for (auto &v : w.llr) v = static_cast<int>(rng() % 64) - 32;
    }
    w.rst = t == s.reset_word;
    w.en = !(s.disable_word >= 0 && t >= s.disable_word && t < s.disable_word + 3);
    words.push_back(w);
  }
  return words;
}

std::vector<Scenario> MakeScenarios(std::mt19937 &rng) {
  std::vector<Scenario> list;

  // Every offset, both polarities, lock after exactly three hits
  for (int polarity = 0; polarity < 2; polarity++) {
    for (int offset = 0; offset < kWordBits; offset++) {
      bool straddles = offset > kWordBits - kAwBits;
      if (!straddles && offset % TB_SWEEP_STEP != 0) continue;
      Scenario s;
      s.name = "offset " + std::to_string(offset) + " polarity " + std::to_string(polarity);
      s.offset = offset;
      s.frames.assign(3, FrameSpec{polarity, 0, false});
      s.directed = true;
      s.gain_words = {FrameWord(s, 2)};
      s.aw_misses = 1;
      list.push_back(s);
    }
  }

  // Distance 8 hits and 9 misses
  for (int polarity = 0; polarity < 2; polarity++) {
    Scenario hit;
    hit.name = "distance 8 polarity " + std::to_string(polarity);
    hit.offset = 37;
    hit.frames = {{polarity, 8, false}, {polarity, 8, false}, {polarity, 8, false}, {polarity, 8, false}};
    hit.directed = true;
    hit.gain_words = {FrameWord(hit, 2)};
    hit.aw_misses = 1;
    list.push_back(hit);

    Scenario miss;
    miss.name = "distance 9 polarity " + std::to_string(polarity);
    miss.offset = kWordBits - 5;
    miss.frames = {{polarity, 0, false}, {polarity, 9, false}, {polarity, 0, false},
                   {polarity, 0, false}, {polarity, 0, false}, {polarity, 9, false}};
    miss.directed = true;
    miss.gain_words = {FrameWord(miss, 4)};
    miss.aw_misses = 2;
    list.push_back(miss);
  }

  // Three misses survive, four drop the lock
  {
    Scenario s;
    s.name = "drop after four misses";
    s.offset = 3;
    FrameSpec good{0, 2, false};
    FrameSpec lost{0, 0, true};
    s.frames = {good, good, good, lost, lost, lost, good, lost, lost, lost, lost, good, good, good};
    s.directed = true;
    s.gain_words = {FrameWord(s, 2), FrameWord(s, 13)};
    s.loss_words = {FrameWord(s, 10)};
    s.aw_misses = 8;
    list.push_back(s);
  }

  // Polarity change in lock
  {
    Scenario s;
    s.name = "polarity change";
    s.offset = kWordBits - 1;
    s.frames = {{0, 1, false}, {0, 0, false}, {0, 3, false}, {1, 0, false}, {1, 7, false}, {0, 0, false}};
    s.directed = true;
    s.gain_words = {FrameWord(s, 2)};
    s.aw_misses = 1;
    list.push_back(s);
  }

  // Gaps inside and over the alignment word, and LLRs of -32
  {
    Scenario s;
    s.name = "gaps";
    s.offset = 100 % kWordBits;
    s.frames.assign(6, FrameSpec{0, 0, false});
    for (int k = 0; k < 40; k++) s.gap_words.insert(FrameWord(s, 2) + 1 + static_cast<int>(rng() % 300));
    s.gap_words.insert(FrameWord(s, 4));
    s.gap_words.insert(FrameWord(s, 4) - 1);
    list.push_back(s);

    Scenario m;
    m.name = "minus 32";
    m.offset = 11;
    m.frames.assign(4, FrameSpec{1, 0, false});
    m.all_minus_32 = true;
    m.directed = true;
    m.gain_words = {FrameWord(m, 2)};
    m.aw_misses = 1;
    list.push_back(m);
  }

  // Random streams with resets and disables in mid-traffic
  for (int k = 0; k < 8; k++) {
    Scenario s;
    s.name = "random " + std::to_string(k);
    s.offset = static_cast<int>(rng() % kWordBits);
    int frames = 8 + static_cast<int>(rng() % 6);
    for (int f = 0; f < frames; f++) {
      FrameSpec spec;
      spec.polarity = (rng() % 4 == 0) ? 1 : 0;
      spec.flips = static_cast<int>(rng() % 11);
      spec.destroyed = rng() % 7 == 0;
      s.frames.push_back(spec);
    }
    for (int g = 0; g < 30; g++) s.gap_words.insert(static_cast<int>(rng() % (frames * kFrameWords)));
    if (k % 3 == 1) s.reset_word = FrameWord(s, 4) + static_cast<int>(rng() % 72);
    if (k % 3 == 2) s.disable_word = FrameWord(s, 5) + static_cast<int>(rng() % 72);
    list.push_back(s);
  }
  return list;
}

// ----------------------------------------------------------------------------
// Run state
// ----------------------------------------------------------------------------
struct Run {
  bool started = false;
  uint64_t align_word = 0;
  std::mt19937 rng{12345};
  std::vector<Scenario> scenarios;
  size_t scenario = 0;
  std::vector<InputWord> words;
  size_t word = 0;
  long long drive_count = 0;
  long long observe_count = 0;
  std::map<long long, Observation> expected;
  ReferenceAligner *model = nullptr;
  // Per scenario
  long long first_drive = 0;
  long long drain_end = 0;
  int mismatches = 0;
  std::vector<int> seen_gains, seen_losses;
  int seen_misses = 0;
  int passed = 0, failed = 0;
};

Run run;

void Fail(const char *what, long long cycle) {
  if (run.mismatches < 5) {
    std::printf("  %s: %s at cycle %lld\n", run.scenarios[run.scenario].name.c_str(), what, cycle);
  }
  run.mismatches++;
}

void CloseScenario() {
  const Scenario &s = run.scenarios[run.scenario];
  if (s.directed) {
    if (s.gain_words != run.seen_gains) Fail("lock gain words differ from the scenario", -1);
    if (s.loss_words != run.seen_losses) Fail("lock loss words differ from the scenario", -1);
    if (s.aw_misses >= 0 && s.aw_misses != run.seen_misses) Fail("miss count differs from the scenario", -1);
  }
  if (run.mismatches == 0) {
    run.passed++;
  } else {
    run.failed++;
    std::printf("FAIL %s (%d mismatches)\n", s.name.c_str(), run.mismatches);
  }
}

void OpenScenario() {
  run.words = BuildWords(run.scenarios[run.scenario], run.align_word, run.rng);
  run.word = 0;
  run.first_drive = run.drive_count;
  run.drain_end = run.first_drive + static_cast<long long>(run.words.size()) + kLatency + 2;
  run.mismatches = 0;
  run.seen_gains.clear();
  run.seen_losses.clear();
  run.seen_misses = 0;
}

void Start() {
  const svScope scope = svGetScope();
  (void)scope;
  run.started = true;
  run.scenarios = MakeScenarios(run.rng);
  run.model = new ReferenceAligner(run.align_word);
  OpenScenario();
}

int InputWordOf(long long drive) { return static_cast<int>(drive - run.first_drive) - kResetCycles; }

}  // namespace

// ----------------------------------------------------------------------------
// DPI entry points
// ----------------------------------------------------------------------------
extern "C" void tb_set_align_word(long long align_word) { run.align_word = static_cast<uint64_t>(align_word); }

extern "C" int tb_drive(svBit *rst, svBit *rx_en, svBit *rx_valid, svBitVecVal *llr) {
  if (!run.started) Start();
  if (run.word == run.words.size()) {
    // Let the last words leave before the next scenario resets the unit
    if (run.drive_count < run.drain_end) {
      InputWord idle;
      idle.llr.assign(kWordBits, 0);
      idle.valid = true;
      run.words.push_back(idle);
    } else {
      CloseScenario();
      if (++run.scenario == run.scenarios.size()) return 0;
      OpenScenario();
    }
  }

  const InputWord &w = run.words[run.word++];
  const long long d = run.drive_count++;
  *rst = w.rst;
  *rx_en = w.en;
  *rx_valid = w.valid;
  const int words32 = (kWordBits * kLlrW + 31) / 32;
  for (int k = 0; k < words32; k++) llr[k] = 0;
  for (int i = 0; i < kWordBits; i++) {
    uint32_t v = static_cast<uint32_t>(w.llr[i]) & 0x3Fu;
    int bit = i * kLlrW;
    llr[bit / 32] |= v << (bit % 32);
    if (bit % 32 > 32 - kLlrW) llr[bit / 32 + 1] |= v >> (32 - bit % 32);
  }

  if (w.rst || !w.en) {
    run.model->Reset();
    for (auto it = run.expected.upper_bound(d); it != run.expected.end();) it = run.expected.erase(it);
    for (long long k = d + 1; k <= d + kLatency; k++) run.expected[k] = Observation();
    return 1;
  }
  Observation obs = run.model->Push(w.llr, w.valid);
  bool gap = !w.valid;
  Observation &slot = run.expected[d + kLatency];
  slot = obs;
  if (gap) run.expected[d + 1].gap_word = true;
  return 1;
}

extern "C" void tb_observe(svBit valid, const svBitVecVal *llr, int word_idx, svBit aw_hit, svBit aw_polarity,
                           svBit lock_start, svBit lock, svBit lock_gain, svBit lock_loss,
                           svBit error_lock_loss, svBit aw_miss, svBit gap_word) {
  if (!run.started) Start();
  const long long n = run.observe_count++;
  Observation e;
  auto it = run.expected.find(n);
  if (it != run.expected.end()) {
    e = it->second;
    run.expected.erase(it);
  }
  if (run.scenario >= run.scenarios.size()) return;

  if (lock_gain) run.seen_gains.push_back(InputWordOf(n - kLatency));
  if (lock_loss) run.seen_losses.push_back(InputWordOf(n - kLatency));
  if (aw_miss) run.seen_misses++;

  if (static_cast<bool>(valid) != e.valid) Fail("valid", n);
  if (static_cast<bool>(lock) != e.lock) Fail("lock", n);
  if (static_cast<bool>(lock_gain) != e.lock_gain) Fail("lock_gain", n);
  if (static_cast<bool>(lock_loss) != e.lock_loss) Fail("lock_loss", n);
  if (static_cast<bool>(error_lock_loss) != e.lock_loss) Fail("error lock_loss", n);
  if (static_cast<bool>(aw_miss) != e.aw_miss) Fail("aw_miss", n);
  if (static_cast<bool>(gap_word) != e.gap_word) Fail("gap_word", n);
  if (!valid || !e.valid) return;
  if (word_idx != e.word_idx) Fail("word_idx", n);
  if (static_cast<bool>(aw_hit) != e.aw_hit) Fail("aw_hit", n);
  if (static_cast<bool>(aw_polarity) != e.aw_polarity) Fail("aw_polarity", n);
  if (static_cast<bool>(lock_start) != e.lock_start) Fail("lock_start", n);
  for (int i = 0; i < kWordBits; i++) {
    int bit = i * kLlrW;
    uint64_t pair = llr[bit / 32];
    if (bit / 32 + 1 < (kWordBits * kLlrW + 31) / 32) pair |= static_cast<uint64_t>(llr[bit / 32 + 1]) << 32;
    int v = static_cast<int>((pair >> (bit % 32)) & 0x3Fu);
    if (v >= 32) v -= 64;
    if (v != e.llr[i]) {
      Fail("llr", n);
      break;
    }
  }
}

extern "C" int tb_finish(int z) {
  std::printf("aligner at Z = %d, latency %d cycles, alignment word 0x%016llx\n", z, kLatency,
              static_cast<unsigned long long>(run.align_word));
  std::printf("%d passed, %d failed\n", run.passed, run.failed);
  return run.failed;
}
