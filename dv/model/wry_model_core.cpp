// =============================================================================
// wry_model_core.cpp : row, hash, training, vote and selection rules
// =============================================================================

#include "wry_model.h"

#include <algorithm>
#include <cstdio>
#include <map>

namespace wry {

namespace {

// =============================================================================
// Bit access on little-endian word arrays
// =============================================================================
uint64_t get_bits(const uint32_t* words, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; ++b) {
    unsigned bit = low + b;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << b;
  }
  return value;
}

void put_bits(uint32_t* words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; ++b) {
    unsigned bit = low + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

constexpr unsigned kEntryBits   = 44;
constexpr unsigned kKeyTagLow   = 484;
constexpr unsigned kEpochLow    = 504;
constexpr unsigned kRowWords    = 16;

}  // namespace

// =============================================================================
// Event and record decoding
// =============================================================================
Event Event::from_bits(uint64_t bits) {
  Event ev;
  ev.ns      = bits & 1u;
  ev.part    = (bits >> 1) & 3u;
  ev.pc_hash = (bits >> 3) & 0xFFFFu;
  ev.line    = (bits >> 19) & kLineMask;
  ev.late    = (bits >> 57) & 1u;
  ev.type    = (bits >> 58) & 3u;
  return ev;
}

MmuEvent MmuEvent::from_bits(uint64_t bits) {
  Event fields = Event::from_bits(bits);
  MmuEvent ev;
  ev.type = fields.type;
  ev.late = fields.late;
  ev.vpn  = fields.line;
  ev.ctx  = fields.pc_hash;
  ev.part = fields.part;
  ev.ns   = fields.ns;
  return ev;
}

Event MmuEvent::as_event() const {
  Event ev;
  ev.type    = type;
  ev.late    = late;
  ev.line    = vpn;
  ev.pc_hash = ctx;
  ev.part    = part;
  ev.ns      = ns;
  ev.xlat    = true;
  return ev;
}

XlatPf XlatPf::from_bits(uint64_t bits) {
  XlatPf pf;
  pf.ns   = bits & 1u;
  pf.part = (bits >> 1) & 3u;
  pf.ctx  = (bits >> 3) & 0xFFFFu;
  pf.vpn  = (bits >> 19) & kLineMask;
  return pf;
}

uint64_t XlatPf::bits() const {
  return (vpn & kLineMask) << 19 | uint64_t(ctx) << 3 | uint64_t(part & 3u) << 1 | uint64_t(ns);
}

MmuRecord MmuRecord::from_bits(uint64_t bits) {
  MmuRecord record;
  record.seq      = bits & 0xFFFFu;
  record.entered  = (bits >> 16) & 1u;
  record.dropped  = (bits >> 17) & 1u;
  record.filtered = (bits >> 18) & 1u;
  return record;
}

ReqView ReqView::from_bits(uint64_t bits) {
  ReqView view;
  view.count         = (bits >> 3) & 0xFu;
  view.xlat_inflight = (bits >> 13) & 7u;
  view.skid_count    = (bits >> 16) & 0x1Fu;
  return view;
}

MergeRecord MergeRecord::from_bits(uint64_t bits) {
  MergeRecord record;
  record.outcome = bits & 3u;
  record.hit     = (bits >> 2) & 1u;
  record.age     = (bits >> 3) & 0xFFu;
  record.seq     = (bits >> 11) & 0xFFFFu;
  record.idx     = (bits >> 27) & 0x3Fu;
  record.xlat    = (bits >> 33) & 1u;
  return record;
}

BatchRecord BatchRecord::from_words(const uint32_t* words) {
  BatchRecord record;
  record.count       = get_bits(words, 608, 5);
  record.after_merge = get_bits(words, 613, 1);
  record.ns          = get_bits(words, 614, 1);
  record.part        = get_bits(words, 615, 2);
  record.seq         = get_bits(words, 617, 16);
  record.acc         = get_bits(words, 633, 8);
  record.idx         = get_bits(words, 641, 6);
  record.xlat        = get_bits(words, 647, 1);
  // A count above kMaxPick is kept for on_batch to refuse, and only the
  // lines the record holds are read
  unsigned count = std::min(record.count, kMaxPick);
  // line[0], in the low bits, is taken as the first line of the batch
  for (unsigned j = 0; j < count; ++j) record.lines.push_back(get_bits(words, 38 * j, 38));
  return record;
}

PfRecord PfRecord::from_bits(uint64_t bits) {
  PfRecord record;
  record.outcome = bits & 7u;
  record.seq     = (bits >> 3) & 0xFFFFu;
  record.ns      = (bits >> 19) & 1u;
  record.part    = (bits >> 20) & 3u;
  record.line    = (bits >> 22) & kLineMask;
  return record;
}

AccRecord AccRecord::from_bits(uint64_t bits) {
  AccRecord record;
  record.shed_train   = bits & 1u;
  record.shed_predict = (bits >> 1) & 1u;
  record.shed_batch   = (bits >> 2) & 1u;
  record.sampled      = (bits >> 3) & 1u;
  record.filter_clear = (bits >> 4) & 1u;
  record.seq          = (bits >> 5) & 0xFFFFu;
  record.idx          = (bits >> 21) & 0x3Fu;
  record.xlat         = (bits >> 27) & 1u;
  return record;
}

UpdRecord UpdRecord::from_bits(uint64_t bits) {
  UpdRecord record;
  record.outcome = bits & 7u;
  record.part    = (bits >> 3) & 3u;
  record.seq     = (bits >> 5) & 0xFFFFu;
  record.xlat    = (bits >> 21) & 1u;
  return record;
}

// =============================================================================
// Row
// =============================================================================
bool Row::operator==(const Row& other) const {
  return entry == other.entry && key_tag == other.key_tag && epoch == other.epoch;
}

bool Row::has_entries() const {
  for (const RowEntry& e : entry) {
    if (e.conf != 0) return true;
  }
  return false;
}

Row Row::from_words(const uint32_t* words) {
  Row row;
  for (unsigned j = 0; j < kRowEntries; ++j) {
    unsigned base = kEntryBits * j;
    row.entry[j].line = get_bits(words, base, 38);
    row.entry[j].pos  = get_bits(words, base + 38, 3);
    row.entry[j].conf = get_bits(words, base + 41, 3);
  }
  row.key_tag = get_bits(words, kKeyTagLow, 20);
  row.epoch   = get_bits(words, kEpochLow, 4);
  return row;
}

void Row::to_words(uint32_t* words) const {
  for (unsigned w = 0; w < kRowWords; ++w) words[w] = 0;
  for (unsigned j = 0; j < kRowEntries; ++j) {
    unsigned base = kEntryBits * j;
    put_bits(words, base, 38, entry[j].line);
    put_bits(words, base + 38, 3, entry[j].pos);
    put_bits(words, base + 41, 3, entry[j].conf);
  }
  put_bits(words, kKeyTagLow, 20, key_tag);
  put_bits(words, kEpochLow, 4, epoch);
}

Row Row::from_bytes(const uint8_t* bytes) {
  uint32_t words[kRowWords];
  for (unsigned w = 0; w < kRowWords; ++w) {
    words[w] = uint32_t(bytes[4 * w]) | uint32_t(bytes[4 * w + 1]) << 8 |
               uint32_t(bytes[4 * w + 2]) << 16 | uint32_t(bytes[4 * w + 3]) << 24;
  }
  return from_words(words);
}

void Row::to_bytes(uint8_t* bytes) const {
  uint32_t words[kRowWords];
  to_words(words);
  for (unsigned w = 0; w < kRowWords; ++w) {
    for (unsigned b = 0; b < 4; ++b) bytes[4 * w + b] = (words[w] >> (8 * b)) & 0xFFu;
  }
}

std::string Row::str() const {
  char buffer[96];
  std::snprintf(buffer, sizeof buffer, "tag 0x%05x epoch %u [", key_tag, epoch);
  std::string text = buffer;
  bool first = true;
  for (unsigned j = 0; j < kRowEntries; ++j) {
    const RowEntry& e = entry[j];
    if (e.conf == 0 && e.line == 0 && e.pos == 0) continue;
    std::snprintf(buffer, sizeof buffer, "%s%u:0x%llx@%u/c%u", first ? "" : " ", j,
                  static_cast<unsigned long long>(e.line), e.pos + 1u, e.conf);
    text += buffer;
    first = false;
  }
  return text + "]";
}

// =============================================================================
// Hashes
// =============================================================================
uint32_t row_hash(uint64_t line, bool ns, bool xlat) {
  uint64_t low    = line & 0x3FFFFu;
  uint64_t folded = ((line >> 18) & 0x1FFu) << 9 | ((line >> 27) & 0x1FFu);
  uint64_t top    = uint64_t(xlat) << 3 | uint64_t(ns) << 2 | ((line >> 36) & 3u);
  return static_cast<uint32_t>(low ^ folded ^ top);
}

uint32_t row_index(uint64_t line, bool ns, unsigned size, bool xlat) {
  if (size >= 18) return row_hash(line, ns, xlat);
  return row_hash(line, ns, xlat) & ((1u << size) - 1u);
}

uint32_t key_tag(uint64_t line, bool ns, bool xlat) {
  uint64_t high  = (line >> 18) & 0xFFFFFu;
  uint64_t mixed = (line & 0xFFu) << 12 | ((line >> 8) & 0x3FFu) << 2 | uint64_t(ns) << 1 | uint64_t(!xlat);
  return static_cast<uint32_t>(high ^ mixed);
}

FilterHash filter_hash(uint64_t line, uint8_t part, bool ns, bool xlat) {
  uint64_t x = uint64_t(xlat) << 41 | uint64_t(part & 3u) << 39 | uint64_t(ns) << 38 | (line & kLineMask);
  auto field = [x](unsigned low, unsigned width) {
    return static_cast<uint32_t>((x >> low) & ((uint64_t(1) << width) - 1));
  };
  FilterHash hash;
  hash.word      = field(0, 9) ^ field(9, 9) ^ field(18, 9) ^ field(27, 9) ^ field(36, 6);
  hash.bitpos[0] = field(0, 6) ^ field(18, 6) ^ field(35, 6);
  hash.bitpos[1] = field(6, 6) ^ field(24, 6) ^ (field(30, 5) << 1 | field(17, 1));
  hash.bitpos[2] = field(12, 6) ^ field(30, 6) ^ field(5, 6);
  return hash;
}

uint32_t sample_class(uint64_t line) {
  uint32_t value = 0;
  for (unsigned low = 0; low <= 30; low += 6) value ^= (line >> low) & 7u;
  return value;
}

bool in_sample_class(uint64_t line) { return sample_class(line) == 0; }

uint32_t pc_set(uint16_t pc_hash) { return pc_hash & 0xFu; }

uint32_t pc_tag(uint16_t pc_hash, uint8_t part, bool ns, bool xlat) {
  return uint32_t(xlat) << 15 | uint32_t(pc_hash >> 4) << 3 | uint32_t(part & 3u) << 1 | uint32_t(ns);
}

Row decay_row(const Row& row, uint8_t stamp, bool decay_enabled) {
  if (!decay_enabled) return row;
  unsigned elapsed = (stamp - row.epoch) & 0xFu;
  unsigned shift   = std::min(elapsed, 3u);
  Row decayed = row;
  for (RowEntry& e : decayed.entry) e.conf = static_cast<uint8_t>(e.conf >> shift);
  return decayed;
}

// =============================================================================
// Build features
// =============================================================================
Build Build::from_name(const std::string& name) {
  Build build;
  if (name == "no_mdpf")  build.mdpf  = false;
  if (name == "no_thin")  build.thin  = false;
  if (name == "no_decay") build.decay = false;
  if (name == "no_probe") build.probe = false;
  if (name == "no_vote")  build.vote  = false;
  return build;
}

uint32_t Build::reg() const {
  return uint32_t(mdpf) | uint32_t(thin) << 1 | uint32_t(decay) << 2 | uint32_t(probe) << 3 |
         uint32_t(vote) << 4;
}

// =============================================================================
// Training rule
// =============================================================================
namespace {

// Emptying an entry clears its confidence only. Its line and position bits
// stay as they were, the same as for an entry that decayed to zero. The
// specification does not say which bits an emptied entry holds.
void empty_entry(RowEntry& e) { e.conf = 0; }

unsigned entries_at(const Row& row, unsigned pos) {
  unsigned count = 0;
  for (const RowEntry& e : row.entry) {
    if (e.conf != 0 && e.pos == pos) ++count;
  }
  return count;
}

unsigned entries_in_use(const Row& row) {
  unsigned count = 0;
  for (const RowEntry& e : row.entry) {
    if (e.conf != 0) ++count;
  }
  return count;
}

}  // namespace

TrainResult train_row(const Row& stored, const TrainInput& in, unsigned prune_limit,
                      unsigned thin_frac, const Build& build) {
  TrainResult result;
  result.row = stored;

  // Decay and tag check
  Row row = decay_row(stored, in.epoch, build.decay);
  if (stored.key_tag != in.key_tag) {
    if (!in.new_key) {
      result.outcome = kUpdDiscarded;
      return result;
    }
    // A new key takes the row over as an all-zero row with its own tag
    row = Row();
    row.key_tag = in.key_tag;
  } else if (!in.new_key && !stored.has_entries()) {
    result.outcome = kUpdDiscarded;
    return result;
  }

  // Insert or increment, position by position
  bool match = true;
  for (unsigned q = 1; q <= in.succ.size(); ++q) {
    uint64_t line = in.succ[q - 1] & kLineMask;
    unsigned pos  = q - 1;

    bool found = false;
    for (RowEntry& e : row.entry) {
      if (e.conf != 0 && e.line == line && e.pos == pos) {
        e.conf = static_cast<uint8_t>(std::min<unsigned>(e.conf + 1u, kConfMax));
        found = true;
        break;
      }
    }
    if (found) continue;
    match = false;

    // Thin
    bool over = entries_at(row, pos) >= prune_limit;
    bool full = entries_in_use(row) == kRowEntries;
    if ((over || full) && build.thin) {
      unsigned peak = 0;
      for (const RowEntry& e : row.entry) peak = std::max<unsigned>(peak, e.conf);
      for (RowEntry& e : row.entry) {
        if (e.conf != 0 && 8u * e.conf < thin_frac * peak) empty_entry(e);
      }
      // Counted as thinned when the step runs, even if nothing is emptied
      result.thinned = true;
    }

    // Prune, drop or place
    if (entries_at(row, pos) >= prune_limit) {
      for (RowEntry& e : row.entry) {
        if (e.conf != 0 && e.pos == pos) empty_entry(e);
      }
      result.pruned = true;
      continue;
    }
    if (entries_in_use(row) == kRowEntries) {
      result.ins_dropped = true;
      continue;
    }
    for (RowEntry& e : row.entry) {
      if (e.conf == 0) {
        e.line = line;
        e.pos  = static_cast<uint8_t>(pos);
        e.conf = 1;
        break;
      }
    }
  }

  row.epoch = build.decay ? (in.epoch & 0xFu) : 0;
  result.match = match;
  if (row != stored) {
    result.row     = row;
    result.outcome = kUpdWritten;
  } else {
    result.outcome = kUpdUnchanged;
  }
  return result;
}

// =============================================================================
// Vote and selection
// =============================================================================
namespace {

// True when a ranks ahead of b in the active ordering, slots breaking ties
bool ranks_ahead(unsigned conf_a, unsigned ctx_a, int64_t pos_a, size_t slot_a, unsigned conf_b,
                 unsigned ctx_b, int64_t pos_b, size_t slot_b, bool order_ctx) {
  unsigned first_a  = order_ctx ? ctx_a : conf_a;
  unsigned first_b  = order_ctx ? ctx_b : conf_b;
  unsigned second_a = order_ctx ? conf_a : ctx_a;
  unsigned second_b = order_ctx ? conf_b : ctx_b;
  if (first_a != first_b) return first_a > first_b;
  if (second_a != second_b) return second_a > second_b;
  if (pos_a != pos_b) return pos_a < pos_b;
  return slot_a < slot_b;
}

void drop_expired(std::vector<Candidate>& stream, int64_t count) {
  stream.erase(std::remove_if(stream.begin(), stream.end(),
                              [count](const Candidate& c) { return c.due - count < 1; }),
               stream.end());
}

}  // namespace

void merge_row(std::vector<Candidate>& stream, const Row& row, int64_t count, int64_t age,
               unsigned hist, bool vote) {
  if (!vote) stream.clear();
  drop_expired(stream, count);

  for (const RowEntry& e : row.entry) {
    if (e.conf == 0) continue;
    int64_t p = int64_t(e.pos) + 1;
    if (p > int64_t(hist)) continue;
    int64_t q = p - age;
    if (q < 1) continue;

    bool found = false;
    for (Candidate& c : stream) {
      if (c.line == e.line && c.due - count == q) {
        c.conf = std::min(c.conf + e.conf, kSumConfMax);
        c.ctx  = std::min(c.ctx + 1u, kContextMax);
        found = true;
        break;
      }
    }
    if (!found) stream.push_back(Candidate{e.line, count + q, e.conf, 1});
  }
}

void cut_stream(std::vector<Candidate>& stream, int64_t count, bool order_ctx) {
  drop_expired(stream, count);

  // Sort every merge output, not only an overlong one, because the stored
  // slot order is the active ordering
  std::vector<size_t> order(stream.size());
  for (size_t j = 0; j < order.size(); ++j) order[j] = j;
  std::sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    const Candidate& x = stream[a];
    const Candidate& y = stream[b];
    return ranks_ahead(x.conf, x.ctx, x.due - count, a, y.conf, y.ctx, y.due - count, b,
                       order_ctx);
  });
  std::vector<Candidate> sorted;
  for (size_t j = 0; j < order.size() && j < kStreamCands; ++j) sorted.push_back(stream[order[j]]);
  stream.swap(sorted);
}

std::vector<uint64_t> select_batch(const std::vector<Candidate>& stream, int64_t count,
                                   unsigned batch, unsigned degree, bool order_ctx) {
  struct Pooled {
    uint64_t line;
    int64_t  pos;
    unsigned conf;
    unsigned ctx;
    size_t   slot;
  };

  // Pool and combine duplicates, keeping the slot of the nearest copy
  std::vector<Pooled> pool;
  for (size_t slot = 0; slot < stream.size(); ++slot) {
    const Candidate& c = stream[slot];
    int64_t pos = c.due - count;
    if (pos < 1 || pos > int64_t(batch)) continue;
    auto same = std::find_if(pool.begin(), pool.end(),
                             [&](const Pooled& p) { return p.line == c.line; });
    if (same == pool.end()) {
      pool.push_back(Pooled{c.line, pos, c.conf, c.ctx, slot});
    } else {
      same->conf = std::min(same->conf + c.conf, kSumConfMax);
      same->ctx  = std::max(same->ctx, c.ctx);
      if (pos < same->pos) {
        same->pos  = pos;
        same->slot = slot;
      }
    }
  }

  // Order and keep k x l
  std::sort(pool.begin(), pool.end(), [&](const Pooled& a, const Pooled& b) {
    return ranks_ahead(a.conf, a.ctx, a.pos, a.slot, b.conf, b.ctx, b.pos, b.slot, order_ctx);
  });
  std::vector<uint64_t> lines;
  for (const Pooled& p : pool) {
    if (lines.size() == size_t(batch) * degree) break;
    lines.push_back(p.line);
  }
  return lines;
}

// =============================================================================
// PC set pseudo-LRU
// =============================================================================
unsigned PcPlru::victim() const { return b0 ? 2u + unsigned(b2) : unsigned(b1); }

void PcPlru::touch(unsigned way) {
  if (way < 2) {
    b0 = true;
    b1 = !(way & 1u);
  } else {
    b0 = false;
    b2 = !(way & 1u);
  }
}

// =============================================================================
// Key filter
// =============================================================================
KeyFilter::KeyFilter() { clear(); }

bool KeyFilter::query(uint64_t line, uint8_t part, bool ns, bool xlat) const {
  FilterHash hash = filter_hash(line, part, ns, xlat);
  uint64_t need = 0;
  for (uint8_t b : hash.bitpos) need |= uint64_t(1) << b;
  for (unsigned bank = 0; bank < 2; ++bank) {
    uint64_t word = valid_[bank][hash.word] ? word_[bank][hash.word] : 0;
    if ((word & need) == need) return true;
  }
  return false;
}

void KeyFilter::insert(uint64_t line, uint8_t part, bool ns, unsigned rotate, bool xlat) {
  FilterHash hash = filter_hash(line, part, ns, xlat);
  uint64_t bits = 0;
  for (uint8_t b : hash.bitpos) bits |= uint64_t(1) << b;

  // An invalid word is written whole, so bits from before a clear never return
  if (valid_[active_][hash.word]) {
    word_[active_][hash.word] |= bits;
  } else {
    word_[active_][hash.word]  = bits;
    valid_[active_][hash.word] = true;
  }

  // Rotation on reaching the count. A count already past a lowered ROTATE
  // also rotates, which the specification leaves open.
  ++count_;
  if (count_ >= rotate) {
    unsigned other = 1u - active_;
    valid_[other].fill(false);
    active_ = other;
    count_  = 0;
  }
}

void KeyFilter::clear() {
  for (unsigned bank = 0; bank < 2; ++bank) {
    valid_[bank].fill(false);
    word_[bank].fill(0);
  }
  active_ = 0;
  count_  = 0;
}

}  // namespace wry
