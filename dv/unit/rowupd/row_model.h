// =============================================================================
// row_model.h : reference model of row training
// =============================================================================

#ifndef ROW_MODEL_H
#define ROW_MODEL_H

#include <cstdint>

namespace rowmodel {

constexpr int kEntries  = 11;
constexpr int kMaxHist  = 8;
constexpr int kConfMax  = 7;
constexpr int kEpochMod = 16;

struct Entry {
  uint64_t line = 0;
  int pos = 0;
  int conf = 0;

  bool operator==(const Entry& o) const {
    return line == o.line && pos == o.pos && conf == o.conf;
  }
};

struct Row {
  Entry entry[kEntries];
  uint32_t key_tag = 0;
  int epoch = 0;
  int rsvd = 0;

  bool operator==(const Row& o) const {
    for (int j = 0; j < kEntries; j++) {
      if (!(entry[j] == o.entry[j])) return false;
    }
    return key_tag == o.key_tag && epoch == o.epoch;
  }
  bool operator!=(const Row& o) const { return !(*this == o); }

  // Every bit, reserved field included
  bool same_bits(const Row& o) const { return *this == o && rsvd == o.rsvd; }
};

struct Training {
  uint32_t key_tag = 0;
  bool new_key = false;
  int epoch = 0;
  int hist = 1;
  uint64_t succ[kMaxHist] = {};
};

struct Method {
  int prune_limit = 4;
  int thin_frac = 2;
  bool thin_en = true;
  bool decay_en = true;
};

enum Outcome { kChanged = 0, kUnchanged = 1, kDiscarded = 2 };

struct Result {
  Row row;
  Outcome outcome = kUnchanged;
  bool match = false;
  int dropped = 0;
  bool thinned = false;
  bool pruned = false;
};

inline int entries_at(const Row& r, int pos) {
  int n = 0;
  for (const Entry& e : r.entry) {
    if (e.conf != 0 && e.pos == pos) n++;
  }
  return n;
}

inline bool row_full(const Row& r) {
  for (const Entry& e : r.entry) {
    if (e.conf == 0) return false;
  }
  return true;
}

// Decay, tag check, then one insert or increment per successor in position
// order, thinning before pruning. Emptying an entry clears its confidence.
// A training counts as thinned whenever the thinning step runs.
inline Result train(const Row& stored, const Training& t, const Method& m) {
  Result res;

  bool stored_has_entries = false;
  for (const Entry& e : stored.entry) {
    if (e.conf != 0) stored_has_entries = true;
  }
  if (!t.new_key && (stored.key_tag != t.key_tag || !stored_has_entries)) {
    res.row = stored;
    res.outcome = kDiscarded;
    res.match = false;
    return res;
  }

  Row d = stored;
  int elapsed = m.decay_en ? ((t.epoch - stored.epoch) % kEpochMod + kEpochMod) % kEpochMod : 0;
  for (Entry& e : d.entry) {
    e.conf = (elapsed >= 3) ? 0 : (e.conf >> elapsed);
  }
  if (t.new_key && stored.key_tag != t.key_tag) {
    d = Row();
  }
  d.key_tag = t.key_tag;

  res.match = true;
  for (int q = 1; q <= t.hist && q <= kMaxHist; q++) {
    uint64_t line = t.succ[q - 1];
    int pos = q - 1;

    int hit = -1;
    for (int j = 0; j < kEntries && hit < 0; j++) {
      if (d.entry[j].conf != 0 && d.entry[j].line == line && d.entry[j].pos == pos) hit = j;
    }
    if (hit >= 0) {
      if (d.entry[hit].conf < kConfMax) d.entry[hit].conf++;
      continue;
    }
    res.match = false;

    bool over = entries_at(d, pos) >= m.prune_limit;
    bool full = row_full(d);
    if (m.thin_en && (over || full)) {
      int peak = 0;
      for (const Entry& e : d.entry) peak = e.conf > peak ? e.conf : peak;
      for (Entry& e : d.entry) {
        if (8 * e.conf < m.thin_frac * peak) e.conf = 0;
      }
      res.thinned = true;
    }

    if (entries_at(d, pos) >= m.prune_limit) {
      for (Entry& e : d.entry) {
        if (e.conf != 0 && e.pos == pos) e.conf = 0;
      }
      res.pruned = true;
    } else if (row_full(d)) {
      res.dropped++;
    } else {
      for (Entry& e : d.entry) {
        if (e.conf == 0) {
          e.line = line;
          e.pos = pos;
          e.conf = 1;
          break;
        }
      }
    }
  }

  d.epoch = m.decay_en ? t.epoch : 0;
  d.rsvd = 0;
  res.row = d;
  // Reserved bits are ignored on read, so they take no part in the compare
  res.outcome = (d != stored) ? kChanged : kUnchanged;
  return res;
}

}  // namespace rowmodel

#endif
