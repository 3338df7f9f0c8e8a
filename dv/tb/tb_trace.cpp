// =============================================================================
// tb_trace.cpp : demand access trace generators
// =============================================================================
#include "tb_trace.h"

#include <algorithm>
#include <cstdlib>
#include <sstream>
#include <unordered_set>
#include <vector>

namespace {

constexpr uint64_t kLineMask = (1ull << 38) - 1;

// =============================================================================
// Common pieces
// =============================================================================

// Unique scattered lines
class LinePool {
public:
  explicit LinePool(uint64_t seed) : rng_(seed ^ 0x5ca77e7ed11e5ull) {}

  uint64_t take() {
    for (;;) {
      uint64_t line = rng_.next() & kLineMask;
      if (used_.insert(line).second) return line;
    }
  }

  std::vector<uint64_t> take(size_t count) {
    std::vector<uint64_t> lines(count);
    for (auto& line : lines) line = take();
    return lines;
  }

private:
  Rng                          rng_;
  std::unordered_set<uint64_t> used_;
};

struct StreamId {
  uint16_t pc;
  uint8_t  part;
  uint8_t  ns;
};

std::vector<StreamId> make_streams(const TraceSpec& spec, unsigned count, uint64_t seed) {
  bool     same_set = spec.get("sameset", 0) != 0;
  unsigned parts    = unsigned(std::max<uint64_t>(1, spec.get("parts", 1)));
  unsigned part     = unsigned(spec.get("part", 0)) & 3;
  uint8_t  ns       = uint8_t(spec.get("ns", 1) & 1);
  std::vector<StreamId> streams(count);
  for (unsigned i = 0; i < count; i++) {
    streams[i].pc   = trace_pc(i, seed, same_set);
    streams[i].part = uint8_t((part + i % parts) & 3);
    streams[i].ns   = ns;
  }
  return streams;
}

// =============================================================================
// List walk: one scattered list per PC, walked in random runs
// =============================================================================

class ListWalk : public TraceGen {
public:
  ListWalk(const TraceSpec& spec, uint64_t seed, bool round_robin)
      : rng_(seed), round_robin_(round_robin) {
    unsigned nodes = unsigned(spec.get("nodes", 4096));
    unsigned pcs   = unsigned(std::max<uint64_t>(1, spec.get("pcs", 1)));
    passes_  = unsigned(std::max<uint64_t>(1, spec.get("passes", 16)));
    chunk_   = unsigned(std::max<uint64_t>(1, spec.get("chunk", round_robin ? 1 : 8)));
    streams_ = make_streams(spec, pcs, seed);
    LinePool pool(seed);
    lists_.resize(pcs);
    for (unsigned i = 0; i < pcs; i++) {
      unsigned count = nodes / pcs + (i < nodes % pcs ? 1 : 0);
      lists_[i] = pool.take(std::max(1u, count));
      length_ += lists_[i].size();
    }
    length_ *= passes_;
    start_pass();
  }

  bool next(Access& access) override {
    while (remaining_ == 0) {
      if (pass_ + 1 >= passes_) return false;
      pass_++;
      start_pass();
    }
    if (run_ == 0 || cursor_[current_] == lists_[current_].size()) pick_stream();
    unsigned index = current_;
    access.line = lists_[index][cursor_[index]++];
    access.pc   = streams_[index].pc;
    access.part = streams_[index].part;
    access.ns   = streams_[index].ns;
    remaining_--;
    run_--;
    return true;
  }

  unsigned pass() const override { return pass_; }
  unsigned passes() const override { return passes_; }
  uint64_t length() const override { return length_; }

private:
  void start_pass() {
    cursor_.assign(lists_.size(), 0);
    remaining_ = 0;
    for (auto& list : lists_) remaining_ += list.size();
    run_     = 0;
    current_ = unsigned(lists_.size()) - 1;
  }

  void pick_stream() {
    unsigned count = unsigned(lists_.size());
    if (round_robin_) {
      do current_ = (current_ + 1) % count;
      while (cursor_[current_] == lists_[current_].size());
      run_ = chunk_;
      return;
    }
    do current_ = unsigned(rng_.range(0, count - 1));
    while (cursor_[current_] == lists_[current_].size());
    run_ = unsigned(rng_.range(1, chunk_));
  }

  Rng                                 rng_;
  bool                                round_robin_;
  std::vector<StreamId>               streams_;
  std::vector<std::vector<uint64_t>>  lists_;
  std::vector<size_t>                 cursor_;
  unsigned                            passes_ = 1;
  unsigned                            pass_   = 0;
  unsigned                            chunk_  = 1;
  unsigned                            current_ = 0;
  unsigned                            run_    = 0;
  uint64_t                            remaining_ = 0;
  uint64_t                            length_ = 0;
};

// =============================================================================
// Sequence replay: a fixed list of accesses per pass
// =============================================================================

class Replay : public TraceGen {
public:
  bool next(Access& access) override {
    while (cursor_ == sequence_.size()) {
      if (pass_ + 1 >= passes_) return false;
      pass_++;
      cursor_ = 0;
    }
    access = sequence_[cursor_++];
    return true;
  }

  unsigned pass() const override { return pass_; }
  unsigned passes() const override { return passes_; }
  uint64_t length() const override { return length_ ? length_ : sequence_.size() * passes_; }

protected:
  std::vector<Access> sequence_;
  unsigned              passes_ = 1;
  unsigned              pass_   = 0;
  size_t                cursor_ = 0;
  uint64_t              length_ = 0;
};

// Binary search over a tree of scattered nodes, random keys per lookup
class TreeSearch : public Replay {
public:
  TreeSearch(const TraceSpec& spec, uint64_t seed) : rng_(seed) {
    unsigned depth   = unsigned(std::clamp<uint64_t>(spec.get("depth", 12), 1, 24));
    unsigned lookups = unsigned(spec.get("lookups", 2048));
    unsigned keys    = unsigned(std::max<uint64_t>(1, spec.get("keys", 256)));
    passes_  = unsigned(std::max<uint64_t>(1, spec.get("passes", 8)));
    unsigned pcs = unsigned(std::max<uint64_t>(1, spec.get("pcs", 1)));
    auto streams = make_streams(spec, pcs, seed);
    LinePool pool(seed);
    std::vector<uint64_t> nodes = pool.take((size_t(1) << depth) - 1);
    std::vector<uint64_t> targets(keys);
    for (auto& key : targets) key = rng_.range(0, (1ull << depth) - 2);
    for (unsigned n = 0; n < lookups; n++) {
      const StreamId& stream = streams[n % pcs];
      uint64_t key  = targets[rng_.range(0, keys - 1)];
      uint64_t low  = 0;
      uint64_t high = (1ull << depth) - 2;
      while (low <= high) {
        uint64_t mid = (low + high) / 2;
        sequence_.push_back({nodes[mid], stream.pc, stream.part, stream.ns});
        if (mid == key) break;
        if (key < mid) high = mid - 1;
        else low = mid + 1;
      }
    }
  }

private:
  Rng rng_;
};

// Hash table lookups walking bucket chains
class HashChain : public Replay {
public:
  HashChain(const TraceSpec& spec, uint64_t seed) : rng_(seed) {
    unsigned buckets = unsigned(std::max<uint64_t>(1, spec.get("buckets", 1024)));
    unsigned chain   = unsigned(std::max<uint64_t>(1, spec.get("chain", 6)));
    unsigned lookups = unsigned(spec.get("lookups", 4096));
    passes_  = unsigned(std::max<uint64_t>(1, spec.get("passes", 8)));
    unsigned threads = unsigned(std::max<uint64_t>(1, spec.get("threads", 1)));
    auto streams = make_streams(spec, 2 * threads, seed);
    LinePool pool(seed);
    std::vector<uint64_t>              heads = pool.take(buckets);
    std::vector<std::vector<uint64_t>> chains(buckets);
    for (auto& list : chains) list = pool.take(rng_.range(1, chain));
    for (unsigned n = 0; n < lookups; n++) {
      const StreamId& head  = streams[2 * (n % threads)];
      const StreamId& chain = streams[2 * (n % threads) + 1];
      unsigned bucket = unsigned(rng_.range(0, buckets - 1));
      unsigned depth  = unsigned(rng_.range(1, chains[bucket].size()));
      sequence_.push_back({heads[bucket], head.pc, head.part, head.ns});
      for (unsigned d = 0; d < depth; d++) {
        sequence_.push_back({chains[bucket][d], chain.pc, chain.part, chain.ns});
      }
    }
  }

private:
  Rng rng_;
};

// One hub line followed by different lines under different predecessors
class Aliased : public Replay {
public:
  Aliased(const TraceSpec& spec, uint64_t seed) : rng_(seed) {
    unsigned hubs     = unsigned(std::max<uint64_t>(1, spec.get("hubs", 64)));
    unsigned variants = unsigned(std::max<uint64_t>(2, spec.get("variants", 4)));
    unsigned span     = unsigned(std::max<uint64_t>(1, spec.get("len", 6)));
    passes_  = unsigned(std::max<uint64_t>(1, spec.get("passes", 16)));
    unsigned pcs = unsigned(std::max<uint64_t>(1, spec.get("pcs", 1)));
    auto streams = make_streams(spec, pcs, seed);
    LinePool pool(seed);
    std::vector<std::vector<uint64_t>> chains;
    for (unsigned h = 0; h < hubs; h++) {
      uint64_t hub = pool.take();
      for (unsigned v = 0; v < variants; v++) {
        std::vector<uint64_t> chain = pool.take(span);
        chain.push_back(hub);
        std::vector<uint64_t> tail = pool.take(span);
        chain.insert(chain.end(), tail.begin(), tail.end());
        chains.push_back(chain);
      }
    }
    std::vector<size_t> order(chains.size());
    for (size_t i = 0; i < order.size(); i++) order[i] = i;
    for (size_t i = order.size(); i > 1; i--) std::swap(order[i - 1], order[rng_.range(0, i - 1)]);
    // Every variant of a hub stays on the hub's PC, so the PC sees the aliasing
    for (size_t index : order) {
      const StreamId& stream = streams[(index / variants) % pcs];
      for (uint64_t line : chains[index]) sequence_.push_back({line, stream.pc, stream.part, stream.ns});
    }
  }

private:
  Rng rng_;
};

// Each line repeated back to back, so a key is its own successor
class SelfLoop : public Replay {
public:
  SelfLoop(const TraceSpec& spec, uint64_t seed) {
    unsigned lines  = unsigned(std::max<uint64_t>(1, spec.get("lines", 256)));
    unsigned repeat = unsigned(std::max<uint64_t>(1, spec.get("repeat", 3)));
    passes_ = unsigned(std::max<uint64_t>(1, spec.get("passes", 8)));
    auto streams = make_streams(spec, 1, seed);
    LinePool pool(seed);
    for (uint64_t line : pool.take(lines)) {
      for (unsigned r = 0; r < repeat; r++) {
        sequence_.push_back({line, streams[0].pc, streams[0].part, streams[0].ns});
      }
    }
  }
};

// Two PCs walking one list, the second lagging, one access each in turn
class SharedKey : public Replay {
public:
  SharedKey(const TraceSpec& spec, uint64_t seed) {
    unsigned nodes  = unsigned(std::max<uint64_t>(2, spec.get("nodes", 1024)));
    unsigned offset = unsigned(spec.get("offset", 4));
    passes_ = unsigned(std::max<uint64_t>(1, spec.get("passes", 8)));
    auto streams = make_streams(spec, 2, seed);
    LinePool pool(seed);
    std::vector<uint64_t> list = pool.take(nodes);
    for (unsigned i = 0; i < nodes + offset; i++) {
      if (i < nodes) {
        sequence_.push_back({list[i], streams[0].pc, streams[0].part, streams[0].ns});
      }
      if (i >= offset) {
        sequence_.push_back({list[i - offset], streams[1].pc, streams[1].part, streams[1].ns});
      }
    }
  }
};

// =============================================================================
// Random lines, and a few hot lines
// =============================================================================

class RandomLines : public TraceGen {
public:
  RandomLines(const TraceSpec& spec, uint64_t seed, uint64_t count_fallback)
      : rng_(seed ^ 0x7a11dull) {
    count_   = spec.get("count", count_fallback);
    hot_     = spec.get("lines", 0);
    streams_ = make_streams(spec, unsigned(std::max<uint64_t>(1, spec.get("pcs", 1))), seed);
    if (hot_) {
      LinePool pool(seed);
      hot_lines_ = pool.take(hot_);
    }
  }

  bool next(Access& access) override {
    if (issued_ == count_) return false;
    issued_++;
    const StreamId& stream = streams_[rng_.range(0, streams_.size() - 1)];
    access.line = hot_ ? hot_lines_[rng_.range(0, hot_ - 1)] : (rng_.next() & kLineMask);
    access.pc   = stream.pc;
    access.part = stream.part;
    access.ns   = stream.ns;
    return true;
  }

  uint64_t length() const override { return count_; }

private:
  Rng                   rng_;
  uint64_t              count_  = 0;
  uint64_t              issued_ = 0;
  uint64_t              hot_    = 0;
  std::vector<uint64_t> hot_lines_;
  std::vector<StreamId> streams_;
};

// A list walk learned for some passes (phase 0), uncorrelated lines
// (phase 1), then the same walk again (phase 2)
class Phased : public TraceGen {
public:
  Phased(const TraceSpec& spec, uint64_t seed)
      : warm_(with_passes(spec, spec.get("warm", 0)), seed + 1, false),
        random_(spec, seed, 98304),
        walk_(spec, seed + 1, false),
        warm_passes_(unsigned(spec.get("warm", 0))) {
    if (!warm_passes_) phase_ = 1;
  }

  bool next(Access& access) override {
    if (phase_ == 0) {
      if (warm_.next(access)) return true;
      phase_ = 1;
    }
    if (phase_ == 1) {
      if (random_.next(access)) return true;
      phase_ = 2;
    }
    return walk_.next(access);
  }

  unsigned phase() const override { return phase_; }
  unsigned pass() const override {
    return phase_ == 0 ? warm_.pass() : phase_ == 1 ? warm_passes_ : warm_passes_ + 1 + walk_.pass();
  }
  unsigned passes() const override { return warm_passes_ + 1 + walk_.passes(); }
  uint64_t length() const override {
    return (warm_passes_ ? warm_.length() : 0) + random_.length() + walk_.length();
  }

private:
  static TraceSpec with_passes(TraceSpec spec, uint64_t passes) {
    spec.options["passes"] = std::to_string(std::max<uint64_t>(1, passes));
    return spec;
  }

  ListWalk    warm_;
  RandomLines random_;
  ListWalk    walk_;
  unsigned    warm_passes_;
  unsigned    phase_ = 0;
};

// Lines whose rows share one metadata cache set, or a few consecutive ones,
// walked in a loop, so that rows are evicted and read again while their
// writes may be in flight
class SetConflict : public Replay {
public:
  SetConflict(const TraceSpec& spec, uint64_t seed) : rng_(seed ^ 0xc0f1c7ull) {
    unsigned count = unsigned(std::clamp<uint64_t>(spec.get("lines", 12), 2, 1024));
    unsigned sets  = unsigned(std::clamp<uint64_t>(spec.get("sets", 1), 1, 128));
    passes_ = unsigned(std::max<uint64_t>(1, spec.get("passes", 64)));
    auto streams = make_streams(spec, 1, seed);
    uint32_t set = uint32_t(rng_.range(0, 127));
    std::unordered_set<uint32_t> rows;
    while (sequence_.size() < count) {
      uint64_t line  = rng_.next() & kLineMask;
      uint32_t index = spec_row_index(line, streams[0].ns, 18);
      if (((index - set) & 127) >= sets || !rows.insert(index).second) continue;
      sequence_.push_back({line, streams[0].pc, streams[0].part, streams[0].ns});
    }
  }

private:
  Rng rng_;
};

// A list walk on one PC, each of its accesses followed by an uncorrelated
// line on a second PC, so trainings that match and trainings that do not
// arrive together
class Blend : public TraceGen {
public:
  Blend(const TraceSpec& spec, uint64_t seed) : walk_(with_one_pc(spec), seed, false), rng_(seed ^ 0xb1e4dull) {
    auto streams = make_streams(spec, 2, seed);
    other_ = streams[1];
    fresh_ = std::max<uint64_t>(1, spec.get("fresh", 1));
    LinePool pool(seed ^ 0x40711ull);
    hot_lines_ = pool.take(spec.get("hot", 0));
  }

  // The second PC takes one of the hot lines, whose rows stay on chip, and
  // a fresh line every fresh-th turn
  bool next(Access& access) override {
    if (random_turn_) {
      random_turn_ = false;
      bool fresh   = hot_lines_.empty() || ++turns_ % fresh_ == 0;
      access.line  = fresh ? rng_.next() & kLineMask : hot_lines_[rng_.range(0, hot_lines_.size() - 1)];
      access.pc    = other_.pc;
      access.part  = other_.part;
      access.ns    = other_.ns;
      return true;
    }
    if (!walk_.next(access)) return false;
    random_turn_ = true;
    return true;
  }

  unsigned pass() const override { return walk_.pass(); }
  unsigned passes() const override { return walk_.passes(); }
  uint64_t length() const override { return 2 * walk_.length(); }

private:
  static TraceSpec with_one_pc(TraceSpec spec) {
    spec.options["pcs"] = "1";
    return spec;
  }

  ListWalk              walk_;
  Rng                   rng_;
  StreamId              other_{};
  std::vector<uint64_t> hot_lines_;
  uint64_t              fresh_       = 1;
  uint64_t              turns_       = 0;
  bool                  random_turn_ = false;
};

// One scattered loop per PC, one access of each PC in turn. The last lead
// PCs give their first shift turns to a spare PC, so their accesses and keys
// run shift turns behind the others for the whole trace.
class Staggered : public TraceGen {
public:
  Staggered(const TraceSpec& spec, uint64_t seed) {
    unsigned pcs = unsigned(std::max<uint64_t>(1, spec.get("pcs", 32)));
    nodes_   = unsigned(std::max<uint64_t>(1, spec.get("nodes", 32)));
    passes_  = unsigned(std::max<uint64_t>(1, spec.get("passes", 16)));
    lead_    = unsigned(std::min<uint64_t>(pcs, spec.get("lead", 0)));
    shift_   = unsigned(spec.get("shift", 0));
    streams_ = make_streams(spec, pcs + 1, seed);
    LinePool pool(seed);
    lists_.resize(pcs);
    for (auto& list : lists_) list = pool.take(nodes_);
    spare_ = pool.take(std::max(1u, lead_ * shift_));
  }

  bool next(Access& access) override {
    unsigned pcs   = unsigned(lists_.size());
    uint64_t turn  = position_ / pcs;
    unsigned slot  = unsigned(position_ % pcs);
    if (turn >= uint64_t(nodes_) * passes_) return false;
    position_++;
    const StreamId* stream = &streams_[slot];
    if (slot < pcs - lead_) {
      access.line = lists_[slot][turn % nodes_];
    } else if (turn < shift_) {
      stream      = &streams_[pcs];
      access.line = spare_[spare_used_++];
    } else {
      access.line = lists_[slot][(turn - shift_) % nodes_];
    }
    access.pc   = stream->pc;
    access.part = stream->part;
    access.ns   = stream->ns;
    pass_       = unsigned(turn / nodes_);
    return true;
  }

  unsigned pass() const override { return pass_; }
  unsigned passes() const override { return passes_; }
  uint64_t length() const override { return uint64_t(lists_.size()) * nodes_ * passes_; }

private:
  std::vector<StreamId>              streams_;
  std::vector<std::vector<uint64_t>> lists_;
  std::vector<uint64_t>              spare_;
  unsigned                           nodes_      = 32;
  unsigned                           passes_     = 16;
  unsigned                           lead_       = 0;
  unsigned                           shift_      = 0;
  unsigned                           pass_       = 0;
  size_t                             spare_used_ = 0;
  uint64_t                           position_   = 0;
};

}  // namespace

// =============================================================================
// Spec parsing and factory
// =============================================================================

bool TraceSpec::parse(const std::string& text, std::string& error) {
  std::stringstream stream(text);
  std::string       part;
  bool              first = true;
  while (std::getline(stream, part, ':')) {
    if (first) {
      name  = part;
      first = false;
      continue;
    }
    size_t equal = part.find('=');
    if (equal == std::string::npos || equal == 0) {
      error = "bad generator option '" + part + "'";
      return false;
    }
    std::string value = part.substr(equal + 1);
    char*       end   = nullptr;
    std::strtoull(value.c_str(), &end, 0);
    if (value.empty() || *end != '\0') {
      error = "generator option '" + part + "' is not a number";
      return false;
    }
    options[part.substr(0, equal)] = value;
  }
  if (name.empty()) {
    error = "empty generator name";
    return false;
  }
  return true;
}

uint64_t TraceSpec::get(const std::string& key, uint64_t fallback) const {
  auto found = options.find(key);
  return found == options.end() ? fallback : std::strtoull(found->second.c_str(), nullptr, 0);
}

uint16_t trace_pc(unsigned index, uint64_t seed, bool same_set) {
  uint64_t mixed = (index + 1) * 0x9e3779b97f4a7c15ull ^ (seed * 0xd6e8feb86659fd93ull);
  mixed ^= mixed >> 29;
  uint16_t upper = uint16_t(((mixed & 0xfff) + index) & 0xfff);
  return uint16_t((upper << 4) | (same_set ? 0 : (index & 15)));
}

std::unique_ptr<TraceGen> make_trace(const std::string& text, uint64_t seed, std::string& error) {
  TraceSpec spec;
  if (!spec.parse(text, error)) return nullptr;

  static const std::map<std::string, std::vector<std::string>> known = {
    {"listwalk",   {"nodes", "pcs", "passes", "chunk", "sameset", "part", "parts", "ns"}},
    {"interleave", {"nodes", "pcs", "passes", "chunk", "sameset", "part", "parts", "ns"}},
    {"tree",       {"depth", "lookups", "keys", "passes", "pcs", "part", "ns"}},
    {"hash",       {"buckets", "chain", "lookups", "passes", "threads", "part", "ns"}},
    {"alias",      {"hubs", "variants", "len", "passes", "pcs", "part", "ns"}},
    {"selfloop",   {"lines", "repeat", "passes", "part", "ns"}},
    {"shared",     {"nodes", "offset", "passes", "part", "ns"}},
    {"random",     {"count", "pcs", "lines", "sameset", "part", "parts", "ns"}},
    {"phase",      {"warm", "count", "nodes", "pcs", "passes", "chunk", "sameset", "part", "parts", "ns"}},
    {"conflict",   {"lines", "sets", "passes", "part", "ns"}},
    {"blend",      {"nodes", "passes", "chunk", "hot", "fresh", "part", "ns"}},
    {"stagger",    {"nodes", "pcs", "passes", "lead", "shift", "part", "ns"}},
  };
  auto entry = known.find(spec.name);
  if (entry == known.end()) {
    error = "unknown generator '" + spec.name + "'";
    return nullptr;
  }
  for (const auto& option : spec.options) {
    if (std::find(entry->second.begin(), entry->second.end(), option.first) == entry->second.end()) {
      error = "generator " + spec.name + " has no option '" + option.first + "'";
      return nullptr;
    }
  }

  if (spec.name == "listwalk") return std::make_unique<ListWalk>(spec, seed, false);
  if (spec.name == "interleave") return std::make_unique<ListWalk>(spec, seed, true);
  if (spec.name == "tree") return std::make_unique<TreeSearch>(spec, seed);
  if (spec.name == "hash") return std::make_unique<HashChain>(spec, seed);
  if (spec.name == "alias") return std::make_unique<Aliased>(spec, seed);
  if (spec.name == "selfloop") return std::make_unique<SelfLoop>(spec, seed);
  if (spec.name == "shared") return std::make_unique<SharedKey>(spec, seed);
  if (spec.name == "random") return std::make_unique<RandomLines>(spec, seed, 65536);
  if (spec.name == "conflict") return std::make_unique<SetConflict>(spec, seed);
  if (spec.name == "blend") return std::make_unique<Blend>(spec, seed);
  if (spec.name == "stagger") return std::make_unique<Staggered>(spec, seed);
  return std::make_unique<Phased>(spec, seed);
}
