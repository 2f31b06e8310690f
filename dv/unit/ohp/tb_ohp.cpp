// ============================================================================
// tb_ohp.cpp : deframer stimulus, bench encoder and rule reference
// ============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <tuple>
#include <vector>

extern "C" {
#include "scw_frame.h"
#include "scw_ref.h"
}

#ifndef TB_Z
#define TB_Z 40
#endif

namespace {

constexpr int kZ = TB_Z;
constexpr int kWordBits = 4 * kZ;
constexpr int kCols = 24;
constexpr int kPositions = 12;
constexpr int kPhases = 6;
constexpr int kBlockBits = 1024;
constexpr int kOverheadBits = 512;
constexpr int kLatencyLimit = 80;
constexpr int kMatrices = 4;
constexpr int kRowsMax = 4;
constexpr int kLanes = 16;
constexpr int kArmDelayWords = 4 * kPhases;
// UNCORR_POS of position p counts 24 cycles after its last exit word, as
// row block p + 3 leaves and its syndrome is known.
constexpr int kVerdictDelay = 3 * kPhases + 6;
constexpr int kResetCycles = 3;

// ----------------------------------------------------------------------------
// Profiles: slot 0 rate 5/6, slot 1 rate 7/8, each of memory 2 or 3
// ----------------------------------------------------------------------------
struct Profile {
  int memory = 2;
  int rows = 0;
  int nz[kMatrices][kRowsMax][kCols] = {};
  int shift[kMatrices][kRowsMax][kCols] = {};
};

struct Lane {
  int valid = 0, mat = 0, row = 0, shift = 0;
};

// The memory-2 profiles are the reference profiles of the model. Each
// memory-3 profile is made here from them by moving one B1 or B2 entry of
// two columns in three to B3 with a new shift, so every column keeps its
// degree and B0 keeps its bidiagonal parity part.
Profile base_profiles[2][2];  // [memory - 2][rate]
Profile profiles[2];
Lane lanes[2][kPhases][kLanes];
bool profiles_ready = false;

// Lane l = 4a + e of group k carries the e-th edge of column 4k + a, with
// edges of a column in the order of matrix, then row.
void BuildLanes(const Profile &p, Lane out[kPhases][kLanes]) {
  for (int k = 0; k < kPhases; k++) {
    for (int l = 0; l < kLanes; l++) out[k][l] = Lane{};
    for (int a = 0; a < 4; a++) {
      const int c = 4 * k + a;
      int e = 0;
      for (int m = 0; m < kMatrices; m++) {
        for (int j = 0; j < p.rows; j++) {
          if (!p.nz[m][j][c]) continue;
          if (e == 4) {
            std::printf("bench profile: column %d has more than 4 edges\n", c);
            std::exit(2);
          }
          out[k][4 * a + e] = Lane{1, m, j, p.shift[m][j][c]};
          e++;
        }
      }
    }
  }
}

void MakeBaseProfiles() {
  for (int rate = 0; rate < 2; rate++) {
    scw_prof_t model;
    scw_ref_prof_reference(rate, kZ, &model);
    Profile &p2 = base_profiles[0][rate];
    p2.memory = 2;
    p2.rows = model.rows;
    for (int m = 0; m < 3; m++) {
      for (int j = 0; j < kRowsMax; j++) {
        for (int c = 0; c < kCols; c++) {
          p2.nz[m][j][c] = model.nz[m][j][c] && j < model.rows;
          p2.shift[m][j][c] = p2.nz[m][j][c] ? model.shift[m][j][c] : 0;
        }
      }
    }
    Profile p3 = p2;
    p3.memory = 3;
    for (int c = 0; c < kCols; c++) {
      if (c % 3 == 2) continue;
      const int from = (c % 3 == 0) ? 2 : 1;
      for (int j = p3.rows - 1; j >= 0; j--) {
        if (!p3.nz[from][j][c] || p3.nz[3][j][c]) continue;
        p3.nz[from][j][c] = 0;
        p3.nz[3][j][c] = 1;
        p3.shift[3][j][c] = (p3.shift[from][j][c] * 7 + 11 * c + 3) % kZ;
        p3.shift[from][j][c] = 0;
        break;
      }
    }
    base_profiles[1][rate] = p3;
  }
}

void SelectProfiles(const int memory[2]) {
  for (int s = 0; s < 2; s++) {
    profiles[s] = base_profiles[memory[s] - 2][s];
    BuildLanes(profiles[s], lanes[s]);
  }
}

void LoadProfiles() {
  if (profiles_ready) return;
  MakeBaseProfiles();
  const int memory[2] = {2, 2};
  SelectProfiles(memory);
  profiles_ready = true;
}

int InfoCols(int slot) { return kCols - profiles[slot].rows; }

// Block slots of a frame, and of a last frame, which end at or before the
// CRC of memory M in the last 32 information bits of position 11 - M
int LastSlots(int slot) {
  const int k = InfoCols(slot);
  const int limit = (kPositions - profiles[slot].memory) * k * kZ - 32;
  int slots = 0;
  while (slots < scw_frame_slots(k, kZ) && kOverheadBits + kBlockBits * (slots + 1) <= limit) slots++;
  return slots;
}

// ----------------------------------------------------------------------------
// Bench encoder
// ----------------------------------------------------------------------------
// Row block t is B0 v(t) + B1 v(t-1) + ... + BM v(t-M) = 0 with Bm masked for
// m > chain position. The parity circulants of position t follow the
// bidiagonal B0 recursion from the sum of every other edge of row block t.
using Bits = std::vector<uint8_t>;  // [col][bit]

Bits RowSums(const Profile &p, int chain_pos, const Bits *history[kMatrices], const Bits &own, int k,
             bool with_parity) {
  Bits sums(kRowsMax * kZ, 0);
  for (int m = 0; m <= p.memory && m <= chain_pos; m++) {
    const Bits &src = m == 0 ? own : *history[m];
    for (int j = 0; j < p.rows; j++) {
      for (int c = 0; c < kCols; c++) {
        if (!p.nz[m][j][c]) continue;
        if (m == 0 && c >= k && !with_parity) continue;
        for (int z = 0; z < kZ; z++) sums[j * kZ + z] ^= src[c * kZ + (z + p.shift[m][j][c]) % kZ];
      }
    }
  }
  return sums;
}

void Encode(const Profile &p, int chain_pos, const Bits *history[kMatrices], Bits &pos) {
  const int k = kCols - p.rows;
  Bits sums = RowSums(p, chain_pos, history, pos, k, false);
  for (int j = 0; j < p.rows; j++) {
    const int own = p.shift[0][j][k + j];
    for (int z = 0; z < kZ; z++) {
      uint8_t bit = sums[j * kZ + z];
      if (j > 0) bit ^= pos[(k + j - 1) * kZ + (z + p.shift[0][j][k + j - 1]) % kZ];
      pos[(k + j) * kZ + (z + own) % kZ] = bit;
    }
  }

  // The bench checks its own codeword, so that a clean stream is known clean.
  Bits check = RowSums(p, chain_pos, history, pos, k, true);
  for (uint8_t bit : check) {
    if (bit) {
      std::printf("bench encoder: row block not satisfied\n");
      std::exit(2);
    }
  }
}

// ----------------------------------------------------------------------------
// Scenario description
// ----------------------------------------------------------------------------
struct BitSpot {
  int pos, col, bit;
};

struct FrameSpec {
  int slot = 0;
  bool valid = true;
  bool priming = false;
  bool chain_start = false;
  bool last = false;
  bool restart_after = false;
  bool announce = false;
  int announce_slot = 0;
  int countdown = 0;
  std::vector<int> idle;
  int used_blocks = -1;
  std::vector<BitSpot> flips;
  std::vector<BitSpot> zeros;
  bool crc_bad = false;
  bool clear_before = false;
  int clear_at = -1;
  bool reset_before = false;
  int reset_at = -1;
  bool erase_overhead = false;
};

struct Scenario {
  std::string name;
  std::vector<FrameSpec> frames;
  bool count_uncorrectable = true;
  int memory[2] = {2, 2};
};

// ----------------------------------------------------------------------------
// Exit stream
// ----------------------------------------------------------------------------
struct Position {
  std::vector<uint8_t> hard;  // [col][bit]
  std::vector<uint8_t> zero;
  int frame = 0;
  int pos = 0;
  int slot = 0;
  bool tag_valid = false, deliver = false, term = false, last = false, chain_start = false;
  int frame_idx = 0;
  int memory = 2;
  bool desc_valid = false, skip = false, mask_b1 = false, mask_b2 = false, mask_b3 = false;
  bool clear_before = false;
  bool reset_before = false;
  long long exit_drive = -1;  // drive index of word 5
  long long first_drive = -1;
};

struct ExpectedBlock {
  std::vector<uint8_t> data;
  bool marked = false;
  bool at_risk = false;
  int first_position = 0;
};

struct ExpectedArm {
  long long cycle;
  int slot;
  int frame_idx;
};

// Cycles in which a voted arm holds its slot, both ends included
struct ExpectedHold {
  long long first;
  long long last;
  int slot;
};

std::vector<Position> BuildStream(const Scenario &s, std::mt19937 &rng) {
  std::vector<Position> stream;
  std::vector<Bits> previous(kMatrices, Bits(kCols * kZ, 0));
  int chain_pos = 0;
  int frame_idx = 0;

  for (size_t f = 0; f < s.frames.size(); f++) {
    const FrameSpec &spec = s.frames[f];
    const Profile &prof = profiles[spec.slot];
    const int memory = prof.memory;
    const int k = InfoCols(spec.slot);
    const int info_bits = kPositions * k * kZ;
    const int slots = scw_frame_slots(k, kZ);
    const int usable = spec.last ? LastSlots(spec.slot) : slots;
    std::vector<uint8_t> info(info_bits, 0);

    // Overhead
    uint64_t aw = scw_ref_align_word();
    for (int i = 0; i < 64; i++) info[i] = static_cast<uint8_t>(((aw >> i) & 1u) ^ spec.slot);
    info[SCW_OH_SLOT] = static_cast<uint8_t>(spec.slot);
    info[SCW_OH_ANN_VALID] = spec.announce;
    info[SCW_OH_ANN_SLOT] = static_cast<uint8_t>(spec.announce_slot);
    for (int i = 0; i < 4; i++) info[SCW_OH_COUNT + i] = static_cast<uint8_t>((spec.countdown >> i) & 1);
    info[SCW_OH_LAST] = spec.last;
    int used = spec.used_blocks < 0 ? usable : std::min(spec.used_blocks, usable);
    for (int b = 0; b < used; b++) {
      if (std::find(spec.idle.begin(), spec.idle.end(), b) != spec.idle.end()) continue;
      info[SCW_OH_MAP + b] = 1;
      for (int i = 0; i < kBlockBits; i++) info[kOverheadBits + kBlockBits * b + i] = rng() & 1;
    }

    // Last-frame CRC over positions 12 - 2M to 11 - M
    if (spec.last) {
      const int first = (kPositions - 2 * memory) * k * kZ;
      const int count = memory * k * kZ - 32;
      uint32_t crc = scw_frame_crc(&info[first], count);
      if (spec.crc_bad) crc ^= 1u << (rng() % 32);
      for (int i = 0; i < 32; i++) info[first + count + i] = static_cast<uint8_t>((crc >> (31 - i)) & 1u);
    }

    if (spec.chain_start) chain_pos = 0;
    for (int p = 0; p < kPositions; p++) {
      Position pos;
      pos.hard.assign(kCols * kZ, 0);
      for (int c = 0; c < k; c++) {
        for (int b = 0; b < kZ; b++) pos.hard[c * kZ + b] = info[(p * k + c) * kZ + b];
      }
      const Bits *history[kMatrices] = {nullptr, &previous[0], &previous[1], &previous[2]};
      Encode(prof, chain_pos, history, pos.hard);
      for (int m = kMatrices - 1; m > 0; m--) previous[m] = previous[m - 1];
      previous[0] = pos.hard;
      chain_pos++;
      if (!spec.valid) {
        for (auto &bit : pos.hard) bit = rng() & 1;
      }

      pos.zero.assign(kCols * kZ, 0);
      for (const auto &spot : spec.flips) {
        if (spot.pos == p) pos.hard[spot.col * kZ + spot.bit] ^= 1;
      }
      for (const auto &spot : spec.zeros) {
        if (spot.pos == p) pos.zero[spot.col * kZ + spot.bit] = 1;
      }
      // A zero-LLR burst leaves every information bit of position 0 at
      // posterior 0, which decides as bit 0.
      if (spec.erase_overhead && p == 0) {
        for (int i = 0; i < k * kZ; i++) {
          pos.zero[i] = 1;
          pos.hard[i] = 0;
        }
      }

      pos.frame = static_cast<int>(f);
      pos.pos = p;
      pos.slot = spec.slot;
      pos.memory = memory;
      pos.tag_valid = spec.valid;
      pos.deliver = spec.valid && !spec.priming;
      pos.term = (spec.last || spec.restart_after) && p >= kPositions - memory;
      pos.last = pos.term;
      pos.chain_start = spec.chain_start;
      pos.frame_idx = frame_idx;
      pos.desc_valid = spec.valid;
      pos.skip = spec.priming && p < memory;
      pos.mask_b1 = spec.chain_start && p < 1;
      pos.mask_b2 = spec.chain_start && p < 2;
      pos.mask_b3 = spec.chain_start && p < 3;
      pos.clear_before = (spec.clear_before && p == 0) || p == spec.clear_at;
      pos.reset_before = (spec.reset_before && p == 0) || p == spec.reset_at;
      stream.push_back(pos);
    }
    frame_idx = (frame_idx + 1) % 16;
  }
  return stream;
}

// ----------------------------------------------------------------------------
// Reference deframer
// ----------------------------------------------------------------------------
struct Reference {
  std::vector<bool> judged, uncorrectable;
  std::vector<ExpectedBlock> blocks;
  std::vector<ExpectedArm> arms;
  std::vector<ExpectedHold> holds;
  std::vector<int> uncorrectable_events;  // positions, in order
  int uncorrectable_count = 0;
};

// A clear or a reset flushes every record, so the positions before it that
// still wait for row blocks are never judged. It arrives with the last word
// of the position before, which is lost as well.
bool Cut(const Position &p) { return p.clear_before || p.reset_before; }

bool RowBlockFails(const std::vector<Position> &stream, int r) {
  const Position &row = stream[r];
  if (!row.desc_valid || row.skip) return false;
  const Profile &p = profiles[row.slot];
  for (int j = 0; j < p.rows; j++) {
    for (int z = 0; z < kZ; z++) {
      int parity = 0;
      for (int m = 0; m <= p.memory; m++) {
        if (m == 1 && row.mask_b1) continue;
        if (m == 2 && row.mask_b2) continue;
        if (m == 3 && row.mask_b3) continue;
        if (r - m < 0) continue;
        const Position &src = stream[r - m];
        for (int c = 0; c < kCols; c++) {
          if (!p.nz[m][j][c]) continue;
          parity ^= src.hard[c * kZ + (z + p.shift[m][j][c]) % kZ];
        }
      }
      if (parity) return true;
    }
  }
  return false;
}

// The CRC positions of a memory-M last frame start at stream index first
bool CrcOk(const std::vector<Position> &stream, int first) {
  const int k = InfoCols(stream[first].slot);
  std::vector<uint8_t> bits;
  for (int q = 0; q < stream[first].memory; q++) {
    for (int c = 0; c < k; c++) {
      for (int b = 0; b < kZ; b++) bits.push_back(stream[first + q].hard[c * kZ + b]);
    }
  }
  const int count = static_cast<int>(bits.size()) - 32;
  uint32_t crc = scw_frame_crc(bits.data(), count);
  for (int i = 0; i < 32; i++) {
    if (bits[count + i] != ((crc >> (31 - i)) & 1u)) return false;
  }
  return true;
}

Reference Judge(const std::vector<Position> &stream) {
  Reference ref;
  const int n = static_cast<int>(stream.size());
  std::vector<bool> fails(n), cover1(n), cover2(n), cover3(n);
  for (int r = 0; r < n; r++) {
    fails[r] = RowBlockFails(stream, r);
    cover1[r] = fails[r] && !stream[r].mask_b1;
    cover2[r] = fails[r] && !stream[r].mask_b2;
    cover3[r] = fails[r] && !stream[r].mask_b3 && profiles[stream[r].slot].memory == 3;
  }

  // A position is judged three slots after it leaves, valid slots or not,
  // unless a clear comes before the slot after them. Slots past the stream
  // are invalid and cover nothing.
  auto cut_at = [&](int g) { return g < n && Cut(stream[g]); };
  auto term_at = [&](int g) { return g < n && stream[g].term; };
  auto cover1_at = [&](int g) { return g < n && cover1[g]; };
  auto cover2_at = [&](int g) { return g < n && cover2[g]; };
  auto cover3_at = [&](int g) { return g < n && cover3[g]; };
  ref.judged.assign(n, false);
  ref.uncorrectable.assign(n, false);
  for (int g = 0; g < n; g++) {
    if (!stream[g].tag_valid) continue;
    if (cut_at(g + 1) || cut_at(g + 2) || cut_at(g + 3) || cut_at(g + 4)) continue;
    const Position &pos = stream[g];
    const int k = InfoCols(pos.slot);
    bool zero = false;
    for (int c = 0; c < k; c++) {
      for (int b = 0; b < kZ; b++) zero = zero || pos.zero[c * kZ + b];
    }
    bool bad = zero || fails[g];
    // In a last frame the CRC positions 12 - 2M to 11 - M are judged by the
    // CRC and by the row blocks up to 11 - M.
    const int crc_first = kPositions - 2 * pos.memory;
    const int crc_last = kPositions - 1 - pos.memory;
    const int to_last = crc_last - pos.pos;
    const bool last_frame = pos.pos >= crc_first && pos.pos <= crc_last && term_at(g + to_last + 1);
    if (last_frame) {
      bad = bad || !CrcOk(stream, g - (pos.pos - crc_first));
      if (to_last >= 1) bad = bad || cover1_at(g + 1);
      if (to_last >= 2) bad = bad || cover2_at(g + 2);
    } else {
      bad = bad || cover1_at(g + 1) || cover2_at(g + 2) || cover3_at(g + 3);
    }
    ref.judged[g] = true;
    ref.uncorrectable[g] = bad;
    if (bad && pos.deliver) {
      ref.uncorrectable_count++;
      ref.uncorrectable_events.push_back(g);
    }
  }

  // Blocks, and the frames whose blocks a clear may cut
  int frames = n / kPositions;
  std::vector<bool> risky(frames, false);
  for (int g = 0; g < n; g++) {
    if (!Cut(stream[g])) continue;
    for (int d = 0; d <= 4 && g - d >= 0; d++) risky[(g - d) / kPositions] = true;
  }
  for (int f = 0; f < frames; f++) {
    const int base = f * kPositions;
    const Position &head = stream[base];
    if (!head.tag_valid || !head.deliver) continue;
    const int k = InfoCols(head.slot);
    const int kz = k * kZ;
    std::vector<uint8_t> info(kPositions * kz);
    for (int p = 0; p < kPositions; p++) {
      for (int c = 0; c < k; c++) {
        for (int b = 0; b < kZ; b++) info[(p * k + c) * kZ + b] = stream[base + p].hard[c * kZ + b];
      }
    }
    const bool trusted = ref.judged[base] && !ref.uncorrectable[base];
    const int slots = scw_frame_slots(k, kZ);
    for (int b = 0; b < slots; b++) {
      // An untrusted overhead also selects the slots whose map bit is a zero bit
      const bool erased = head.zero[SCW_OH_MAP + b] != 0;
      if (!info[SCW_OH_MAP + b] && (trusted || !erased)) continue;
      const int first_bit = kOverheadBits + kBlockBits * b;
      const int first_pos = first_bit / kz;
      const int last_pos = (first_bit + kBlockBits - 1) / kz;
      bool all_judged = true;
      ExpectedBlock block;
      block.data.assign(info.begin() + first_bit, info.begin() + first_bit + kBlockBits);
      // Bits in a termination position were replaced at window entry
      block.marked = !trusted || stream[base + last_pos].term;
      for (int p = first_pos; p <= last_pos; p++) {
        all_judged = all_judged && ref.judged[base + p];
        block.marked = block.marked || ref.uncorrectable[base + p];
      }
      block.at_risk = risky[f];
      block.first_position = base + first_pos;
      if (all_judged || block.at_risk) ref.blocks.push_back(block);
    }
  }

  // Vote, restarted by every clear up to the frame's own judgement. Only the
  // trusted overhead of a delivered frame votes. The vote reaches every frame
  // as its position 3 leaves, valid or invalid, unless a clear cuts it off
  // first, and a pair ends when the frame at its target index is reached,
  // before that frame's own announcement is counted.
  int votes = 0, vote_slot = 0, vote_frame = 0;
  int scanned = 0;
  for (int f = 0; f < frames; f++) {
    const int base = f * kPositions;
    for (; scanned <= base + 4 && scanned < n; scanned++) {
      if (Cut(stream[scanned])) votes = 0;
    }
    const bool reached = !cut_at(base + 1) && !cut_at(base + 2) && !cut_at(base + 3) && !cut_at(base + 4);
    if (reached && stream[base].frame_idx == vote_frame) votes = 0;
    if (!ref.judged[base] || ref.uncorrectable[base] || !stream[base].deliver) continue;
    const std::vector<uint8_t> &word = stream[base].hard;
    if (!word[SCW_OH_ANN_VALID]) continue;
    int slot = word[SCW_OH_ANN_SLOT];
    int count = 0;
    for (int i = 0; i < 4; i++) count |= word[SCW_OH_COUNT + i] << i;
    int target = (stream[base].frame_idx + count) % 16;
    if (votes > 0 && slot == vote_slot && target == vote_frame) {
      if (votes < 3) {
        votes++;
        if (votes == 3) {
          // A clear while the arm waits out its delay cancels it
          long long cycle = stream[base + 3].first_drive + kArmDelayWords;
          bool cancelled = false;
          for (int g = base + 5; g < n && stream[g].first_drive < cycle; g++) {
            cancelled = cancelled || Cut(stream[g]);
          }
          if (!cancelled) ref.arms.push_back({cycle, slot, target});

          // The slot is held from the cycle in which the third vote is
          // counted, that of the verdict of its position 0, up to the arm
          // cycle. A clear ends the hold in its own cycle, and a reset
          // after its first cycle.
          long long hold_last = cycle;
          for (int g = base + 5; g < n && stream[g].first_drive <= cycle; g++) {
            if (Cut(stream[g])) {
              hold_last = stream[g].first_drive - (stream[g].reset_before ? 0 : 1);
              break;
            }
          }
          ref.holds.push_back({stream[base].exit_drive + kVerdictDelay, hold_last, slot});
        }
      }
    } else {
      votes = 1;
      vote_slot = slot;
      vote_frame = target;
    }
  }
  return ref;
}

// ----------------------------------------------------------------------------
// Scenarios
// ----------------------------------------------------------------------------
FrameSpec Plain(int slot) {
  FrameSpec f;
  f.slot = slot;
  return f;
}

std::vector<Scenario> MakeScenarios(std::mt19937 &rng) {
  std::vector<Scenario> list;
  auto random_spot = [&](int pos, int k) {
    return BitSpot{pos, static_cast<int>(rng() % k), static_cast<int>(rng() % kZ)};
  };

  // Clean chains at both rates, with idle blocks
  for (int slot = 0; slot < 2; slot++) {
    Scenario s;
    s.name = "clean slot " + std::to_string(slot);
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 5; f++) {
      FrameSpec frame = Plain(slot);
      if (f == 1) frame.idle = {0, 2, 3};
      if (f == 2) frame.used_blocks = 1;
      if (f == 3) frame.used_blocks = 0;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(slot));
    list.push_back(s);
  }

  // Bit errors and zero bits
  for (int slot = 0; slot < 2; slot++) {
    Scenario s;
    s.name = "errors slot " + std::to_string(slot);
    const int k = InfoCols(slot);
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 6; f++) {
      FrameSpec frame = Plain(slot);
      if (f == 0) frame.flips = {random_spot(5, k)};
      if (f == 1) frame.flips = {random_spot(0, k)};
      if (f == 2) frame.zeros = {random_spot(3, k)};
      if (f == 3) frame.zeros = {BitSpot{7, k + 1, 3}};
      if (f == 4) frame.flips = {BitSpot{11, kCols - 1, 0}, random_spot(9, k)};
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(slot));
    list.push_back(s);
  }

  // Switch with announcements, a disagreeing restart and an untrusted vote
  {
    Scenario s;
    s.name = "vote and switch";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 3; f++) s.frames.push_back(Plain(0));
    // Frames 4 to 12 announce a switch at frame 13; frame 5 disagrees and
    // frame 7 is untrusted.
    for (int f = 4; f <= 12; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 13 - f;
      if (f == 5) frame.countdown = 3;
      if (f == 7) frame.flips = {BitSpot{0, 1, 5}};
      frame.last = f == 12;
      s.frames.push_back(frame);
    }
    FrameSpec next = Plain(1);
    next.chain_start = true;
    s.frames.push_back(next);
    s.frames.push_back(Plain(1));
    s.frames.push_back(Plain(1));
    list.push_back(s);
  }

  // A new chain after a full frame, whose positions 10 and 11 enter as
  // termination positions while its blocks fill them. At rate 7/8 the last
  // block lies in positions 10 and 11 only.
  {
    Scenario s;
    s.name = "restart after a full frame";
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    s.frames.push_back(Plain(1));
    FrameSpec full = Plain(1);
    full.restart_after = true;
    s.frames.push_back(full);
    FrameSpec next = Plain(0);
    next.chain_start = true;
    s.frames.push_back(next);
    s.frames.push_back(Plain(0));
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Last frame with a bad CRC
  {
    Scenario s;
    s.name = "last frame crc";
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    FrameSpec good = Plain(1);
    good.last = true;
    s.frames.push_back(good);
    FrameSpec bad = Plain(0);
    bad.chain_start = true;
    bad.last = true;
    bad.crc_bad = true;
    s.frames.push_back(bad);
    FrameSpec next = Plain(1);
    next.chain_start = true;
    s.frames.push_back(next);
    s.frames.push_back(Plain(1));
    list.push_back(s);
  }

  // Invalid and undelivered frames, and a clear in mid-traffic
  {
    Scenario s;
    s.name = "clear and relock";
    s.count_uncorrectable = false;
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 2; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 9 - f;
      s.frames.push_back(frame);
    }
    for (int f = 0; f < 3; f++) {
      FrameSpec frame = Plain(0);
      frame.valid = false;
      frame.clear_before = f == 0;
      s.frames.push_back(frame);
    }
    FrameSpec relock = Plain(0);
    relock.chain_start = true;
    relock.priming = true;
    relock.announce = true;
    relock.announce_slot = 1;
    relock.countdown = 9;
    s.frames.push_back(relock);
    for (int f = 0; f < 3; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 8 - f;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // An invalid frame in lock, then a reset in mid-traffic
  {
    Scenario s;
    s.name = "invalid and reset";
    s.count_uncorrectable = false;
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    s.frames.push_back(Plain(1));
    FrameSpec invalid = Plain(1);
    invalid.valid = false;
    s.frames.push_back(invalid);
    FrameSpec primed = Plain(1);
    primed.chain_start = true;
    primed.priming = true;
    s.frames.push_back(primed);
    for (int f = 0; f < 2; f++) {
      FrameSpec frame = Plain(1);
      frame.announce = true;
      frame.announce_slot = 0;
      frame.countdown = 12 - f;
      s.frames.push_back(frame);
    }
    FrameSpec reset = Plain(1);
    reset.valid = false;
    reset.reset_before = true;
    s.frames.push_back(reset);
    FrameSpec relock = Plain(1);
    relock.chain_start = true;
    relock.priming = true;
    s.frames.push_back(relock);
    for (int f = 0; f < 3; f++) {
      FrameSpec frame = Plain(1);
      frame.announce = true;
      frame.announce_slot = 0;
      frame.countdown = 9 - f;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(1));
    list.push_back(s);
  }

  // A valid frame followed by invalid frames in lock. The last positions of
  // the valid frame are judged on time, by row blocks that cover nothing.
  {
    Scenario s;
    s.name = "valid then invalid";
    const int k = InfoCols(0);
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 2; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 10 - f;
      if (f == 1) frame.flips = {random_spot(11, k)};
      s.frames.push_back(frame);
    }
    for (int f = 0; f < 2; f++) {
      FrameSpec invalid = Plain(0);
      invalid.valid = false;
      s.frames.push_back(invalid);
    }
    FrameSpec primed = Plain(0);
    primed.chain_start = true;
    primed.priming = true;
    primed.announce = true;
    primed.announce_slot = 1;
    primed.countdown = 7;
    s.frames.push_back(primed);
    FrameSpec next = Plain(0);
    next.announce = true;
    next.announce_slot = 1;
    next.countdown = 6;
    s.frames.push_back(next);
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Erased overheads: every slot is delivered and marked, also idle ones,
  // and an erased frame before an invalid one still leaves in time
  for (int slot = 0; slot < 2; slot++) {
    Scenario s;
    s.name = "erased overhead " + std::to_string(slot);
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    s.frames.push_back(Plain(slot));
    FrameSpec erased = Plain(slot);
    erased.erase_overhead = true;
    erased.idle = {1, 4};
    erased.used_blocks = 6;
    s.frames.push_back(erased);
    s.frames.push_back(Plain(slot));
    FrameSpec erased_again = Plain(slot);
    erased_again.erase_overhead = true;
    s.frames.push_back(erased_again);
    FrameSpec invalid = Plain(slot);
    invalid.valid = false;
    s.frames.push_back(invalid);
    list.push_back(s);
  }

  // Random errors over long chains
  for (int k = 0; k < 2; k++) {
    Scenario s;
    s.name = "random " + std::to_string(k);
    int slot = k;
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 10; f++) {
      FrameSpec frame = Plain(slot);
      int errors = static_cast<int>(rng() % 3);
      for (int e = 0; e < errors; e++) {
        frame.flips.push_back(BitSpot{static_cast<int>(rng() % 12), static_cast<int>(rng() % kCols),
                                      static_cast<int>(rng() % kZ)});
      }
      if (rng() % 4 == 0) {
        frame.zeros.push_back(BitSpot{static_cast<int>(rng() % 12), static_cast<int>(rng() % kCols),
                                      static_cast<int>(rng() % kZ)});
      }
      for (int b = 0; b < 6; b++) {
        if (rng() % 3 == 0) frame.idle.push_back(static_cast<int>(rng() % 9));
      }
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(slot));
    list.push_back(s);
  }

  // A priming frame with errors and an announcement, which neither counts
  // nor votes, so the two frames after it cannot arm
  {
    Scenario s;
    s.name = "priming overhead";
    const int k = InfoCols(0);
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    first.announce = true;
    first.announce_slot = 1;
    first.countdown = 3;
    first.flips = {BitSpot{5, 0, 7}, BitSpot{9, 2, 11}};
    first.zeros = {BitSpot{7, k - 1, 3}};
    s.frames.push_back(first);
    for (int f = 1; f <= 2; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 3 - f;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(0));
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Six announcements of one pair arm once, and three of another pair arm
  // again, after which the same pair is ignored
  {
    Scenario s;
    s.name = "repeated pair";
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 6; f++) {
      FrameSpec frame = Plain(1);
      frame.announce = true;
      frame.announce_slot = 0;
      frame.countdown = 10 - f;
      s.frames.push_back(frame);
    }
    for (int f = 7; f <= 10; f++) {
      FrameSpec frame = Plain(1);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 13 - f;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(1));
    s.frames.push_back(Plain(1));
    list.push_back(s);
  }

  // A clear while the arm waits out its delay cancels it and the vote. The
  // positions whose row blocks it cuts off, one with an error, are not judged.
  {
    Scenario s;
    s.name = "clear while arming";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 6; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 9 - f;
      if (f == 3) {
        frame.clear_at = 5;
        frame.flips = {BitSpot{3, 1, 4}};
      }
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(0));
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // A switch to slot 1 at frame 6 arms after frames 1 to 3, and frames 4 and
  // 5 repeat it unheeded. Frame 6 ends the pair, so a later switch to slot 1
  // at frame 22, index 6 again, announced with lead 8, arms at its third
  // announcement, and its last five are again unheeded.
  {
    Scenario s;
    s.name = "pair announced again";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 24; f++) {
      FrameSpec frame = Plain(0);
      const bool early = f <= 5;
      const bool late = f >= 14 && f <= 21;
      frame.announce = early || late;
      frame.announce_slot = 1;
      frame.countdown = early ? 6 - f : 22 - f;
      s.frames.push_back(frame);
    }
    list.push_back(s);
  }

  // Pairs that end at their target with one or two votes. Two agreeing
  // announcements for frame 4, then an untrusted one, leave two votes when
  // frame 4 is reached, so frames 12 to 14, which name index 4 again, arm at
  // their third. One announcement of slot 0 for frame 20 is then ended at
  // frame 20, so the two for slot 0 and index 4 in frames 26 and 27 do not
  // arm.
  {
    Scenario s;
    s.name = "partial pair ends";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 29; f++) {
      FrameSpec frame = Plain(0);
      if (f <= 3 || (f >= 12 && f <= 14)) {
        frame.announce = true;
        frame.announce_slot = 1;
        frame.countdown = (f <= 3 ? 4 : 20) - f;
      }
      if (f == 3) frame.flips = {BitSpot{0, 1, 5}};
      if (f == 15 || f == 26 || f == 27) {
        frame.announce = true;
        frame.announce_slot = 0;
        frame.countdown = f == 15 ? 5 : 36 - f;
      }
      s.frames.push_back(frame);
    }
    list.push_back(s);
  }

  // The frame that the vote reaches carries an announcement. Frame 6, the
  // target of an armed pair, starts the vote for the next switch, which arms
  // at frame 8. Frames 10 and 11 then vote for frame 12, and frame 12 itself
  // names index 12 with countdown 0, outside the range that a transmitter
  // sends, which is the one overhead in which the order shows. The pair ends
  // first, so that announcement is a first vote and frame 13 a second, and
  // frame 14 arms.
  {
    Scenario s;
    s.name = "reached frame announces";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    const int counts[15] = {0, 5, 4, 3, 0, 0, 8, 7, 6, 0, 2, 1, 0, 15, 14};
    for (int f = 1; f <= 17; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = (f >= 1 && f <= 3) || (f >= 6 && f <= 8) || (f >= 10 && f <= 14);
      frame.announce_slot = (f >= 6 && f <= 8) ? 0 : 1;
      frame.countdown = f < 15 ? counts[f] : 0;
      s.frames.push_back(frame);
    }
    list.push_back(s);
  }

  // Pairs whose target frame enters invalid, its slot not being valid. Two
  // announcements for frame 4, which enters invalid, end there, so frames 12
  // to 14, which name slot 1 and index 4 again, arm at their third.
  {
    Scenario s;
    s.name = "invalid target, partial pair";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 21; f++) {
      FrameSpec frame = Plain(0);
      if (f <= 2 || (f >= 12 && f <= 14)) {
        frame.announce = true;
        frame.announce_slot = 1;
        frame.countdown = (f <= 2 ? 4 : 20) - f;
      }
      frame.valid = f != 4;
      frame.chain_start = f == 5;
      frame.priming = f == 5;
      s.frames.push_back(frame);
    }
    list.push_back(s);
  }

  // A switch to slot 1 at frame 6 arms after frames 1 to 3, and frame 6
  // enters invalid in slot 1. The pair ends there, and the chain restarts in
  // slot 0 at frame 7. Frames 14 to 16 announce slot 1 at frame 22, index 6
  // again, and arm at the third.
  {
    Scenario s;
    s.name = "invalid target, armed pair";
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 23; f++) {
      FrameSpec frame = Plain(f == 6 ? 1 : 0);
      if (f <= 5 || (f >= 14 && f <= 16)) {
        frame.announce = true;
        frame.announce_slot = 1;
        frame.countdown = (f <= 5 ? 6 : 22) - f;
      }
      frame.valid = f != 6;
      frame.chain_start = f == 7;
      frame.priming = f == 7;
      s.frames.push_back(frame);
    }
    list.push_back(s);
  }

  // A reset while the arm waits out its delay, which holds its slot up to
  // the first reset cycle. The positions of the frame after the reset still
  // exit valid here, which the window would not do, so their verdicts are
  // not counted.
  {
    Scenario s;
    s.name = "reset while arming";
    s.count_uncorrectable = false;
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 3; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 9 - f;
      if (f == 3) frame.reset_at = 6;
      s.frames.push_back(frame);
    }
    FrameSpec relock = Plain(0);
    relock.valid = false;
    s.frames.push_back(relock);
    FrameSpec primed = Plain(0);
    primed.chain_start = true;
    primed.priming = true;
    s.frames.push_back(primed);
    s.frames.push_back(Plain(0));
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Memory 3 at both rates: a priming frame that skips three row blocks,
  // bit errors whose row blocks reach back three positions, and zero bits
  for (int slot = 0; slot < 2; slot++) {
    Scenario s;
    s.name = "memory 3 errors slot " + std::to_string(slot);
    s.memory[0] = s.memory[1] = 3;
    const int k = kCols - base_profiles[1][slot].rows;
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    first.flips = {BitSpot{1, 0, 3}, BitSpot{2, k, 5}};
    s.frames.push_back(first);
    for (int f = 0; f < 6; f++) {
      FrameSpec frame = Plain(slot);
      if (f == 0) frame.flips = {random_spot(5, k)};
      if (f == 1) frame.flips = {random_spot(0, k), BitSpot{8, kCols - 1, 7}};
      if (f == 2) frame.zeros = {random_spot(3, k)};
      if (f == 3) frame.flips = {BitSpot{11, kCols - 2, 0}, random_spot(9, k)};
      if (f == 4) frame.idle = {1, 2};
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(slot));
    list.push_back(s);
  }

  // Last frames of memory 3: a good CRC with an error in a termination
  // position, which the CRC positions 6 to 8 must not see, then an error in
  // position 8, which fails the CRC and so positions 6 to 8, then a bad CRC
  {
    Scenario s;
    s.name = "memory 3 last frame crc";
    s.memory[0] = s.memory[1] = 3;
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    FrameSpec good = Plain(1);
    good.last = true;
    good.flips = {BitSpot{9, kCols - 1, 2}};
    s.frames.push_back(good);
    FrameSpec hit = Plain(0);
    hit.chain_start = true;
    s.frames.push_back(hit);
    FrameSpec broken = Plain(0);
    broken.last = true;
    broken.flips = {BitSpot{8, 2, 17}};
    s.frames.push_back(broken);
    FrameSpec bad = Plain(1);
    bad.chain_start = true;
    bad.last = true;
    bad.crc_bad = true;
    s.frames.push_back(bad);
    FrameSpec next = Plain(0);
    next.chain_start = true;
    s.frames.push_back(next);
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Switches between memories, slot 0 of memory 2 and slot 1 of memory 3,
  // with errors next to each chain boundary
  {
    Scenario s;
    s.name = "memory 2 to 3 and back";
    s.memory[0] = 2;
    s.memory[1] = 3;
    FrameSpec first = Plain(0);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 1; f <= 4; f++) {
      FrameSpec frame = Plain(0);
      frame.announce = true;
      frame.announce_slot = 1;
      frame.countdown = 5 - f;
      frame.last = f == 4;
      if (f == 4) frame.flips = {BitSpot{7, 3, 9}, BitSpot{11, 20, 1}};
      s.frames.push_back(frame);
    }
    for (int f = 5; f <= 9; f++) {
      FrameSpec frame = Plain(1);
      frame.chain_start = f == 5;
      frame.announce = f >= 6;
      frame.announce_slot = 0;
      frame.countdown = 10 - f;
      frame.last = f == 9;
      if (f == 5) frame.flips = {BitSpot{0, 4, 4}, BitSpot{2, 22, 30}};
      if (f == 9) frame.flips = {BitSpot{5, 1, 1}, BitSpot{10, 0, 0}};
      s.frames.push_back(frame);
    }
    FrameSpec back = Plain(0);
    back.chain_start = true;
    back.flips = {BitSpot{1, 21, 8}};
    s.frames.push_back(back);
    s.frames.push_back(Plain(0));
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // A memory-3 chain restarted after a full frame, whose positions 9 to 11
  // enter as termination positions while blocks fill them
  {
    Scenario s;
    s.name = "memory 3 restart";
    s.memory[0] = 2;
    s.memory[1] = 3;
    FrameSpec first = Plain(1);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    s.frames.push_back(Plain(1));
    FrameSpec full = Plain(1);
    full.restart_after = true;
    s.frames.push_back(full);
    FrameSpec next = Plain(0);
    next.chain_start = true;
    s.frames.push_back(next);
    s.frames.push_back(Plain(0));
    list.push_back(s);
  }

  // Random errors over long memory-3 chains, with a vote and a clear
  for (int slot = 0; slot < 2; slot++) {
    Scenario s;
    s.name = "memory 3 random " + std::to_string(slot);
    s.memory[0] = s.memory[1] = 3;
    s.count_uncorrectable = slot == 0;
    FrameSpec first = Plain(slot);
    first.chain_start = true;
    first.priming = true;
    s.frames.push_back(first);
    for (int f = 0; f < 10; f++) {
      FrameSpec frame = Plain(slot);
      int errors = static_cast<int>(rng() % 3);
      for (int e = 0; e < errors; e++) {
        frame.flips.push_back(BitSpot{static_cast<int>(rng() % 12), static_cast<int>(rng() % kCols),
                                      static_cast<int>(rng() % kZ)});
      }
      if (rng() % 4 == 0) {
        frame.zeros.push_back(BitSpot{static_cast<int>(rng() % 12), static_cast<int>(rng() % kCols),
                                      static_cast<int>(rng() % kZ)});
      }
      frame.announce = f >= 2;
      frame.announce_slot = 1 - slot;
      frame.countdown = 13 - f;
      if (slot == 1 && f == 7) frame.clear_at = 2;
      s.frames.push_back(frame);
    }
    s.frames.push_back(Plain(slot));
    list.push_back(s);
  }
  return list;
}

// ----------------------------------------------------------------------------
// Run state
// ----------------------------------------------------------------------------
struct Run {
  bool started = false;
  std::mt19937 rng{2468};
  std::vector<Scenario> scenarios;
  size_t scenario = 0;
  std::vector<Position> stream;
  Reference ref;
  long long drive = 0;
  long long observe = 0;
  long long scenario_start = 0;
  long long scenario_end = 0;
  size_t expected_block = 0;
  size_t expected_arm = 0;
  size_t expected_uncorrectable = 0;
  int seen_uncorrectable = 0;
  int mismatches = 0;
  int max_latency = 0;
  int passed = 0, failed = 0;
  bool reload = false;
};

Run run;

void Fail(const std::string &what) {
  if (run.mismatches < 6) {
    std::printf("  %s: %s at cycle %lld\n", run.scenarios[run.scenario].name.c_str(), what.c_str(),
                run.observe);
  }
  run.mismatches++;
}

void OpenScenario() {
  const Scenario &s = run.scenarios[run.scenario];
  SelectProfiles(s.memory);
  run.reload = true;
  run.stream = BuildStream(s, run.rng);
  run.scenario_start = run.drive;
  const long long body = kResetCycles;
  for (size_t g = 0; g < run.stream.size(); g++) {
    run.stream[g].first_drive = run.scenario_start + body + static_cast<long long>(g) * kPhases;
    run.stream[g].exit_drive = run.stream[g].first_drive + kPhases - 1;
  }
  run.scenario_end = run.scenario_start + body + static_cast<long long>(run.stream.size()) * kPhases + 60;
  run.ref = Judge(run.stream);
  run.expected_block = 0;
  run.expected_arm = 0;
  run.expected_uncorrectable = 0;
  run.seen_uncorrectable = 0;
  run.mismatches = 0;
}

void CloseScenario() {
  const Scenario &s = run.scenarios[run.scenario];
  while (run.expected_block < run.ref.blocks.size() && run.ref.blocks[run.expected_block].at_risk) {
    run.expected_block++;
  }
  if (run.expected_block != run.ref.blocks.size()) {
    Fail("missing blocks, " + std::to_string(run.ref.blocks.size() - run.expected_block) + " not delivered");
  }
  if (run.expected_arm != run.ref.arms.size()) Fail("missing arm");
  if (s.count_uncorrectable && run.seen_uncorrectable != run.ref.uncorrectable_count) {
    Fail("uncorrectable positions " + std::to_string(run.seen_uncorrectable) + ", expected " +
         std::to_string(run.ref.uncorrectable_count));
  }
  int delivered = static_cast<int>(run.ref.blocks.size());
  std::printf("%-28s %3d blocks, %2d uncorrectable positions, %zu arms: %s\n", s.name.c_str(), delivered,
              run.ref.uncorrectable_count, run.ref.arms.size(), run.mismatches ? "FAIL" : "pass");
  if (run.mismatches == 0) {
    run.passed++;
  } else {
    run.failed++;
  }
}

void Start() {
  run.started = true;
  LoadProfiles();
  run.scenarios = MakeScenarios(run.rng);
  OpenScenario();
}

}  // namespace

// ----------------------------------------------------------------------------
// DPI entry points
// ----------------------------------------------------------------------------
extern "C" int tb_rows(int slot) {
  LoadProfiles();
  return profiles[slot].rows;
}

extern "C" int tb_memory(int slot) {
  LoadProfiles();
  return profiles[slot].memory;
}

extern "C" void tb_lane(int slot, int group, int lane, int *valid, int *mat, int *row, int *shift) {
  LoadProfiles();
  const Lane &l = lanes[slot][group][lane];
  *valid = l.valid;
  *mat = l.mat;
  *row = l.row;
  *shift = l.shift;
}

extern "C" int tb_drive(svBit *reload, svBit *rst, svBit *clear, svBit *valid, int *phase, int *tag,
                        int *desc, svBitVecVal *hard, svBitVecVal *zero) {
  if (!run.started) Start();
  if (run.drive >= run.scenario_end) {
    CloseScenario();
    if (++run.scenario == run.scenarios.size()) return 0;
    OpenScenario();
  }
  // New profiles are loaded in the first reset cycle of their scenario
  *reload = run.reload;
  run.reload = false;
  const long long d = run.drive++;
  const long long offset = d - run.scenario_start - kResetCycles;
  const int words32 = (kWordBits + 31) / 32;
  for (int k = 0; k < words32; k++) hard[k] = zero[k] = 0;
  *rst = offset < 0;
  *clear = 0;
  *valid = 0;
  *phase = offset < 0 ? 0 : static_cast<int>(offset % kPhases);
  *tag = 0;
  *desc = 0;
  // The exit phase runs on after the stream, with invalid slots
  if (offset < 0 || offset >= static_cast<long long>(run.stream.size()) * kPhases) return 1;

  const Position &p = run.stream[offset / kPhases];
  const int k = static_cast<int>(offset % kPhases);
  // Only a valid position raises the exit valid, as the window exit does
  *valid = p.tag_valid;
  *phase = k;
  *clear = p.clear_before && k == 0;
  *rst = p.reset_before && k == 0;
  *tag = (p.tag_valid << 15) | (p.slot << 14) | (p.deliver << 13) | (p.term << 12) | (p.last << 11) |
         (p.chain_start << 10) | (p.memory << 8) | (p.frame_idx << 4) | p.pos;
  // Early stop, previous satisfied and stop flags in bits 2 to 0 stay clear
  *desc = (p.desc_valid << 14) | (p.slot << 13) | (p.skip << 12) | (p.mask_b1 << 11) |
          (p.mask_b2 << 10) | (p.mask_b3 << 9) | (12 << 5) | (1 << 3);
  for (int i = 0; i < kWordBits; i++) {
    const int index = (4 * k + i / kZ) * kZ + i % kZ;
    hard[i / 32] |= static_cast<uint32_t>(p.hard[index]) << (i % 32);
    zero[i / 32] |= static_cast<uint32_t>(p.zero[index]) << (i % 32);
  }
  return 1;
}

// The hold is sampled once the inputs of its cycle are driven, because the
// clear masks it in the clear cycle itself.
extern "C" void tb_observe_hold(int arm_pending) {
  const long long n = run.drive - 1;
  if (run.scenario >= run.scenarios.size()) return;
  int hold = 0;
  for (const ExpectedHold &h : run.ref.holds) {
    if (n >= h.first && n <= h.last) hold |= 1 << h.slot;
  }
  if (hold != arm_pending) {
    Fail("arm hold " + std::to_string(arm_pending) + ", expected " + std::to_string(hold));
  }
}

extern "C" void tb_observe(svBit tvalid, svBit tuser, const svBitVecVal *tdata, svBit arm, svBit arm_slot,
                           int arm_frame_idx, svBit uncorrectable, svBit uncorr_event, svBit rx_block,
                           svBit rx_marked) {
  if (!run.started) Start();
  const long long n = run.observe++;
  if (run.scenario >= run.scenarios.size()) return;

  if (uncorrectable != uncorr_event) Fail("uncorrectable pulse and counter event differ");
  if (uncorr_event) {
    run.seen_uncorrectable++;
    const Scenario &s = run.scenarios[run.scenario];
    if (s.count_uncorrectable) {
      if (run.expected_uncorrectable >= run.ref.uncorrectable_events.size()) {
        Fail("unexpected uncorrectable event");
      } else {
        const int g = run.ref.uncorrectable_events[run.expected_uncorrectable++];
        const long long due = run.stream[g].exit_drive + kVerdictDelay;
        if (n != due) {
          Fail("uncorrectable event of position " + std::to_string(g) + " at " + std::to_string(n) +
               ", expected " + std::to_string(due));
        }
      }
    }
  }
  if (rx_block != tvalid || rx_marked != (tvalid && tuser)) Fail("block events differ from the port");

  if (arm) {
    if (run.expected_arm >= run.ref.arms.size()) {
      Fail("unexpected arm");
    } else {
      const ExpectedArm &e = run.ref.arms[run.expected_arm++];
      if (e.cycle != n || e.slot != arm_slot || e.frame_idx != arm_frame_idx) {
        Fail("arm at " + std::to_string(n) + " slot " + std::to_string(arm_slot) + " frame " +
             std::to_string(arm_frame_idx) + ", expected " + std::to_string(e.cycle) + " slot " +
             std::to_string(e.slot) + " frame " + std::to_string(e.frame_idx));
      }
    }
  }

  if (!tvalid) return;
  std::vector<uint8_t> data(kBlockBits);
  for (int i = 0; i < kBlockBits; i++) data[i] = (tdata[i / 32] >> (i % 32)) & 1u;
  while (run.expected_block < run.ref.blocks.size()) {
    const ExpectedBlock &e = run.ref.blocks[run.expected_block];
    if (e.at_risk && e.data != data) {
      run.expected_block++;
      continue;
    }
    break;
  }
  if (run.expected_block >= run.ref.blocks.size()) {
    Fail("unexpected block");
    return;
  }
  const ExpectedBlock &e = run.ref.blocks[run.expected_block++];
  if (e.data != data) Fail("block data");
  if (!e.at_risk && e.marked != static_cast<bool>(tuser)) Fail("block marker");
  const int latency = static_cast<int>(n - run.stream[e.first_position].exit_drive);
  run.max_latency = std::max(run.max_latency, latency);
  if (latency > kLatencyLimit) Fail("latency " + std::to_string(latency));
}

extern "C" int tb_finish(int z) {
  std::printf("deframer at Z = %d, longest exit to block latency %d cycles\n", z, run.max_latency);
  std::printf("%d passed, %d failed\n", run.passed, run.failed);
  return run.failed;
}
