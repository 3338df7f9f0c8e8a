// =============================================================================
// model_test.cpp : directed self-test of the reference model
// =============================================================================

#include "wry_model.h"

#include <cstdio>
#include <memory>
#include <string>
#include <vector>

using namespace wry;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

void check_ok(const Verdict& verdict, const std::string& name) {
  check(verdict.ok, name + (verdict.ok ? "" : " (" + verdict.what + ")"));
}

void check_fails(const Verdict& verdict, const std::string& name) {
  check(!verdict.ok, name + " should be reported as a divergence");
}

RowEntry entry(uint64_t line, unsigned position, unsigned conf) {
  return RowEntry{line, static_cast<uint8_t>(position - 1), static_cast<uint8_t>(conf)};
}

unsigned in_use(const Row& row) {
  unsigned count = 0;
  for (const RowEntry& e : row.entry) count += e.conf != 0;
  return count;
}

Candidate cand(uint64_t line, int64_t count, int64_t position, unsigned conf, unsigned ctx) {
  return Candidate{line, count + position, conf, ctx};
}

struct Shed {
  bool predict = false;
  bool train   = false;
  bool batch   = false;
};

// One event, and for an access its obs_acc record in the given way and mode
Verdict feed(Model& model, const Event& ev, unsigned way = 0, bool sampled = false,
             Shed shed = Shed()) {
  Verdict verdict = model.event(ev, false, false);
  if (model.last_class() != kClassAccess) return verdict;
  AccRecord record;
  record.idx = static_cast<uint8_t>(pc_set(ev.pc_hash) * kPcWays + way);
  record.seq = static_cast<uint16_t>((model.accepted() - 1) & 0xFFFFu);
  record.sampled = sampled;
  record.shed_predict = shed.predict;
  record.shed_train = shed.train;
  record.shed_batch = shed.batch;
  Verdict processed = model.on_acc(record);
  return verdict.ok ? processed : verdict;
}

// An access whose record carries the filter-clear flag
Verdict feed_clear(Model& model, const Event& ev, unsigned way = 0) {
  Verdict verdict = model.event(ev, false, false);
  AccRecord record;
  record.idx = static_cast<uint8_t>(pc_set(ev.pc_hash) * kPcWays + way);
  record.seq = static_cast<uint16_t>((model.accepted() - 1) & 0xFFFFu);
  record.filter_clear = true;
  Verdict processed = model.on_acc(record);
  return verdict.ok ? processed : verdict;
}

Event access_of(uint64_t line, uint16_t pc_hash = 0x0010) {
  Event ev;
  ev.line = line;
  ev.pc_hash = pc_hash;
  return ev;
}

Event unused_of(uint64_t line) {
  Event ev;
  ev.type = kUnused;
  ev.line = line;
  return ev;
}

// =============================================================================
// Hashes
// =============================================================================
void test_hashes() {
  // Line 1, NS 1, partition 0
  check(row_hash(0x1, true) == 0x5, "row hash of line 0x1");
  check(key_tag(0x1, true) == 0x1003, "key tag of line 0x1");
  FilterHash h = filter_hash(0x1, 0, true);
  check(h.word == 5 && h.bitpos[0] == 9 && h.bitpos[1] == 0 && h.bitpos[2] == 0,
        "filter hash of line 0x1");

  // All-ones line, NS 0, partition 3
  uint64_t ones = kLineMask;
  check(row_hash(ones, false) == 0x3, "row hash of the all-ones line");
  check(key_tag(ones, false) == 0x2, "key tag of the all-ones line");
  h = filter_hash(ones, 3, false);
  check(h.word == 27 && h.bitpos[0] == 55 && h.bitpos[1] == 63 && h.bitpos[2] == 63,
        "filter hash of the all-ones line");

  // Line 0x12_3456_789A, NS 1, partition 2
  check(row_hash(0x123456789AULL, true) == 0x52D9, "row hash of line 0x123456789a");
  check(row_index(0x123456789AULL, true, 10) == 0x2D9, "row index at size 10");
  check(row_index(0x123456789AULL, true, 18) == 0x52D9, "row index at size 18");
  check(key_tag(0x123456789AULL, true) == 0xD24F6, "key tag of line 0x123456789a");
  h = filter_hash(0x123456789AULL, 2, true);
  check(h.word == 224 && h.bitpos[0] == 37 && h.bitpos[1] == 7 && h.bitpos[2] == 43,
        "filter hash of line 0x123456789a");

  check(pc_set(0xABCD) == 0xD, "PC set");
  check(pc_tag(0xABCD, 2, true) == 0x55E5, "PC tag");
}

// =============================================================================
// Row layout
// =============================================================================
void test_row_layout() {
  Row row;
  row.entry[0] = entry(0x3FFFFFFFFFULL, 8, 7);
  row.entry[10] = entry(0x1, 1, 1);
  row.key_tag = 0xABCDE;
  row.epoch = 0x9;
  uint32_t words[16];
  row.to_words(words);

  // Entry 0 fills bits 0..43, entry 10 starts at bit 440, tag at 484, epoch at 504
  check(words[0] == 0xFFFFFFFFu && (words[1] & 0xFFFu) == 0xFFFu, "entry 0 bits 0..43");
  check(((words[13] >> 24) & 1u) == 1u, "entry 10 line bit 0 is row bit 440");
  check(((words[15] >> 1) & 7u) == 1u, "entry 10 conf at row bits 481..483");
  check(((words[15] >> 4) & 0xFFFFFu) == 0xABCDEu, "key tag at row bit 484");
  check(((words[15] >> 24) & 0xFu) == 0x9u, "epoch at row bit 504");

  uint8_t bytes[64];
  row.to_bytes(bytes);
  check(bytes[0] == 0xFF && bytes[63] == 0x09, "byte order of the row");
  check(Row::from_bytes(bytes) == row && Row::from_words(words) == row, "row round trip");
}

// =============================================================================
// Training rule
// =============================================================================
void test_training() {
  Build full;
  Build no_thin = Build::from_name("no_thin");
  Build no_decay = Build::from_name("no_decay");
  const uint32_t tag = 0x12345;
  const uint64_t b = 0xB0, c = 0xC0, d = 0xD0, e = 0xE0, f = 0xF0;

  // B at 7 and C, D, E at 1 at position 1, limit 4, F arrives
  Row crowded;
  crowded.key_tag = tag;
  crowded.entry[0] = entry(b, 1, 7);
  crowded.entry[1] = entry(c, 1, 1);
  crowded.entry[2] = entry(d, 1, 1);
  crowded.entry[3] = entry(e, 1, 1);
  TrainInput in;
  in.key_tag = tag;
  in.succ = {f};
  TrainResult r = train_row(crowded, in, 4, 2, full);
  check(r.outcome == kUpdWritten && r.thinned && !r.pruned, "thinning runs before pruning");
  check(r.row.entry[0] == entry(b, 1, 7), "thinning keeps B at 7");
  check(r.row.entry[1] == entry(f, 1, 1), "F takes the lowest freed entry");
  check(in_use(r.row) == 2, "C, D and E are thinned");

  r = train_row(crowded, in, 4, 2, no_thin);
  check(r.pruned && in_use(r.row) == 0 && r.outcome == kUpdWritten,
        "without thinning the whole position is pruned and F is not inserted");

  // Thinning that cannot help: all four at 4, peak 4, fraction 2
  Row even = crowded;
  for (unsigned j = 0; j < 4; ++j) even.entry[j].conf = 4;
  r = train_row(even, in, 4, 2, full);
  check(r.thinned && r.pruned && in_use(r.row) == 0, "position still over the limit is pruned");

  // Member key whose row decayed to zero still trains
  Row faded;
  faded.key_tag = tag;
  faded.epoch = 0;
  faded.entry[0] = entry(b, 1, 2);
  in.succ = {b};
  in.epoch = 3;
  r = train_row(faded, in, 4, 2, full);
  check(r.outcome == kUpdWritten, "member key trains a row that decayed to zero");
  check(r.row.entry[0] == entry(b, 1, 1) && r.row.epoch == 3 && !r.match,
        "decayed entry is empty, so B is inserted again at 1");

  // Member key against an empty row or another key's row is discarded
  Row blank;
  blank.key_tag = tag;
  r = train_row(blank, in, 4, 2, full);
  check(r.outcome == kUpdDiscarded && r.row == blank, "member key on an empty row is discarded");
  Row other = faded;
  other.key_tag = tag ^ 1u;
  r = train_row(other, in, 4, 2, full);
  check(r.outcome == kUpdDiscarded, "member key on another key's row is discarded");

  // New key takes over another key's row
  in.new_key = true;
  in.succ = {c, d};
  r = train_row(other, in, 4, 2, full);
  check(r.outcome == kUpdWritten && r.row.key_tag == tag && in_use(r.row) == 2 &&
            r.row.entry[0] == entry(c, 1, 1) && r.row.entry[1] == entry(d, 2, 1),
        "new key clears another key's row and inserts its successors");
  in.new_key = false;

  // Decay then increment restores the stored row, written for the new epoch
  Row two;
  two.key_tag = tag;
  two.epoch = 0;
  two.entry[0] = entry(b, 1, 2);
  in.succ = {b};
  in.epoch = 1;
  r = train_row(two, in, 4, 2, full);
  check(r.outcome == kUpdWritten && r.match && r.row.entry[0] == entry(b, 1, 2) &&
            r.row.epoch == 1,
        "restored confidences are written because the epoch changed");
  r = train_row(two, in, 4, 2, no_decay);
  check(r.outcome == kUpdWritten && r.row.entry[0] == entry(b, 1, 3) && r.row.epoch == 0,
        "without decay the confidence rises and the epoch stays 0");

  // Saturation at 7 and an unchanged training
  Row top;
  top.key_tag = tag;
  top.epoch = 5;
  top.entry[0] = entry(b, 1, 7);
  top.entry[1] = entry(c, 2, 6);
  in.succ = {b, c};
  in.epoch = 5;
  r = train_row(top, in, 4, 2, full);
  check(r.row.entry[0].conf == 7 && r.row.entry[1].conf == 7 && r.outcome == kUpdWritten &&
            r.match,
        "confidence saturates at 7");
  Row sat = r.row;
  r = train_row(sat, in, 4, 2, full);
  check(r.outcome == kUpdUnchanged && r.match && r.row == sat, "saturated row is unchanged");

  // Full row: 11 entries over positions 1..4, a new line at position 5
  Row full_row;
  full_row.key_tag = tag;
  for (unsigned j = 0; j < 11; ++j) full_row.entry[j] = entry(0x100 + j, 1 + j / 3, 4);
  in.succ = {0x100, 0x103, 0x106, 0x109, 0x200};
  in.epoch = 0;
  r = train_row(full_row, in, 4, 2, full);
  check(r.outcome == kUpdWritten && r.ins_dropped && r.thinned && !r.pruned && !r.match,
        "full row drops the insertion after thinning finds nothing");
  check(r.row.entry[0].conf == 5 && r.row.entry[3].conf == 5 && r.row.entry[9].conf == 5 &&
            in_use(r.row) == 11,
        "full row keeps its increments");

  // Full row with one weak entry: thinning frees it for the new line
  Row weak = full_row;
  weak.entry[7].conf = 1;
  in.succ = {0x200};
  r = train_row(weak, in, 4, 3, full);
  check(!r.ins_dropped && r.row.entry[7] == entry(0x200, 1, 1),
        "thinning a full row frees the weak entry");
  r = train_row(weak, in, 4, 3, no_thin);
  check(r.ins_dropped && r.outcome == kUpdUnchanged, "without thinning a full row drops it");
}

// =============================================================================
// Decay
// =============================================================================
void test_decay() {
  Row row;
  row.epoch = 14;
  row.entry[0] = entry(0x1, 1, 7);
  row.entry[1] = entry(0x2, 2, 5);
  Row d = decay_row(row, 15, true);
  check(d.entry[0].conf == 3 && d.entry[1].conf == 2 && d.epoch == 14, "one epoch halves");
  d = decay_row(row, 0, true);
  check(d.entry[0].conf == 1 && d.entry[1].conf == 1, "two epochs across the wrap quarter");
  d = decay_row(row, 1, true);
  check(d.entry[0].conf == 0 && d.entry[1].conf == 0, "three epochs clear 7");
  d = decay_row(row, 14, true);
  check(d == row, "sixteen epochs alias to none");
  d = decay_row(row, 9, false);
  check(d == row, "no decay without the feature");
}

// =============================================================================
// Vote
// =============================================================================
void test_vote() {
  // Key K1 at index 0 and K2 at index 2 of one PC, H 4, merged at count 3.
  // K1 (age 2) saw Z three accesses after it, K2 (age 0) saw Z next.
  const uint64_t y = 0x1111, z = 0x2222, w = 0x3333;
  Row k1;
  k1.entry[0] = entry(y, 1, 2);
  k1.entry[1] = entry(z, 3, 3);
  Row k2;
  k2.entry[0] = entry(z, 1, 2);
  k2.entry[1] = entry(w, 2, 1);

  std::vector<Candidate> stream;
  merge_row(stream, k1, 3, 2, 4, true);
  merge_row(stream, k2, 3, 0, 4, true);
  check(stream.size() == 2, "Y of the older key has passed, two candidates remain");
  bool z_ok = false, w_ok = false;
  for (const Candidate& c : stream) {
    z_ok |= c.line == z && c.due == 4 && c.conf == 5 && c.ctx == 2;
    w_ok |= c.line == w && c.due == 5 && c.conf == 1 && c.ctx == 1;
  }
  check(z_ok, "two keys agreeing on Z add confidence 3 + 2 and context 2");
  check(w_ok, "W of the newer key at position 2");
  check(select_batch(stream, 3, 2, 2, false) == std::vector<uint64_t>({z, w}),
        "batch of the vote ranks Z first");

  // Without voting only the latest row is held
  merge_row(stream, k2, 3, 0, 4, false);
  check(stream.size() == 2 && stream[0].conf + stream[1].conf == 3,
        "without voting the stream holds the latest row only");

  // Positions past H do not contribute
  Row far;
  far.entry[0] = entry(y, 4, 3);
  stream.clear();
  merge_row(stream, far, 10, 0, 3, true);
  check(stream.empty(), "entry past H is ignored");

  // Sums saturate at 63 and contexts at 15
  stream.assign(1, Candidate{z, 11, 62, 15});
  Row strong;
  strong.entry[0] = entry(z, 1, 7);
  merge_row(stream, strong, 10, 0, 4, true);
  check(stream.size() == 1 && stream[0].conf == 63 && stream[0].ctx == 15,
        "sum and context saturate");
}

// =============================================================================
// Batch ordering and the stream cut
// =============================================================================
void test_batch_order() {
  const int64_t now = 10;
  std::vector<Candidate> stream = {
      cand(0x10, now, 1, 4, 1), cand(0x10, now, 2, 1, 2), cand(0x20, now, 1, 2, 3),
      cand(0x08, now, 1, 2, 3), cand(0x01, now, 2, 2, 3), cand(0x30, now, 2, 4, 1),
      cand(0x05, now, 2, 4, 1), cand(0x40, now, 3, 9, 9), cand(0x50, now, 0, 9, 9)};

  // 0x30 and 0x05 tie, as do 0x20 and 0x08, and the earlier slot wins
  check(select_batch(stream, now, 2, 2, false) ==
            std::vector<uint64_t>({0x10, 0x30, 0x05, 0x20}),
        "confidence then context, ties by position then slot");
  check(select_batch(stream, now, 2, 2, true) ==
            std::vector<uint64_t>({0x20, 0x08, 0x01, 0x10}),
        "context then confidence, ties by position then slot");
  check(select_batch(stream, now, 2, 4, false) ==
            std::vector<uint64_t>({0x10, 0x30, 0x05, 0x20, 0x08, 0x01}),
        "whole pool when k x l exceeds it");
  check(select_batch(stream, now, 2, 1, true) == std::vector<uint64_t>({0x20, 0x08}),
        "degree 1 keeps k lines");
  check(select_batch(stream, now, 3, 1, false) == std::vector<uint64_t>({0x40, 0x10, 0x30}),
        "k 3 pools position 3");
  check(select_batch({}, now, 2, 2, false).empty(), "empty stream gives an empty batch");

  // Line 1 is combined from slots 0 (position 2) and 2 (position 1) and takes
  // slot 2, so line 2 in slot 1 ranks ahead of it
  std::vector<Candidate> dup = {cand(0x1, now, 2, 1, 1), cand(0x2, now, 1, 2, 1),
                                cand(0x1, now, 1, 1, 1)};
  check(select_batch(dup, now, 2, 1, false) == std::vector<uint64_t>({0x2, 0x1}),
        "combined duplicate takes the slot of its nearest copy");

  // Merging appends new candidates in entry order behind the stream
  std::vector<Candidate> merged = {cand(0x300, now, 1, 2, 1)};
  Row row;
  row.entry[0] = entry(0x200, 1, 2);
  row.entry[1] = entry(0x100, 1, 2);
  merge_row(merged, row, now, 0, 4, true);
  check(merged.size() == 3 && merged[0].line == 0x300 && merged[1].line == 0x200 &&
            merged[2].line == 0x100,
        "merge output keeps the stream's slots and appends in entry order");
  check(select_batch(merged, now, 1, 3, false) ==
            std::vector<uint64_t>({0x300, 0x200, 0x100}),
        "three-way tie follows slot order, not the line address");

  // The stored stream is the active ordering of the merge output
  std::vector<Candidate> small = {cand(0xA, now, 2, 1, 1), cand(0xB, now, 3, 3, 1),
                                  cand(0xC, now, 1, 1, 1)};
  cut_stream(small, now, false);
  check(small.size() == 3 && small[0].line == 0xB && small[1].line == 0xC &&
            small[2].line == 0xA,
        "a short stream is stored in the active ordering too");

  // 23 strong candidates and two weak ties: the farther weak one is cut
  std::vector<Candidate> big;
  for (unsigned j = 0; j < 23; ++j) big.push_back(cand(0x1000 + j, 0, 1 + j % 8, 10 + j, 1));
  big.push_back(cand(0x200, 0, 3, 5, 1));
  big.push_back(cand(0x100, 0, 1, 5, 1));
  cut_stream(big, 0, false);
  bool has_near = false, has_far = false;
  for (const Candidate& c : big) {
    has_near |= c.line == 0x100;
    has_far |= c.line == 0x200;
  }
  check(big.size() == 24 && has_near && !has_far, "cut drops the farther of two ties");

  // Equal position: the later slot is cut, though its line is lower
  big.clear();
  for (unsigned j = 0; j < 23; ++j) big.push_back(cand(0x1000 + j, 0, 1 + j % 8, 10 + j, 1));
  big.push_back(cand(0x301, 0, 2, 5, 1));
  big.push_back(cand(0x300, 0, 2, 5, 1));
  cut_stream(big, 0, false);
  bool has_early = false, has_late = false;
  for (const Candidate& c : big) {
    has_early |= c.line == 0x301;
    has_late |= c.line == 0x300;
  }
  check(big.size() == 24 && has_early && !has_late, "cut drops the later slot of two ties");

  // Context ordering cuts by context first
  big.clear();
  for (unsigned j = 0; j < 24; ++j) big.push_back(cand(0x1000 + j, 0, 1, 1, 2));
  big.push_back(cand(0x900, 0, 1, 60, 1));
  cut_stream(big, 0, true);
  bool strong_kept = false;
  for (const Candidate& c : big) strong_kept |= c.line == 0x900;
  check(!strong_kept, "context ordering cuts the high-confidence, low-context candidate");
}

// =============================================================================
// Pseudo-LRU
// =============================================================================
void test_plru() {
  PcPlru plru;
  check(plru.victim() == 0, "victim after reset is way 0");
  const unsigned touches[] = {0, 2, 1, 3, 0};
  const unsigned victims[] = {2, 1, 3, 0, 2};
  for (unsigned j = 0; j < 5; ++j) {
    plru.touch(touches[j]);
    check(plru.victim() == victims[j], "victim after touch " + std::to_string(j));
  }

  // Five PCs in set 0 through the model: PC_ALLOC after each access
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  model.set_config(cfg);
  const uint16_t pcs[] = {0x0010, 0x0020, 0x0030, 0x0040, 0x0050,
                          0x0010, 0x0020, 0x0030, 0x0040};
  const unsigned allocs[] = {1, 2, 3, 4, 5, 6, 6, 7, 8};
  const unsigned ways[] = {0, 1, 2, 3, 0, 2, 1, 3, 0};
  bool ok = true;
  for (unsigned j = 0; j < 9; ++j) {
    ok &= feed(model, access_of(0x4000 + j, pcs[j]), ways[j]).ok;
    ok &= model.pmu(12) == allocs[j];
  }
  check(ok, "PC table allocations and ways follow the tree pseudo-LRU");
}

// =============================================================================
// Key filter
// =============================================================================
void test_filter() {
  KeyFilter filter;
  const uint64_t a = 0x1, p = 0x1000, q = 0x2000, r = 0x3000, x = 0x5;

  filter.insert(a, 0, true, 2);
  check(filter.active() == 0 && filter.count() == 1, "first insertion counts in bank 0");
  filter.insert(p, 0, true, 2);
  check(filter.active() == 1 && filter.count() == 0, "reaching ROTATE makes bank 1 active");
  check(filter.query(a, 0, true) && filter.query(p, 0, true), "bank 0 still answers");

  filter.insert(q, 0, true, 2);
  filter.insert(r, 0, true, 2);
  check(filter.active() == 0, "second rotation returns to bank 0");
  check(!filter.query(a, 0, true) && !filter.query(p, 0, true), "bank 0 was cleared");
  check(filter.query(q, 0, true) && filter.query(r, 0, true), "bank 1 keeps its keys");

  // Line 5 (NS 0) shares filter word 5 with line 1 (NS 1) but not its bit 9
  filter.insert(x, 0, false, 2);
  check(filter.query(x, 0, false), "new insertion is a member");
  check(!filter.query(a, 0, true), "insertion into a cleared word leaves no old bits");
  check(!filter.query(a, 1, true) && !filter.query(a, 0, false),
        "partition and NS are part of the key");

  // Enabling a partition clears the filter in the model
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.sparsity = 1;
  model.set_config(cfg);
  cfg.hist = 1;
  model.set_config(cfg);
  check_ok(feed(model, access_of(0x777, 0x0001)), "access of line 0x777");
  check_ok(feed(model, access_of(0x778, 0x0001)), "its successor queues the training");
  check(model.filter_member(0x777, 0, true), "trained new key is a member");
  check(model.write_reg(0x058, 0x1201), "enable partition 1");
  check(model.filter_member(0x777, 0, true), "the filter keeps its keys until a flagged access");
  AccRecord flagged;
  check_ok(model.event(access_of(0x779, 0x0001), false, false), "access after the enable");
  flagged.idx = static_cast<uint8_t>(pc_set(0x0001) * kPcWays);
  flagged.seq = static_cast<uint16_t>((model.accepted() - 1) & 0xFFFFu);
  flagged.filter_clear = true;
  check_ok(model.on_acc(flagged), "the first access after the enable carries the flag");
  check(!model.filter_member(0x777, 0, true), "the flagged access clears the filter");

  // A flag with no clear before it, and a clear that no flag follows
  Model early;
  early.set_config(cfg);
  check_ok(early.event(access_of(0x900, 0x0001), false, false, -1, 10), "access of line 0x900");
  flagged.seq = 0;
  flagged.cycle = 12;
  early.on_acc(flagged);
  check_fails(early.event(access_of(0x901, 0x0001), false, false, -1, 20), "a flag with no clear fails");

  Model late;
  late.set_config(cfg);
  check(late.write_reg(0x058, 0x1201, 100), "enable partition 1 at cycle 100");
  check_ok(late.event(access_of(0x900, 0x0001), false, false, -1, 100), "access of line 0x900");
  AccRecord plain;
  plain.idx = flagged.idx;
  plain.seq = 0;
  plain.cycle = 100 + kClearAfterEnable;
  check_fails(late.on_acc(plain), "the first record due after the enable without the flag fails");

  Model soon;
  soon.set_config(cfg);
  check(soon.write_reg(0x058, 0x1201, 100), "enable partition 1 at cycle 100");
  check_ok(soon.event(access_of(0x900, 0x0001), false, false, -1, 100), "access of line 0x900");
  flagged.seq = 0;
  flagged.cycle = 100 + kClearAfterEnable - 1;
  soon.on_acc(flagged);
  check_fails(soon.finish(), "a flag before it is due fails");
}

// =============================================================================
// Intake, classification and epochs
// =============================================================================
void test_intake() {
  Model model;
  check(model.write_reg(0x004, 0x39), "CTRL write");
  check(model.write_reg(0x048, 0x1201), "PART_CFG[0] write");
  check(model.write_reg(0x010, 4), "EPOCH_LEN write");
  check(model.write_reg(0x014, 0), "DECAY write");
  check(!model.write_reg(0x020, 1), "write to STATUS is refused");
  check(!model.write_reg(0x300, 1), "unmapped write is refused");
  check(model.write_reg(0x008, 0x00F0F0FF), "METHOD write out of range");
  check(model.config().hist == 8 && model.config().sparsity == 15 &&
            model.config().batch == 1 && model.config().degree == 4 &&
            model.config().prune_limit == 11,
        "METHOD fields take the nearest legal value");

  Event ev;
  ev.pc_hash = 0x0003;
  for (unsigned j = 0; j < 5; ++j) {
    ev.line = 0x9000 + j;
    check_ok(feed(model, ev), "access " + std::to_string(j));
    if (j == 2) check(model.stamped_epoch() == 0, "decay epoch after three events");
    if (j == 3) check(model.stamped_epoch() == 1, "decay epoch after exactly one epoch");
  }
  check(model.stamped_epoch() == 1, "decay epoch after five events of an epoch of four");

  ev.type = kReserved;
  model.event(ev, false, false);
  check(model.last_class() == kClassReserved, "reserved type is filtered");
  ev.type = kUnused;
  model.event(ev, false, false);
  check(model.last_class() == kClassFeedback, "unused eviction is feedback only");
  ev.type = kPrefetchHit;
  ev.late = true;
  ev.part = 1;
  model.event(ev, false, false);
  check(model.last_class() == kClassDisabled, "disabled partition filters a prefetch hit");
  ev.part = 0;
  ev.ns = false;
  model.event(ev, false, false);
  check(model.last_class() == kClassSecure, "secure event filtered without SECURE_TRAIN");
  ev.ns = true;
  check_ok(model.event(ev, true, false), "drop of an access");
  check(model.last_class() == kClassDropped, "access dropped at a full skid buffer");
  ev.type = kUnused;
  check_fails(model.event(ev, true, false), "drop reported for a feedback event");

  check(model.pmu(0) == 11 && model.pmu(1) == 1 && model.pmu(2) == 1 && model.pmu(3) == 1 &&
            model.pmu(4) == 0 && model.pmu(5) == 1 && model.pmu(6) == 2 && model.pmu(7) == 5,
        "event counters by class");
  check(model.pmu(44) == 3 && model.pmu(45) == 3 && model.pmu(46) == 2,
        "useful, late and unused counters");
  check(model.stamped_epoch() == 2, "decay epoch after eleven events");
  check(!model.pmu_known(20) && model.pmu_known(33), "PMU counters the model can know");

  // Sampled mode filters no event
  Model sampler;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  sampler.set_config(cfg);
  sampler.set_sampled(true);
  for (unsigned j = 0; j < 257; ++j) sampler.event(access_of(j), false, true);
  check(sampler.last_class() == kClassAccess, "event 256 in sampled mode is an access");
  check(sampler.pmu(4) == 0 && sampler.pmu(7) == 0,
        "no access is processed before its obs_acc record");
}

// =============================================================================
// Partition filter observation
// =============================================================================
void test_part_off() {
  Model model;
  check(model.write_reg(0x004, 0x39, 100), "CTRL enables the block");
  check(model.write_reg(0x048, 0x1201, 100), "PART_CFG[0] enables partition 0");

  Event ev;
  ev.pc_hash = 0x0005;
  ev.line = 0x4000;
  check_ok(model.event(ev, false, false, 0x1, 104), "partition still off 4 cycles after enable");
  check(model.last_class() == kClassDisabled, "observed filter classifies rule 3");
  check_ok(model.event(ev, false, false, 0x0, 108), "partition on 8 cycles after enable");
  check(model.last_class() == kClassAccess, "observed on partition trains");
  check_fails(model.event(ev, false, false, 0x1, 109), "partition off 9 cycles after enable");
  check(model.last_class() == kClassDisabled, "illegal bit still classifies the event");

  // Bus error fences partition 0 at once in the model
  Model late;
  late.write_reg(0x004, 0x39, 0);
  late.write_reg(0x048, 0x1201, 0);
  late.bus_error(0, 500);
  check_ok(late.event(ev, false, false, 0x0, 503), "access accepted after a bus error");
  check(late.last_class() == kClassAccess, "filter not yet acting 3 cycles after the error");
  check_ok(late.event(ev, false, false, 0x1, 520), "fenced partition filtered");
  check_fails(late.event(ev, false, false, 0x0, 521), "filter lifted without a write");
  check_ok(late.event(ev, false, false, 0xD, 600), "other partition bits are not checked");
  check(late.last_class() == kClassDisabled, "bit of the event's own partition is used");
}

// =============================================================================
// Lockstep scenario
// =============================================================================
// PC 0x0010 walks lines L1, L2, L3 twice with H 2, S 1, k 2 and degree 1, so
// every access is a key. The expected records are worked out by hand below.
void test_lockstep() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000;
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  model.set_config(cfg);

  const uint64_t walk[] = {l1, l2, l3, l1, l2, l3};
  for (uint64_t line : walk) check_ok(feed(model, access_of(line)), "walk access");
  check(model.pmu(8) == 6 && model.pmu(9) == 3 && model.pmu(10) == 6 && model.pmu(11) == 4,
        "keys 6, new keys 3, predicts 6, trainings 4");

  // Rows: L1 was trained twice, so L2 and L3 sit at confidence 2
  Row r1 = model.row(0, 0x1004);
  check(r1.key_tag == 0x43 && r1.entry[0] == entry(l2, 1, 2) && r1.entry[1] == entry(l3, 2, 2) &&
            in_use(r1) == 2,
        "row of L1 after the walk");

  // Training records, with one wrong outcome first
  Model wrong;
  wrong.set_config(cfg);
  for (uint64_t line : walk) feed(wrong, access_of(line));
  check_fails(wrong.on_upd(UpdRecord{2, 0, kUpdUnchanged}), "wrong training outcome");
  check_fails(wrong.on_upd(UpdRecord{9, 0, kUpdWritten}), "record of no training");

  check_fails(model.on_upd(UpdRecord{5, 0, kUpdWritten}), "second training of L1 before the first");
  Model fresh;
  fresh.set_config(cfg);
  for (uint64_t line : walk) feed(fresh, access_of(line));
  check_ok(fresh.on_upd(UpdRecord{2, 0, kUpdWritten}), "training seq 2");
  check_ok(fresh.on_upd(UpdRecord{4, 0, kUpdWritten}), "training seq 4, other row first");
  check_ok(fresh.on_upd(UpdRecord{3, 0, kUpdWritten}), "training seq 3");

  // Row write after the first training of L1 only, then after both
  Row half;
  half.key_tag = 0x43;
  half.entry[0] = entry(l2, 1, 1);
  half.entry[1] = entry(l3, 2, 1);
  check_ok(fresh.on_row_write(0x1004 * 64, half), "row of L1 written after one training");
  check_fails(fresh.on_row_write(0x1004 * 64, r1), "row written ahead of its training record");
  check_ok(fresh.on_upd(UpdRecord{5, 0, kUpdWritten}), "training seq 5");
  check_ok(fresh.on_row_write(0x1004 * 64, r1), "row of L1 written after both trainings");

  // Predicts of the first pass find zero rows: tag miss
  check_fails(fresh.on_merge(MergeRecord{0, 0, 0, true, kMergeDone}), "merge of a tag-miss row");
  check_ok(fresh.on_merge(MergeRecord{0, 1, 0, true, kMergeTagMiss}), "tag miss seq 1");
  check_ok(fresh.on_merge(MergeRecord{0, 2, 0, true, kMergeTagMiss}), "tag miss seq 2");

  // Trigger at count 2 pools an empty stream
  std::vector<uint64_t> expected;
  BatchRecord batch;
  batch.idx = 0;
  batch.acc = 2;
  batch.seq = 1;
  batch.cycle = 10;
  check_ok(fresh.on_batch(batch, &expected), "empty trigger batch at count 2");
  check(expected.empty(), "trigger batch at count 2 is empty");

  // L1 predict hits at age 0: count 4, stream L2 at 1, L3 at 2, batch of k x l = 2
  check_ok(fresh.on_merge(MergeRecord{0, 3, 0, true, kMergeDone}), "merge seq 3 at age 0");
  batch.after_merge = true;
  batch.acc = 4;
  batch.seq = 3;
  batch.lines = {l2, l3};
  batch.cycle = 20;
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 3");

  // Trigger at count 4 after the merge at the same count
  batch.after_merge = false;
  batch.cycle = 21;
  check_ok(fresh.on_batch(batch), "trigger batch seq 3 sees the merge");

  // Issue: L2 and L3 of seq 3 enter the queue in cycle 20, the trigger batch
  // copies are recent in cycle 21, and the queue issues one line per cycle
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 3, kPfRecent, 22}), "L2 of the trigger batch recent");
  check_ok(fresh.on_pf(PfRecord{l3, 0, true, 3, kPfRecent, 22}), "L3 of the trigger batch recent");
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 3, kPfIssued, 23}), "L2 issued");
  check_ok(fresh.on_pf(PfRecord{l3, 0, true, 3, kPfIssued, 24}), "L3 issued after L2");

  // L2 predict misses and merges at age 1 (count 6): only L1 at 1 survives
  // A hit may merge at age 1 once a later access has passed the PC table
  check_ok(fresh.on_merge(MergeRecord{0, 4, 1, true, kMergeDone}), "hit at age 1");
  batch.after_merge = true;
  batch.acc = 6;
  batch.seq = 4;
  batch.lines = {l1};
  batch.cycle = 30;
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 4");
  check(expected == std::vector<uint64_t>({l1}), "merge batch seq 4 expected lines");
  check_ok(fresh.on_merge(MergeRecord{0, 5, 0, true, kMergeDone}), "merge seq 5 at age 0");
  batch.after_merge = true;
  batch.acc = 6;
  batch.seq = 5;
  batch.lines = {l1, l2};
  batch.cycle = 40;
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 5");
  check(expected == std::vector<uint64_t>({l1, l2}), "merge batch seq 5 expected lines");

  // L1 of seq 4 waits in the queue, so both lines of seq 5 are recent
  check_ok(fresh.on_pf(PfRecord{l1, 0, true, 5, kPfRecent, 41}), "L1 of seq 5 recent behind seq 4");
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 5, kPfRecent, 41}), "L2 of seq 5 is recent");

  // Counters follow the records, including the ones reported as divergences
  check(fresh.pmu(24) == 4 && fresh.pmu(30) == 4 && fresh.pmu(31) == 2 && fresh.pmu(32) == 5,
        "training and merge counters");
  check(!fresh.divergence().empty(), "first divergence is kept");
}

// Merge order inside the scenario above, on a clean model: the stale and late
// paths and the end-of-run check
void test_lockstep_clean() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000;
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  model.set_config(cfg);
  const uint64_t walk[] = {l1, l2, l3, l1, l2, l3};
  for (uint64_t line : walk) feed(model, access_of(line));
  for (uint16_t seq = 2; seq <= 5; ++seq) {
    check_ok(model.on_upd(UpdRecord{seq, 0, kUpdWritten}), "training " + std::to_string(seq));
  }
  for (uint16_t seq = 0; seq <= 2; ++seq) {
    check_ok(model.on_merge(MergeRecord{0, seq, 0, true, kMergeTagMiss}), "tag miss");
  }

  BatchRecord batch;
  batch.idx = 0;
  batch.acc = 2;
  batch.seq = 1;
  batch.cycle = 10;
  check_ok(model.on_batch(batch), "trigger at count 2");

  // Trigger at count 4 pooled before the merge at count 4: empty
  batch.acc = 4;
  batch.seq = 3;
  batch.cycle = 11;
  check_ok(model.on_batch(batch), "trigger seq 3 pooled before the merge");

  check_ok(model.on_merge(MergeRecord{0, 3, 0, true, kMergeDone}), "merge seq 3");
  batch.after_merge = true;
  batch.lines = {l2, l3};
  batch.cycle = 20;
  check_ok(model.on_batch(batch), "merge batch seq 3");

  // L2 row merges at age 1 (count 6): L3 has passed, L1 lands at position 1
  check_ok(model.on_merge(MergeRecord{0, 4, 1, false, kMergeDone}), "merge seq 4 at age 1");
  batch.acc = 6;
  batch.seq = 4;
  batch.lines = {l1};
  batch.cycle = 30;
  check_ok(model.on_batch(batch), "merge batch seq 4 holds L1 only");

  // L3 row at age 0: L1 gains context 2, L2 enters at position 2
  check_ok(model.on_merge(MergeRecord{0, 5, 0, true, kMergeDone}), "merge seq 5");
  batch.seq = 5;
  batch.lines = {l1, l2};
  batch.cycle = 40;
  check_ok(model.on_batch(batch), "merge batch seq 5");
  batch.after_merge = false;
  batch.cycle = 41;
  check_ok(model.on_batch(batch), "trigger batch seq 5 at count 6");

  check_ok(model.on_pf(PfRecord{l2, 0, true, 3, kPfIssued, 23}), "L2 issued");
  check_ok(model.on_pf(PfRecord{l3, 0, true, 3, kPfIssued, 24}), "L3 issued");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 4, kPfIssued, 32}), "L1 issued");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 5, kPfRecent, 41}), "L1 of seq 5 recent");
  check_ok(model.on_pf(PfRecord{l2, 0, true, 5, kPfRecent, 41}), "L2 of seq 5 recent");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 5, kPfRecent, 42}), "L1 of trigger seq 5 recent");
  check_ok(model.on_pf(PfRecord{l2, 0, true, 5, kPfRecent, 42}), "L2 of trigger seq 5 recent");
  check_ok(model.finish(), "nothing outstanding at the end");
  check(model.divergence().empty(), "no divergence in the clean run");
  check(model.pmu(32) == 6 && model.pmu(33) == 7 && model.pmu(34) == 4 && model.pmu(38) == 3,
        "batch and prefetch counters");

  // A merge of a key that left its list of 8 is stale
  Model stale;
  stale.set_config(cfg);
  for (unsigned j = 0; j < 10; ++j) feed(stale, access_of(0x8000 + (j << 12), 0x0020));
  check_fails(stale.on_merge(MergeRecord{0, 0, 8, false, kMergeDone}),
              "merge of a zero row after the key left its list");
  check_ok(stale.on_merge(MergeRecord{0, 1, 8, false, kMergeStale}),
           "stale once eight newer keys are listed");
  check_fails(stale.on_merge(MergeRecord{0, 9, 0, true, kMergeStale}), "stale of a listed key");
  check_ok(stale.on_merge(MergeRecord{0, 2, 3, false, kMergeTagMiss}), "tag miss of a zero row");
  check_fails(stale.on_merge(MergeRecord{1, 3, 0, true, kMergeTagMiss}), "wrong entry index");
}

// =============================================================================
// Own successor, fence and sampled mode
// =============================================================================
Model* walk_model(const std::vector<uint64_t>& lines, unsigned hist) {
  Model* model = new Model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = hist;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  model->set_config(cfg);
  for (uint64_t line : lines) feed(*model, access_of(line));
  return model;
}

void test_special() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000;

  // A key that is its own successor: the predict reads the row before the
  // training of the same access, so it sees the zero row
  {
    std::unique_ptr<Model> model(walk_model({l1, l1}, 1));
    check_ok(model->on_upd(UpdRecord{1, 0, kUpdWritten}), "own successor trains");
    Row own = model->row(0, 0x1004);
    check(own.key_tag == 0x43 && own.entry[0] == entry(l1, 1, 1), "row of a self-successor");
    check_ok(model->on_merge(MergeRecord{0, 1, 0, true, kMergeTagMiss}),
             "predict of the same access misses the tag");
  }
  {
    std::unique_ptr<Model> model(walk_model({l1, l1}, 1));
    check_fails(model->on_merge(MergeRecord{0, 1, 0, true, kMergeDone}),
                "predict must not see the training of its own access");
  }

  // Flush: a reported training must be written back before completion
  {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3}, 2));
    check_ok(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "training before the flush");
    check(model->write_reg(0x02C, 0x4), "flush command");
    check(!model->write_reg(0x02C, 0x9), "second command refused while one is in progress");
    model->event(access_of(l1), false, false);
    check(model->last_class() == kClassDisabled, "fenced partition filters events");
    check_fails(model->walk_done(0), "flush completed without writing back the trained row");
  }
  {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3}, 2));
    check_ok(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "training before the flush");
    Row trained = model->row(0, 0x1004);
    check(model->write_reg(0x02C, 0x4), "flush command");
    check_ok(model->on_row_write(0x1004 * 64, trained), "flush writes the row");
    check_ok(model->walk_done(0), "flush completes");
    check(model->dram_read(0x1004 * 64) == trained, "DRAM image holds the flushed row");
    check(model->filter_member(l1, 0, true), "the filter waits for the flagged access");
    check_ok(feed_clear(*model, access_of(l2)), "the next access carries the flag");
    check(!model->filter_member(l1, 0, true), "flush completion clears the filter");
  }

  // Invalidate: unreported trainings are fenced, rows return to DRAM
  {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1, l2, l3}, 2));
    check(model->write_reg(0x02C, 0x8), "invalidate command");
    check_fails(model->on_upd(UpdRecord{5, 0, kUpdWritten}),
                "second training of L1 once the first was fenced is not written");
  }
  {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1, l2, l3}, 2));
    check(model->write_reg(0x02C, 0x8), "invalidate command");
    check_ok(model->on_upd(UpdRecord{5, 0, kUpdDiscarded}),
             "member key on the untrained row is discarded once the first training was fenced");
    check_ok(model->walk_done(0), "invalidate completes");
    check(model->row(0, 0x1004) == Row() && model->row(0, 0x2004) == Row(),
          "invalidated rows read from DRAM again");
    check_fails(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "record of a fenced training");
    check_ok(feed_clear(*model, access_of(l2)), "the next access carries the flag");
    check(!model->filter_member(l1, 0, true), "invalidate completion clears the filter");
  }

  // Sampled mode entry discards predicts, merges and trigger batches
  {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1}, 2));
    model->set_sampled(true);
    check_fails(model->on_merge(MergeRecord{0, 3, 0, true, kMergeDone}),
                "merge record after sampled mode entry");
    check_ok(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "trainings go on in sampled mode");
    check_ok(model->on_upd(UpdRecord{3, 0, kUpdWritten}), "trainings go on in sampled mode");
    check_ok(model->finish(), "nothing owed after sampled mode entry");
    check(model->pmu(47) == 1, "mode change counted");
  }

  // A predict outstanding across any number of entries is discarded when
  // its row returns in full mode
  for (unsigned entries : {1u, 4u, 5u}) {
    std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1}, 2));
    for (unsigned j = 0; j < entries; ++j) {
      model->set_sampled(true);
      model->set_sampled(false);
    }
    check_fails(model->on_merge(MergeRecord{0, 3, 0, true, kMergeDone}),
                "merge after " + std::to_string(entries) + " entries and exits");
  }
}

// =============================================================================
// Access records
// =============================================================================
void test_acc_record() {
  uint64_t bits = uint64_t(0x2A) << 21 | uint64_t(0x1234) << 5 | 1u << 3 | 1u;
  AccRecord record = AccRecord::from_bits(bits);
  check(record.idx == 0x2A && record.seq == 0x1234 && record.sampled && !record.shed_predict &&
            record.shed_train && !record.filter_clear && !record.shed_batch,
        "obs_acc record decode");
  check(AccRecord::from_bits(2).shed_predict, "shed predict is bit 1");
  check(AccRecord::from_bits(4).shed_batch && !AccRecord::from_bits(4).sampled,
        "shed batch is bit 2");
  check(AccRecord::from_bits(16).filter_clear && AccRecord::from_bits(16).seq == 0,
        "filter-clear flag is bit 4");
  check(AccRecord::from_bits(uint64_t(1) << 26).idx == 0x20, "entry index ends at bit 26");

  // Sample class: XOR of every other 3-bit group of L[32:0]
  check(in_sample_class(0x0) && !in_sample_class(0x1), "lines 0 and 1");
  check(in_sample_class(0x1001) && sample_class(0x1000) == 1, "groups at bits 0 and 12 cancel");
  check(sample_class(0x40) == 1 && in_sample_class(0x40000001ULL), "groups at bits 6 and 30");
  check(in_sample_class(0x38) && in_sample_class(0x3000000000ULL),
        "groups at bits 3 and 33 up are not folded");

  // Order and index of the records
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  model.set_config(cfg);
  AccRecord early;
  early.idx = 12;
  check_ok(model.on_acc(early), "record ahead of its event waits");
  check_ok(model.event(access_of(0x400, 0x0013), false, false), "its event lets it through");
  check(model.pmu(7) == 1, "access processed at its event");
  model.event(access_of(0x500, 0x0013), false, false);
  model.event(access_of(0x600, 0x0013), false, false);
  AccRecord second;
  second.idx = 12;
  second.seq = 2;
  check_fails(model.on_acc(second), "obs_acc record ahead of the oldest access");
  AccRecord first;
  first.idx = 13;
  first.seq = 1;
  check_fails(model.on_acc(first), "obs_acc record with the wrong entry index");
  check_ok(model.on_acc(second), "third access in set 3 way 0");
  check(model.pmu(7) == 3 && model.pmu(12) == 1, "all accesses processed in one entry");
  AccRecord filtered;
  filtered.idx = 12;
  filtered.seq = 3;
  model.on_acc(filtered);
  Event reserved = access_of(0x700, 0x0013);
  reserved.type = kReserved;
  check_fails(model.event(reserved, false, false), "obs_acc record of a filtered event");
  check(model.pmu_known(4) && model.pmu_known(48) && model.pmu_known(49) && model.pmu_known(50) &&
            model.pmu_known(51) && !model.pmu_known(13) && kPmuCounters == 80 && model.pmu_known(64) &&
            model.pmu_known(71) && !model.pmu_known(52),
        "shed and writeback-discard counters known, cache counters not");
}

// =============================================================================
// Shed requests
// =============================================================================
// H 2, S 1, walk L1 L2 L3 three times
void test_shed() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000, l4 = 0x4000;
  Model model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.batch = 4;
  cfg.degree = 1;
  model.set_config(cfg);

  Shed predict;
  predict.predict = true;
  Shed train;
  train.train = true;
  Shed both;
  both.predict = true;
  both.train = true;

  // First pass: the training of new key L1 is shed, so L1 never enters the filter
  check_ok(feed(model, access_of(l1), 0, false, predict), "predict of L1 shed");
  check_ok(feed(model, access_of(l2)), "L2");
  check_ok(feed(model, access_of(l3), 0, false, both), "training of new key L1 shed");
  check(!model.filter_member(l1, 0, true), "shed new key L1 is not inserted");
  check(model.pmu(50) == 1 && model.pmu(48) == 0, "counted as a new-key training shed");

  // Second pass: L1 is new again, L2 and L3 are members once trained
  check_ok(feed(model, access_of(l1)), "L1 new again, trains L2");
  check(model.filter_member(l2, 0, true) && !model.filter_member(l3, 0, true),
        "L2 inserted by the access that queued its training");
  check_ok(feed(model, access_of(l2)), "L2 a member, trains L3");
  check_ok(feed(model, access_of(l3)), "L3 a member, trains L1");
  check(model.filter_member(l1, 0, true), "L1 inserted on the second pass");
  check(model.pmu(8) == 6 && model.pmu(9) == 4, "six keys, four of them new");

  // Third pass: member trainings
  check_ok(feed(model, access_of(l1), 0, false, both), "training of member key L2 shed");
  check_ok(feed(model, access_of(l2), 0, false, train),
           "training shed after the predict of the same access took the last entry");
  check_fails(feed(model, access_of(l3), 0, false, predict),
              "predict shed at a full queue while the training of the same access was queued");
  check(model.pmu(4) == 4 && model.pmu(48) == 2 && model.pmu(50) == 1,
        "four predicts, two member trainings and one new-key training shed");
  check(model.pmu(10) == 5 && model.pmu(11) == 4, "five predicts and four trainings issued");
  check_fails(model.on_merge(MergeRecord{0, 0, 0, true, kMergeTagMiss}),
              "a shed predict has no merge record");
  check_fails(model.on_upd(UpdRecord{2, 0, kUpdWritten}), "a shed training has no record");
  check_ok(model.on_upd(UpdRecord{3, 0, kUpdWritten}), "training of L2");

  // Flags on requests that were never issued
  Model idle;
  cfg.sparsity = 2;
  idle.set_config(cfg);
  check_fails(feed(idle, access_of(l4), 0, false, predict), "shed predict of a non-key");
  check_fails(feed(idle, access_of(l4), 0, false, train), "shed training before H accesses");
}

// =============================================================================
// Filter insertion at training
// =============================================================================
void test_insert_at_training() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000, l4 = 0x4000;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 4;
  cfg.sparsity = 1;
  cfg.batch = 4;
  cfg.degree = 1;

  // Self-successor at H 4: the access that queues the training does not see
  // its own insertion, the next one does
  Model self;
  self.set_config(cfg);
  for (unsigned j = 0; j < 4; ++j) check_ok(feed(self, access_of(l1)), "L1 before age H");
  check(!self.filter_member(l1, 0, true) && self.pmu(9) == 4, "four new keys, none inserted");
  check_ok(feed(self, access_of(l1)), "fifth L1 trains the first");
  check(self.filter_member(l1, 0, true) && self.pmu(9) == 5 && self.pmu(8) == 5,
        "fifth L1 is new too, its own insertion comes after its decision");
  check_ok(feed(self, access_of(l1)), "sixth L1");
  check(self.pmu(9) == 5 && self.pmu(8) == 6, "sixth L1 is a member key");

  // Another PC finds a young new key a non-member
  Model shared;
  cfg.sparsity = 2;
  shared.set_config(cfg);
  check_ok(feed(shared, access_of(l2, 0x0010)), "PC A, L2");
  check_ok(feed(shared, access_of(l1, 0x0010)), "PC A, L1 new");
  check_ok(feed(shared, access_of(l3, 0x0020), 1), "PC B, L3");
  check_ok(feed(shared, access_of(l1, 0x0020), 1), "PC B, L1 new as well");
  check(shared.pmu(9) == 2 && shared.pmu(8) == 2, "both PCs make L1 a new key");

  // Rotation counts insertions as they are made: ROTATE 1 rotates at every
  // queued new-key training
  Model rotate;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.rotate = 1;
  rotate.set_config(cfg);
  check_ok(feed(rotate, access_of(l1)), "L1");
  check_ok(feed(rotate, access_of(l2)), "L2");
  check(!rotate.filter_member(l1, 0, true), "L1 not inserted before its training");
  check_ok(feed(rotate, access_of(l3)), "L3 trains L1");
  check(rotate.filter_member(l1, 0, true), "L1 inserted, bank 1 active");
  check_ok(feed(rotate, access_of(l4)), "L4 trains L2");
  check(rotate.filter_member(l2, 0, true) && !rotate.filter_member(l1, 0, true),
        "the second insertion rotates bank 0 away with L1");

  // A new key whose entry is reallocated before age H is never inserted.
  // Five PCs of set 0: the fifth takes the pseudo-LRU victim, way 0.
  Model evicted;
  cfg.hist = 2;
  cfg.rotate = 0x2000;
  evicted.set_config(cfg);
  check_ok(feed(evicted, access_of(l1, 0x0010), 0), "PC A, L1 new");
  check_ok(feed(evicted, access_of(0x11000, 0x0020), 1), "PC B");
  check_ok(feed(evicted, access_of(0x12000, 0x0030), 2), "PC C");
  check_ok(feed(evicted, access_of(0x13000, 0x0040), 3), "PC D");
  check_ok(feed(evicted, access_of(0x14000, 0x0050), 0), "PC E reallocates way 0");
  check_ok(feed(evicted, access_of(l2, 0x0010), 2), "PC A again, in a new entry");
  check_ok(feed(evicted, access_of(l3, 0x0010), 2), "PC A");
  check(!evicted.filter_member(l1, 0, true) && evicted.pmu(11) == 0,
        "L1 never trained nor inserted");

  // Invalidate: a dirty row is discarded once, a row already written back is not
  Model dirty;
  cfg.hist = 2;
  dirty.set_config(cfg);
  for (uint64_t line : {l1, l2, l3, l4}) feed(dirty, access_of(line));
  check_ok(dirty.on_upd(UpdRecord{2, 0, kUpdWritten}), "training of L1");
  check_ok(dirty.on_upd(UpdRecord{3, 0, kUpdWritten}), "training of L2");
  check_ok(dirty.on_row_write(0x1004 * 64, dirty.row(0, 0x1004), true, 50), "L1 written back");
  check(dirty.write_reg(0x02C, 0x8, 100), "invalidate");
  check(!dirty.pmu_known(49), "WB_DISCARD unknown while the invalidate runs");
  check_ok(dirty.walk_done(0), "invalidate completes");
  check(dirty.pmu_known(49) && dirty.pmu(49) == 1, "one dirty row discarded");
  dirty.bus_error(0, 200);
  check(!dirty.pmu_known(49), "WB_DISCARD unknown after a bus error");
  dirty.write_reg(0x1FC, 1, 300);
  check(!dirty.pmu_known(49), "a clear during the error invalidate leaves it unknown");
}

// =============================================================================
// Sampled mode
// =============================================================================
// Epochs of two events at degree 1: a pair of unused evictions makes an epoch
// low by accuracy, so two pairs allow entry at the end of the second.
Config sampling_config(unsigned hist) {
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = hist;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  cfg.epoch_len = 2;
  cfg.decay_shift = 16;
  cfg.match_low = 0;
  cfg.low_without_training = true;
  return cfg;
}

void test_sampled() {
  // B and D are outside the sampled class, A and C inside
  const uint64_t a = 0x1001, b = 0x1000, c = 0x2002, d = 0x3000;
  Model model;
  model.set_config(sampling_config(2));

  // Epoch 0: B and A become new keys in full mode. Epochs 1 and 2 are low.
  check_ok(feed(model, access_of(b)), "B new in full mode");
  check_ok(feed(model, access_of(a)), "A new in full mode");
  for (unsigned j = 0; j < 4; ++j) check_ok(model.event(unused_of(0x9000 + j), false, false),
                                           "unused eviction");

  check_ok(feed(model, access_of(b), 0, true), "B sampled, inserted only after its decision, no key");
  check_ok(feed(model, access_of(d), 0, true), "D sampled, outside the class, no key");
  check_ok(feed(model, access_of(c), 0, true), "C sampled, a new key in the class");
  check_ok(feed(model, access_of(a), 0, true), "A sampled, a member key");
  check_ok(feed(model, access_of(d), 0, true), "D sampled again");
  check_ok(feed(model, access_of(b), 0, true), "B sampled, a member key");

  check(model.pmu(8) == 5 && model.pmu(9) == 3, "keys B, A, C, A, B and new keys B, A, C");
  check(model.pmu(10) == 2 && model.pmu(11) == 4 && model.pmu(7) == 8,
        "predicts only in full mode, four trainings, eight accesses");
  check(!model.filter_member(d, 0, true) && model.filter_member(c, 0, true),
        "D never enters the filter, C does");
  check(model.pmu(47) == 1, "entry counted once");

  // Rows by hand: B (new) with A and B, A (new) with B and D, C (new) with
  // A and D, then member A, in the class, with D and B
  Row row_b = model.row(0, 0x1004);
  check(row_b.key_tag == 0x43 && row_b.entry[0] == entry(a, 1, 1) &&
            row_b.entry[1] == entry(b, 2, 1) && in_use(row_b) == 2,
        "row of B after its new-key training in sampled mode");
  Row row_a = model.row(0, 0x1005);
  check(row_a.key_tag == 0x1043 && row_a.entry[0] == entry(b, 1, 1) &&
            row_a.entry[1] == entry(d, 2, 1) && row_a.entry[2] == entry(d, 1, 1) &&
            row_a.entry[3] == entry(b, 2, 1) && in_use(row_a) == 4,
        "row of A after a new-key and a member training");
  Row row_c = model.row(0, 0x2006);
  check(row_c.key_tag == 0x2083 && row_c.entry[0] == entry(a, 1, 1) &&
            row_c.entry[1] == entry(d, 2, 1),
        "row of C");

  // Records: B at seq 6 was no key, so seq 8 trains nothing
  check_fails(model.on_upd(UpdRecord{8, 0, kUpdWritten}), "no training of B at seq 6");
  for (uint16_t seq : {6, 7, 10, 11}) {
    check_ok(model.on_upd(UpdRecord{seq, 0, kUpdWritten}), "training " + std::to_string(seq));
  }
  check_ok(model.finish(), "entry discarded the two predicts and the trigger at count 2");

  // Entry after one low epoch only
  Model early;
  early.set_config(sampling_config(2));
  check_ok(feed(early, access_of(b)), "B");
  check_ok(feed(early, access_of(a)), "A");
  early.event(unused_of(0x9000), false, false);
  early.event(unused_of(0x9001), false, false);
  check_ok(feed(early, access_of(c), 0, true), "entry seen, an epoch end may still follow");
  Verdict soon = early.finish();
  check(!soon.ok && soon.what.find("epoch 0 cannot be low") != std::string::npos,
        "entry with epoch 0 not low");

  // The same with throttling off
  Model off;
  Config no_throttle = sampling_config(2);
  no_throttle.throttle_en = false;
  off.set_config(no_throttle);
  for (unsigned j = 0; j < 6; ++j) off.event(unused_of(0x9000 + j), false, false);
  check_ok(feed(off, access_of(c), 0, true), "entry seen");
  check_fails(off.finish(), "entry with THROTTLE_EN clear");

  // A predict flagged shed in sampled mode was never issued
  Model quiet;
  quiet.set_config(sampling_config(2));
  for (unsigned j = 0; j < 4; ++j) quiet.event(unused_of(0x9000 + j), false, false);
  Shed predict;
  predict.predict = true;
  check_fails(feed(quiet, access_of(c), 0, true, predict), "shed predict in sampled mode");
}

// H 1 and S 1 on line A, in the class: the third access matches
void test_exit() {
  const uint64_t a = 0x1001;
  auto enter = [&](Model& model) {
    model.set_config(sampling_config(1));
    for (unsigned j = 0; j < 4; ++j) model.event(unused_of(0x9000 + j), false, false);
    check_ok(feed(model, access_of(a), 0, true), "A new in sampled mode");
    check_ok(feed(model, access_of(a), 0, true), "A trains its new row");
    check_ok(model.on_upd(UpdRecord{5, 0, kUpdWritten}), "new-key training written");
    check_ok(feed(model, access_of(a), 0, true), "A trains again");
  };

  Model model;
  enter(model);
  check_ok(model.on_upd(UpdRecord{6, 0, kUpdWritten}), "member training matches");
  check(model.row(0, 0x1005).entry[0] == entry(a, 1, 2), "A at position 1 with confidence 2");
  check_ok(feed(model, access_of(a)), "exit after an epoch with a match");
  check(model.pmu(47) == 2, "entry and exit counted");
  check(model.pmu(10) == 1, "predict again in full mode");

  // The epoch after the exit (epoch 4) is not low, so entry needs epochs 5 and 6
  check_ok(model.on_merge(MergeRecord{0, 7, 0, true, kMergeDone}), "merge in full mode");
  BatchRecord batch;
  batch.after_merge = true;
  batch.acc = 4;
  batch.seq = 7;
  batch.lines = {a};
  batch.cycle = 50;
  check_ok(model.on_batch(batch), "merge batch holds A");
  check_ok(model.on_pf(PfRecord{a, 0, true, 7, kPfIssued, 52}), "A issued");
  check_ok(model.on_upd(UpdRecord{7, 0, kUpdWritten}), "training of seq 7");
  for (unsigned j = 0; j < 4; ++j) model.event(unused_of(0x9100 + j), false, false);
  check_ok(feed(model, access_of(a), 0, true), "entry at the end of epoch 5 seen");
  Verdict late = model.finish();
  check(!late.ok && late.what.find("before two epochs") != std::string::npos,
        "entry after epochs 4 and 5");

  // Without the matching training reported, epoch 3 cannot be high
  Model flat;
  enter(flat);
  check_ok(feed(flat, access_of(a)), "exit seen");
  Verdict flat_end = flat.finish();
  check(!flat_end.ok && flat_end.what.find("high match rate") != std::string::npos,
        "exit after an epoch without a match");
}

// =============================================================================
// Trigger pooling and the batch invariant
// =============================================================================
// The walk of test_lockstep_clean: a trigger batch pools at its header count
// from the stream that every earlier merge record left
void test_trigger_pool() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000;
  std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1, l2, l3}, 2));
  for (uint16_t seq = 2; seq <= 5; ++seq) model->on_upd(UpdRecord{seq, 0, kUpdWritten});
  for (uint16_t seq = 0; seq <= 2; ++seq) {
    model->on_merge(MergeRecord{0, seq, 0, true, kMergeTagMiss});
  }
  BatchRecord batch;
  batch.acc = 2;
  batch.seq = 1;
  batch.cycle = 10;
  check_ok(model->on_batch(batch), "trigger at count 2");

  // Count 4: L2 at 1 and L3 at 2. Count 5: L2 expires, L3 gains the row of
  // L2 (confidence 2, context 2) and L1 enters at position 2.
  check_ok(model->on_merge(MergeRecord{0, 3, 0, true, kMergeDone}), "merge seq 3 at count 4");
  batch.after_merge = true;
  batch.acc = 4;
  batch.seq = 3;
  batch.lines = {l2, l3};
  batch.cycle = 20;
  check_ok(model->on_batch(batch), "merge batch seq 3");
  check_ok(model->on_merge(MergeRecord{0, 4, 0, true, kMergeDone}), "merge seq 4 at count 5");
  batch.acc = 5;
  batch.seq = 4;
  batch.lines = {l3, l1};
  batch.cycle = 30;
  check_ok(model->on_batch(batch), "merge batch seq 4");

  BatchRecord late = batch;
  late.after_merge = false;
  late.acc = 7;
  late.seq = 3;
  late.cycle = 40;
  check_fails(model->on_batch(late), "trigger pooled past the entry's count");
  late.acc = 5;
  late.cycle = 41;
  std::vector<uint64_t> expected;
  check_ok(model->on_batch(late, &expected), "trigger of count 4 pooled at count 5");
  check(expected == std::vector<uint64_t>({l3, l1}), "it holds both merges");

  check(model->line_in_key_rows(0, l3) && model->line_in_key_rows(0, l1),
        "batch lines sit in rows of listed keys");
  check(!model->line_in_key_rows(0, 0x9000) && !model->line_in_key_rows(1, l3),
        "other lines and entries do not");
}

// =============================================================================
// Batch triggers shed at a full trigger queue
// =============================================================================
// H 2, S 1, k 2: accesses at counts 2 and 4 trigger
void test_batch_shed() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000, l4 = 0x4000;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  Shed shed;
  shed.batch = true;

  Model model;
  model.set_config(cfg);
  check_ok(feed(model, access_of(l1)), "L1");
  check_ok(feed(model, access_of(l2), 0, false, shed), "trigger at count 2 shed");
  check_ok(feed(model, access_of(l3)), "L3");
  check_ok(feed(model, access_of(l4)), "trigger at count 4");
  check(model.pmu(51) == 1, "shed trigger counted in SHED_BATCH");

  // The shed trigger reset the counter and has no batch
  BatchRecord batch;
  batch.acc = 2;
  batch.seq = 1;
  batch.cycle = 10;
  check_fails(model.on_batch(batch), "batch record of a shed trigger");
  batch.acc = 4;
  batch.seq = 3;
  batch.cycle = 11;
  check_ok(model.on_batch(batch), "trigger at count 4 after the shed one");
  check(model.pmu(32) == 1, "a shed trigger is not counted in BATCHES");

  // Flags on accesses that trigger nothing
  Model early;
  early.set_config(cfg);
  Verdict verdict = feed(early, access_of(l1), 0, false, shed);
  check(!verdict.ok && verdict.what.find("batch trigger") != std::string::npos,
        "batch shed flag on an access below the batch count");
  check(early.pmu(51) == 0, "an illegal flag is not counted");

  Model sampled;
  sampled.set_config(cfg);
  feed(sampled, access_of(l1));
  verdict = feed(sampled, access_of(l2), 0, true, shed);
  check(!verdict.ok && verdict.what.find("batch trigger") != std::string::npos,
        "batch shed flag in sampled mode");
}

// =============================================================================
// One row per key-list slot
// =============================================================================
// One PC loops 256 lines with S 1 and H 1, so every access is a key, and a
// line is a key again 256 accesses later at a congruent index. Rows of the
// second pass hold the key's tag.
uint64_t loop_line(unsigned j) { return 0x100000 + uint64_t(j % 256) * 0x1040; }

Model* loop_model(unsigned accesses) {
  Model* model = new Model;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 1;
  cfg.sparsity = 1;
  cfg.batch = 4;
  cfg.degree = 1;
  model->set_config(cfg);
  for (unsigned n = 0; n < accesses; ++n) feed(*model, access_of(loop_line(n)));
  return model;
}

void test_slot_take() {
  // A late row takes the slot of the later key, whose own row is then stale
  {
    std::unique_ptr<Model> model(loop_model(524));
    check_ok(model->on_merge(MergeRecord{0, 256, 1, false, kMergeDone}),
             "row of seq 256 merges at count 514 into key 512");
    check(model->merge_counts().alias_merged == 1, "counted as a merge into a later key");
    check_fails(model->on_merge(MergeRecord{0, 512, 1, false, kMergeDone}),
                "row of seq 512 merges into the taken slot");
  }
  {
    std::unique_ptr<Model> model(loop_model(524));
    check_ok(model->on_merge(MergeRecord{0, 256, 1, false, kMergeDone}), "late row takes key 512");
    check_ok(model->on_merge(MergeRecord{0, 512, 1, true, kMergeStale}),
             "row of seq 512 stale at the taken slot");
    check_ok(model->on_merge(MergeRecord{0, 520, 0, true, kMergeDone}),
             "key 520 written over the slot merges");
    const MergeCounts& counts = model->merge_counts();
    check(counts.stale_taken == 1 && counts.merged == 2 && counts.stale_gone == 0,
          "stale for a taken slot counted");
    check(model->divergence().empty(), "no divergence when the first row takes the slot");
  }

  // The key's own row first, then the late row finds the slot taken
  {
    std::unique_ptr<Model> model(loop_model(516));
    check_ok(model->on_merge(MergeRecord{0, 512, 0, true, kMergeDone}), "row of seq 512 at age 0");
    check_fails(model->on_merge(MergeRecord{0, 256, 1, false, kMergeDone}),
                "late row merges into the slot its later key took");
  }
  {
    std::unique_ptr<Model> model(loop_model(516));
    check_ok(model->on_merge(MergeRecord{0, 512, 0, true, kMergeDone}), "row of seq 512 at age 0");
    check_ok(model->on_merge(MergeRecord{0, 256, 1, false, kMergeStale}),
             "late row stale at the slot its later key took");
  }

  // Stale is judged at the count its age gives
  {
    std::unique_ptr<Model> model(loop_model(516));
    check_fails(model->on_merge(MergeRecord{0, 256, 1, false, kMergeStale}),
                "late row stale while the congruent key's slot is free");
  }
  {
    std::unique_ptr<Model> model(loop_model(516));
    check_ok(model->on_merge(MergeRecord{0, 256, 20, false, kMergeStale}),
             "row stale once its key left the list and before the line returns");
    check(model->merge_counts().stale_gone == 1, "stale without a listed key counted");
    check_fails(model->on_merge(MergeRecord{0, 257, 20, false, kMergeDone}),
                "merge once the key left the list");
  }
  {
    std::unique_ptr<Model> model(loop_model(300));
    check_fails(model->on_merge(MergeRecord{0, 256, 100, false, kMergeStale}),
                "stale at an age past the entry's count");
    check_fails(model->on_merge(MergeRecord{0, 257, 0, true, kMergeStale}),
                "stale of a listed key at age 0");
  }

  // First-pass rows hold no tag: a tag miss while the key is listed, stale after
  {
    std::unique_ptr<Model> model(loop_model(300));
    check_ok(model->on_merge(MergeRecord{0, 5, 0, false, kMergeTagMiss}), "tag miss of a listed key");
    check_fails(model->on_merge(MergeRecord{0, 6, 0, false, kMergeStale}),
                "stale where the listed key's row is a tag miss");
    check_fails(model->on_merge(MergeRecord{0, 7, 30, false, kMergeTagMiss}),
                "tag miss once the key left the list");
    check_ok(model->on_merge(MergeRecord{0, 8, 30, false, kMergeStale}),
             "stale once the key left the list, whatever the tag");
  }
}

// =============================================================================
// Invalidate
// =============================================================================
void test_invalidate() {
  const uint64_t l1 = 0x1000, l2 = 0x2000, l3 = 0x3000;
  std::unique_ptr<Model> model(walk_model({l1, l2, l3, l1, l2, l3}, 2));
  check_ok(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "first training of L1");
  Row once;
  once.key_tag = 0x43;
  once.entry[0] = entry(l2, 1, 1);
  once.entry[1] = entry(l3, 2, 1);
  check(model->write_reg(0x02C, 0x8, 100), "invalidate at cycle 100");
  check_ok(model->on_upd(UpdRecord{5, 0, kUpdWritten}), "second training completes in flight");
  check_ok(model->on_row_write(0x1004 * 64, once, true, 100), "write issued in the CMD cycle");
  check_fails(model->on_row_write(0x1004 * 64, once, false, 101),
              "write issued in the cycle after the CMD write");
  check_fails(model->on_row_write(0x1004 * 64, model->row(0, 0x1004), false, 99),
              "write holding a training reported after the command");
  check_ok(model->walk_done(0), "invalidate completes");
  check(model->row(0, 0x1004) == once, "row returns to the image written before the command");

  std::unique_ptr<Model> error(walk_model({l1, l2, l3}, 2));
  check_ok(error->on_upd(UpdRecord{2, 0, kUpdWritten}), "training of L1");
  error->bus_error(0, 200);
  Row trained = error->row(0, 0x1004);
  check_ok(error->on_row_write(0x1004 * 64, trained, false, 201), "write one cycle after the error");
  check_fails(error->on_row_write(0x1004 * 64, trained, false, 202),
              "write two cycles after the error");

  // A bus error during a flush: the flush completes without writing the
  // trained row back, then the invalidate runs
  std::unique_ptr<Model> both(walk_model({l1, l2, l3}, 2));
  check_ok(both->on_upd(UpdRecord{2, 0, kUpdWritten}), "training of L1");
  check(both->write_reg(0x02C, 0x4, 300), "flush at cycle 300");
  both->bus_error(0, 310);
  check_ok(both->walk_done(0), "flush completes with the dirty row discarded");
  both->event(access_of(l1), false, false);
  check(both->last_class() == kClassDisabled, "the invalidate still fences the partition");
  check_ok(both->walk_done(0), "invalidate completes");
  check(both->row(0, 0x1004) == Row(), "row as in DRAM");
  check(both->write_reg(0x048, 0x1201, 400), "partition enabled again");
  check_ok(feed_clear(*both, access_of(l2)), "one flag takes both completions and the enable");
  check(!both->filter_member(l1, 0, true), "the filter cleared");
  check_fails(both->walk_done(0), "a third completion");

  // Disabled without an invalidate, the trained row stays cached
  std::unique_ptr<Model> off(new Model);
  Config cfg;
  cfg.enable = true;
  cfg.hist = 2;
  cfg.sparsity = 1;
  cfg.batch = 2;
  cfg.degree = 1;
  off->set_config(cfg);
  check(off->write_reg(0x048, 0x1201, 10), "partition 0 enabled");
  for (uint64_t line : {l1, l2, l3}) feed(*off, access_of(line));
  check_ok(off->on_upd(UpdRecord{2, 0, kUpdWritten}), "training of L1");
  Row kept = off->row(0, 0x1004);
  check(off->write_reg(0x048, 0x1200, 500), "partition 0 disabled");
  check(off->write_reg(0x048, 0x1201, 600), "partition 0 enabled again");
  check(off->row(0, 0x1004) == kept && kept != Row(), "the trained row survives the disable");
  check_ok(off->on_row_write(0x1004 * 64, kept), "its writeback holds the training");
}

// =============================================================================
// Partition register rules
// =============================================================================
void test_partition_rules() {
  Model model;
  model.reset();
  check(model.write_reg(0x040, 0x100000, 10), "PART_BASE of a partition clean from reset");
  check(model.write_reg(0x048, 0x1201, 20), "enable with a new size");
  check(model.status() == 0x00010, "STATUS with partition 0 enabled");
  check(model.write_reg(0x048, 0x1200, 30), "disable keeping the size");
  check(!model.write_reg(0x048, 0x0A00, 40), "size change of a partition enabled since its invalidate");
  check(!model.write_reg(0x040, 0x200000, 40), "PART_BASE of a partition that is not clean");

  // Invalidate of the disabled partition
  check(model.write_reg(0x02C, 0x8, 50), "invalidate of partition 0");
  check(model.status() == 0x10100, "STATUS busy under the invalidate");
  check(!model.write_reg(0x048, 0x1201, 60), "enable while the partition is fenced");
  check(!model.write_reg(0x02C, 0x5, 60), "second command while one is in progress");
  check_ok(model.walk_done(0), "invalidate completes");
  check(model.status() == 0, "STATUS idle after the invalidate");
  check(model.write_reg(0x048, 0x0A00, 70), "size change once clean");
  check(model.write_reg(0x040, 0x200000, 70), "PART_BASE once clean");

  // A flush leaves the partition unclean
  check(model.write_reg(0x048, 0x0A01, 80), "enable again");
  check(model.write_reg(0x048, 0x0A00, 90), "disable");
  check(model.write_reg(0x02C, 0x4, 100), "flush of partition 0");
  check_ok(model.walk_done(0), "flush completes");
  check(!model.write_reg(0x048, 0x0B00, 110), "size change after a flush alone");

  // Error invalidate
  check(model.write_reg(0x048, 0x0A01, 120), "enable");
  model.bus_error(0, 130);
  check(model.status() == 0x11100, "STATUS after a bus error");
  check(!model.write_reg(0x048, 0x0A01, 140), "enable while the error invalidate runs");
  check_ok(model.walk_done(0), "error invalidate completes");
  check(model.write_reg(0x048, 0x0B00, 150), "size change after the error invalidate");
  check(model.write_reg(0x048, 0x0B01, 160), "enable clears the error");
  check(model.status() == 0x00010, "STATUS enabled with no error");

  // A bus error during an invalidate of the same partition runs a second one
  check(model.write_reg(0x048, 0x0B00, 170), "disable");
  check(model.write_reg(0x02C, 0x8, 180), "invalidate");
  model.bus_error(0, 190);
  check_ok(model.walk_done(0), "invalidate by CMD completes");
  check(model.status() == 0x11100, "error invalidate still to run");
  check_ok(model.walk_done(0), "error invalidate completes");
  check_fails(model.walk_done(0), "a third completion");
}

// =============================================================================
// Issue stage
// =============================================================================
// Keys K1 (PC 0x0010) and K2 (PC 0x0020) own stored rows of 11 lines at
// positions 1 to 4. The lines of K2 all fall in recent filter set 0. Each access of a key merges its row at age 0 and forms a
// merge batch of those 11 lines. A probe model run on the same records gives
// the line order, which is checked elsewhere.
const uint64_t kKey1 = 0x7000, kKey2 = 0x8000;

uint64_t issue_line(unsigned key, unsigned j) {
  return key == 1 ? 0x100000 + 0x40 * j : 0x200000 + 0x11 * j;
}

void issue_setup(Model& model) {
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  cfg.hist = 4;
  cfg.sparsity = 1;
  cfg.batch = 4;
  cfg.degree = 4;
  model.set_config(cfg);
  for (unsigned key = 1; key <= 2; ++key) {
    uint64_t line = key == 1 ? kKey1 : kKey2;
    Row row;
    row.key_tag = key_tag(line, true);
    for (unsigned j = 0; j < 11; ++j) row.entry[j] = entry(issue_line(key, j), 1 + j % 4, 1);
    model.dram_write(64 * uint64_t(row_index(line, true, 18)), row);
  }
}

// One access of key (1 or 2) and its merge batch in cycle, on both models.
// count is the key's access count after the access.
std::vector<uint64_t> issue_batch(Model& probe, Model& model, unsigned key, unsigned count,
                                  unsigned lost, uint64_t cycle, Verdict* verdict,
                                  unsigned way = 2) {
  uint16_t seq = static_cast<uint16_t>(model.accepted());
  uint8_t idx = static_cast<uint8_t>(way < 2 ? way : key - 1);
  for (Model* m : {&probe, &model}) {
    feed(*m, access_of(key == 1 ? kKey1 : kKey2, key == 1 ? 0x0010 : 0x0020), idx);
    m->on_merge(MergeRecord{idx, seq, 0, true, kMergeDone});
  }
  BatchRecord batch;
  batch.idx = idx;
  batch.acc = static_cast<uint8_t>(count);
  batch.after_merge = true;
  batch.seq = seq;
  batch.cycle = cycle;
  std::vector<uint64_t> lines;
  probe.on_batch(batch, &lines);
  batch.lines = lines;
  batch.lost = lost;
  *verdict = model.on_batch(batch);
  return lines;
}

void test_input_buffer() {
  Model probe, model;
  issue_setup(probe);
  issue_setup(model);

  // One 11-line batch per cycle from cycle 100: the buffer holds 7, 14, 21
  // and 28 lines, then 3 and 7 lines are lost
  const unsigned lost[] = {0, 0, 0, 0, 3, 7};
  Verdict verdict;
  for (unsigned j = 0; j < 6; ++j) {
    std::vector<uint64_t> lines = issue_batch(probe, model, 1, j + 1, lost[j], 100 + j, &verdict);
    check(lines.size() == 11, "batch of 11 lines");
    check_ok(verdict, "batch in cycle " + std::to_string(100 + j) + " loses " +
                          std::to_string(lost[j]));
  }

  // 32 lines from cycle 106 drain to 16 by cycle 110, and 27 by cycle 111
  issue_batch(probe, model, 1, 7, 0, 110, &verdict);
  check_ok(verdict, "batch after four idle cycles loses nothing");
  issue_batch(probe, model, 1, 8, 2, 111, &verdict);
  check_fails(verdict, "loss reported where the buffer has room");
  check(model.pmu(35) == 10, "lines the model finds lost are counted as queue full");
}

void test_queue_full() {
  Model probe, model, twin;
  issue_setup(probe);
  issue_setup(model);
  Model probe2;
  issue_setup(probe2);
  issue_setup(twin);

  // K1 lines enter the queue in cycles 100 to 102, K2 lines in 103 and 104
  // until the queue holds 16, and the rest of K2 is dropped as queue full
  Verdict verdict;
  std::vector<uint64_t> first = issue_batch(probe, model, 1, 1, 0, 100, &verdict);
  std::vector<uint64_t> second = issue_batch(probe, model, 2, 1, 0, 103, &verdict);
  issue_batch(probe2, twin, 1, 1, 0, 100, &verdict);
  issue_batch(probe2, twin, 2, 1, 0, 103, &verdict);
  check(first.size() == 11 && second.size() == 11, "two batches of 11 lines");
  for (unsigned j = 5; j < 11; ++j) {
    uint64_t cycle = j < 8 ? 105 : 106;
    check_ok(model.on_pf(PfRecord{second[j], 0, true, 1, kPfQueueFull, cycle}),
             "K2 line " + std::to_string(j) + " queue full");
  }
  check_ok(model.on_pf(PfRecord{first[0], 0, true, 0, kPfIssued, 107}), "head of K1 issued");
  check(model.pmu(35) == 6 && model.pmu(38) == 1, "queue-full and issue counters");
  check_fails(twin.on_pf(PfRecord{second[6], 0, true, 1, kPfQueueFull, 105}),
              "a queue-full line without its record was enqueued");
  for (unsigned j = 7; j < 11; ++j) {
    twin.on_pf(PfRecord{second[j], 0, true, 1, kPfQueueFull, j < 8 ? 105u : 106u});
  }
  Verdict ahead = twin.on_pf(PfRecord{first[1], 0, true, 0, kPfIssued, 107});
  check(!ahead.ok && ahead.what.find("left ahead of") != std::string::npos,
        "a line issued ahead of the head");
}

void test_issue_flush() {
  Model probe, model, twin;
  issue_setup(probe);
  issue_setup(model);
  Model probe2;
  issue_setup(probe2);
  issue_setup(twin);

  // Lines handled in cycle 100 are queued, the seven handled from cycle 101
  // on are flushed, and the queue drains one line per cycle as flushed
  Verdict verdict;
  std::vector<uint64_t> lines = issue_batch(probe, model, 1, 1, 0, 100, &verdict);
  issue_batch(probe2, twin, 1, 1, 0, 100, &verdict);
  model.set_sampled(true, 101);
  twin.set_sampled(true, 101);
  for (unsigned j = 4; j < 8; ++j) {
    check_ok(model.on_pf(PfRecord{lines[j], 0, true, 0, kPfFlushed, 102}),
             "line " + std::to_string(j) + " handled in sampled mode");
  }
  check_ok(model.on_pf(PfRecord{lines[0], 0, true, 0, kPfFlushed, 102}), "head flushed");
  for (unsigned j = 8; j < 11; ++j) {
    check_ok(model.on_pf(PfRecord{lines[j], 0, true, 0, kPfFlushed, 103}),
             "line " + std::to_string(j) + " flushed");
  }
  check_ok(model.on_pf(PfRecord{lines[1], 0, true, 0, kPfFlushed, 103}), "second head flushed");
  check_fails(model.on_pf(PfRecord{lines[2], 0, true, 0, kPfIssued, 104}),
              "a queued line issued after entry");
  check_ok(model.on_pf(PfRecord{lines[3], 0, true, 0, kPfFlushed, 105}), "last head flushed");
  check_ok(model.finish(), "every line has its outcome");
  check_fails(twin.on_pf(PfRecord{lines[2], 0, true, 0, kPfFlushed, 101}),
              "a line handled before entry is not flushed there");
}

// Five issued lines of one set: the first is replaced, so a later copy of
// it is enqueued while copies of the other four are recent
void test_recent_filter() {
  Model probe, model, twin;
  issue_setup(probe);
  issue_setup(model);
  Model probe2;
  issue_setup(probe2);
  issue_setup(twin);

  Verdict verdict;
  std::vector<uint64_t> first = issue_batch(probe, model, 2, 1, 0, 100, &verdict, 0);
  issue_batch(probe2, twin, 2, 1, 0, 100, &verdict, 0);
  for (unsigned j = 0; j < 5; ++j) {
    check_ok(model.on_pf(PfRecord{first[j], 0, true, 0, kPfIssued, 104 + j}),
             "line " + std::to_string(j) + " issued");
    twin.on_pf(PfRecord{first[j], 0, true, 0, kPfIssued, 104 + j});
  }

  std::vector<uint64_t> second = issue_batch(probe, model, 2, 2, 0, 110, &verdict, 0);
  issue_batch(probe2, twin, 2, 2, 0, 110, &verdict, 0);
  check(second.size() == 11, "second batch of the same 11 lines");
  unsigned replaced = 0;
  for (unsigned j = 0; j < second.size(); ++j) {
    if (second[j] == first[0]) {
      replaced = j;
      continue;
    }
    check_ok(model.on_pf(PfRecord{second[j], 0, true, 1, kPfRecent, 111 + j / 4}),
             "line " + std::to_string(j) + " of the second batch recent");
  }
  check(model.pmu(34) == 10, "ten recent drops");

  for (unsigned j = 0; j < replaced; ++j) {
    twin.on_pf(PfRecord{second[j], 0, true, 1, kPfRecent, 111 + j / 4});
  }
  check_fails(twin.on_pf(PfRecord{first[0], 0, true, 1, kPfRecent, 111 + replaced / 4}),
              "the replaced line reported recent");
  check(twin.divergence().find("expected an enqueue") != std::string::npos,
        "the replaced line was expected to enter the queue");
}

}  // namespace

// =============================================================================
// Translation class
// =============================================================================
void test_xlat_hashes() {
  const uint64_t line = 0x2A5A5C3C3F1ull;

  // Row hash: c sits above n, in bit 3
  check(row_hash(line, true, true) == (row_hash(line, true, false) ^ 0x8u), "row hash class bit 3");
  check(row_hash(line, false) == row_hash(line, false, false), "row hash data class unchanged");

  // Key tag: ~c in bit 0
  check(key_tag(line, true, false) == (key_tag(line, true, true) ^ 1u), "key tag class in bit 0");

  // Filter word of {c, p, n, L}: c is bit 41, folded into word bit 5
  FilterHash data = filter_hash(line, 2, true, false);
  FilterHash xlat = filter_hash(line, 2, true, true);
  check(xlat.word == (data.word ^ 0x20u), "filter word takes the class in bit 5");
  check(xlat.bitpos == data.bitpos, "filter bits leave the class out");

  // PC tag {c, h[15:4], p, n}
  check(pc_tag(0xBEEF, 1, true, true) == (0x8000u | 0xBEEu << 3 | 1u << 1 | 1u), "PC tag with the class");
  check(pc_tag(0xBEEF, 1, true, true) != pc_tag(0xBEEF, 1, true, false), "equal hash and ctx, different tags");
  check(pc_set(0xBEEF) == 0xF, "PC set of a context");

  // MMU event and translation prefetch layouts
  uint64_t bits = uint64_t(1) << 58 | uint64_t(1) << 57 | (line & kLineMask) << 19 | uint64_t(0x1234) << 3 |
                  uint64_t(2) << 1 | 1u;
  MmuEvent ev = MmuEvent::from_bits(bits);
  check(ev.type == kPrefetchHit && ev.late && ev.vpn == (line & kLineMask) && ev.ctx == 0x1234 && ev.part == 2 &&
            ev.ns,
        "MMU event fields");
  XlatPf pf = XlatPf::from_bits(bits & ((uint64_t(1) << 57) - 1));
  check(pf.vpn == ev.vpn && pf.ctx == ev.ctx && pf.bits() == (bits & ((uint64_t(1) << 57) - 1)),
        "translation prefetch is bits 56:0 of the event");
  MmuRecord mmu = MmuRecord::from_bits(uint64_t(1) << 18 | uint64_t(1) << 16 | 0xABCD);
  check(mmu.filtered && !mmu.dropped && mmu.entered && mmu.seq == 0xABCD, "obs_mmu fields");
  ReqView req = ReqView::from_bits(uint64_t(9) << 16 | uint64_t(4) << 13 | uint64_t(5) << 3);
  check(req.skid_count == 9 && req.xlat_inflight == 4 && req.count == 5, "obs_req fields");

  // Records widened at the top
  check(AccRecord::from_bits(uint64_t(1) << 27).xlat, "obs_acc class bit 27");
  check(UpdRecord::from_bits(uint64_t(1) << 21).xlat, "obs_upd class bit 21");
  check(MergeRecord::from_bits(uint64_t(1) << 33).xlat, "obs_merge class bit 33");
  uint32_t words[21] = {};
  words[647 / 32] |= 1u << (647 % 32);
  check(BatchRecord::from_words(words).xlat, "obs_batch class bit 647");
}

Config xlat_config() {
  Config cfg;
  cfg.enable = true;
  cfg.xlat_en = true;
  cfg.part_enable[0] = true;
  cfg.sparsity = 1;
  cfg.decay_shift = 16;
  return cfg;
}

MmuEvent mmu_of(uint64_t vpn, uint8_t type = kDemandMiss, uint16_t ctx = 0x0042) {
  MmuEvent ev;
  ev.type = type;
  ev.vpn = vpn;
  ev.ctx = ctx;
  return ev;
}

// One cycle of the ports as the harness passes them
struct Ports {
  bool      l2       = false;
  unsigned  skid     = 0;
  unsigned  inflight = 0;
  MmuRecord mmu;
  unsigned  degree   = 2 | 2 << 3;
  bool      sampled  = false;
  bool      pf_valid = false;
  bool      pf_ready = false;
  XlatPf    pf;
};

Ports with_mmu(const MmuRecord& mmu) {
  Ports ports;
  ports.mmu = mmu;
  return ports;
}

Ports with_inflight(unsigned inflight, const MmuRecord& mmu = MmuRecord()) {
  Ports ports;
  ports.inflight = inflight;
  ports.mmu = mmu;
  return ports;
}

Ports with_degree(unsigned degree) {
  Ports ports;
  ports.degree = degree;
  return ports;
}

Verdict tick(Model& model, uint64_t cycle, const Ports& ports) {
  CycleView view;
  view.cycle        = cycle;
  view.l2_accepted  = ports.l2;
  view.req.skid_count    = ports.skid;
  view.req.xlat_inflight = ports.inflight;
  view.mmu          = ports.mmu;
  view.degree       = ports.degree;
  view.sampled      = ports.sampled;
  view.mmu_pf_valid = ports.pf_valid;
  view.mmu_pf_ready = ports.pf_ready;
  view.mmu_pf       = ports.pf;
  return model.on_cycle(view);
}

MmuRecord entered(uint16_t seq) {
  MmuRecord record;
  record.entered = true;
  record.seq = seq;
  return record;
}

void test_xlat_intake() {
  // Bypass of an empty buffer in a free cycle
  {
    Model model;
    model.set_config(xlat_config());
    for (uint64_t c = 0; c < 10; ++c) check_ok(tick(model, c, Ports()), "idle cycle");
    check_ok(model.mmu_event(mmu_of(0x100), 10), "handshake in a free cycle");
    check_ok(tick(model, 10, Ports()), "cycle 10");
    check_ok(tick(model, 11, Ports()), "cycle 11");
    Ports seen;
    seen.mmu = entered(0);
    check_ok(tick(model, 12, seen), "entered in its handshake cycle with seq 0");
    check(model.last_mmu_class() == kMmuAccess && model.mmu_in_flight() == 1 && model.pmu(64) == 1,
          "an access in the pipeline");
    AccRecord record;
    record.seq = 0;
    record.xlat = true;
    record.idx = 2 * kPcWays;
    check_ok(model.on_acc(record), "processed as a translation access in PC set 2");
    check(model.pmu(71) == 1 && model.pmu(7) == 0 && model.mmu_in_flight() == 0,
          "counted in XLAT_EV_TRAINED, not EV_TRAINED");
  }

  // Entry missing in a free cycle, and entry in a busy cycle
  {
    Model model;
    model.set_config(xlat_config());
    for (uint64_t c = 0; c < 3; ++c) tick(model, c, Ports());
    model.mmu_event(mmu_of(0x100), 3);
    tick(model, 3, Ports());
    tick(model, 4, Ports());
    check_fails(tick(model, 5, Ports()), "no entry in a free cycle with an event waiting");
  }
  {
    Model model;
    model.set_config(xlat_config());
    Ports busy;
    busy.l2 = true;
    for (uint64_t c = 0; c < 3; ++c) tick(model, c, busy);
    model.mmu_event(mmu_of(0x100), 3);
    tick(model, 3, busy);
    tick(model, 4, busy);
    Ports seen = busy;
    seen.mmu = entered(0);
    check_fails(tick(model, 5, seen), "entry in a cycle with an L2 handshake");
  }
  {
    Model model;
    model.set_config(xlat_config());
    Ports skid;
    skid.skid = 1;
    for (uint64_t c = 0; c < 3; ++c) tick(model, c, skid);
    model.mmu_event(mmu_of(0x100), 3);
    tick(model, 3, skid);
    tick(model, 4, Ports());
    Ports seen;
    seen.mmu = entered(0);
    check_fails(tick(model, 5, seen), "entry with an access in the L2 skid buffer");
  }

  // Burst: eight wait, the ninth is dropped, then one enters per free cycle
  {
    Model model;
    model.set_config(xlat_config());
    Ports busy;
    busy.l2 = true;
    uint64_t c = 0;
    for (; c < 2; ++c) tick(model, c, busy);
    for (unsigned j = 0; j < 9; ++j) {
      check_ok(model.mmu_event(mmu_of(0x200 + j), c), "burst handshake");
      check_ok(tick(model, c, busy), "burst cycle " + std::to_string(c));
      ++c;
    }
    Ports drop = busy;
    drop.mmu.dropped = true;
    check_ok(tick(model, c++, busy), "eighth event queued");
    check_ok(tick(model, c++, drop), "ninth event dropped at a full buffer");
    check(model.pmu(67) == 1 && model.last_mmu_class() == kMmuDropped, "drop counted");
    for (unsigned j = 0; j < 8; ++j) {
      Ports free_cycle;
      if (j >= 2) free_cycle.mmu = entered(uint16_t(j - 2));
      check_ok(tick(model, c++, free_cycle), "drain " + std::to_string(j));
    }
    for (unsigned j = 6; j < 8; ++j) check_ok(tick(model, c++, with_mmu(entered(uint16_t(j)))),
                                               "drain tail");
    check(model.mmu_in_flight() == 8, "eight accesses wait for the PC table");
    check_ok(tick(model, c++, Ports()), "buffer empty");
  }
  {
    Model model;
    model.set_config(xlat_config());
    Ports busy;
    busy.l2 = true;
    uint64_t c = 0;
    for (unsigned j = 0; j < 9; ++j, ++c) {
      model.mmu_event(mmu_of(0x200 + j), c);
      tick(model, c, busy);
    }
    tick(model, c++, busy);
    check_fails(tick(model, c, busy), "ninth event not dropped");
  }
  {
    Model model;
    model.set_config(xlat_config());
    Ports busy;
    busy.l2 = true;
    uint64_t c = 0;
    for (unsigned j = 0; j < 2; ++j, ++c) {
      model.mmu_event(mmu_of(0x200 + j), c);
      tick(model, c, busy);
    }
    Ports drop = busy;
    drop.mmu.dropped = true;
    check_fails(tick(model, c, drop), "drop with room in the buffer");
  }

  // Filtered at the handshake: reserved type, and XLAT_EN as before the edge
  {
    Model model;
    model.set_config(xlat_config());
    tick(model, 0, Ports());
    tick(model, 1, Ports());
    model.mmu_event(mmu_of(0x300, kReserved), 2);
    tick(model, 2, Ports());
    tick(model, 3, Ports());
    Ports filtered;
    filtered.mmu.filtered = true;
    check_ok(tick(model, 4, filtered), "type 3 filtered");
    check(model.pmu(65) == 1, "XLAT_EV_FILT_RESERVED");
    check(model.write_reg(0x004, 0x38 | 1u, 5), "CTRL write clears XLAT_EN in cycle 5");
    model.mmu_event(mmu_of(0x301), 5);
    tick(model, 5, Ports());
    model.mmu_event(mmu_of(0x302), 6);
    tick(model, 6, Ports());
    Ports first;
    first.mmu = entered(0);
    check_ok(tick(model, 7, first), "handshake at the write's edge sees XLAT_EN set");
    check_fails(tick(model, 8, Ports()), "a handshake after it must be filtered");
    check(model.pmu(66) == 0, "not counted when the record disagrees");
  }
  {
    Model model;
    model.set_config(xlat_config());
    tick(model, 0, Ports());
    tick(model, 1, Ports());
    model.mmu_event(mmu_of(0x300, kReserved), 2);
    tick(model, 2, Ports());
    tick(model, 3, Ports());
    check_fails(tick(model, 4, Ports()), "type 3 not reported filtered");
  }

  // Second classification at entry: type 2 is feedback and takes a number
  {
    Model model;
    model.set_config(xlat_config());
    tick(model, 0, Ports());
    tick(model, 1, Ports());
    model.mmu_event(mmu_of(0x400, kUnused), 2);
    tick(model, 2, Ports());
    tick(model, 3, Ports());
    check_ok(tick(model, 4, with_mmu(entered(0))), "feedback enters");
    check(model.last_mmu_class() == kMmuFeedback && model.pmu(68) == 1 && model.accepted() == 1 &&
              model.mmu_in_flight() == 0,
          "type 2 counted in XLAT_EV_FEEDBACK with a number");
    check(model.class_counts(1).unused == 1 && model.class_counts(0).unused == 0, "translation unused count");
    check_fails(tick(model, 5, with_mmu(entered(1))), "entry with nothing waiting");
  }
}

// A translation access with a key issues a predict under the share
void test_xlat_share() {
  auto run = [](unsigned inflight, bool shed, Verdict* verdict) {
    auto model = std::make_unique<Model>();
    model->set_config(xlat_config());
    for (uint64_t c = 0; c < 2; ++c) tick(*model, c, Ports());
    model->mmu_event(mmu_of(0x500), 2);
    for (uint64_t c = 2; c < 4; ++c) tick(*model, c, with_inflight(inflight));
    tick(*model, 4, with_inflight(inflight, entered(0)));
    tick(*model, 5, with_inflight(inflight));
    AccRecord record;
    record.seq = 0;
    record.xlat = true;
    record.idx = 2 * kPcWays;
    record.shed_predict = shed;
    record.cycle = 5;
    *verdict = model->on_acc(record);
    return model;
  };
  Verdict verdict;
  auto full = run(4, true, &verdict);
  check_ok(verdict, "predict shed with 4 translation requests in flight");
  check(full->pmu(4) == 1 && full->pmu_known(79) && full->pmu(79) == 1 && full->pmu_slack(79) == 0,
        "counted in SHED_PREDICT and exactly once in XLAT_SHARE_SHED");
  AccRequests requests;
  check(full->next_requests(&requests) && requests.xlat && requests.share_shed && requests.predict,
        "requests of a translation access");
  run(3, true, &verdict);
  check_fails(verdict, "predict shed with a share entry free");
  run(4, false, &verdict);
  check_fails(verdict, "predict queued past the share");
  auto room = run(0, false, &verdict);
  check_ok(verdict, "predict queued with the share free");
  check(room->pmu(10) == 1, "a translation predict");
  check_fails(tick(*room, 6, with_inflight(5)), "more than 4 translation requests in flight");
}

// Degree table of section 7, through epochs of two MMU events
void test_xlat_degree() {
  Config cfg = xlat_config();
  cfg.epoch_len = 2;
  cfg.degree = 4;
  auto epoch = [](Model& model, uint64_t* c, uint8_t type, uint16_t* seq, unsigned shown, bool sampled) {
    for (unsigned j = 0; j < 2; ++j) {
      model.mmu_event(mmu_of(0x600 + *seq, type), *c);
      Ports ports;
      ports.degree = 4 | shown << 3;
      ports.sampled = sampled;
      tick(model, (*c)++, ports);
      tick(model, (*c)++, ports);
      ports.mmu = entered((*seq)++);
      Verdict v = tick(model, (*c)++, ports);
      if (!v.ok) return v;
    }
    return Verdict::pass();
  };

  // Unused prefetches only: halved in full mode
  Model model;
  model.set_config(cfg);
  uint64_t c = 0;
  uint16_t seq = 0;
  tick(model, c++, with_degree(4 | 4 << 3));
  tick(model, c++, with_degree(4 | 4 << 3));
  check_ok(epoch(model, &c, kUnused, &seq, 4, false), "epoch of two unused translations");
  for (unsigned j = 0; j < 6; ++j) tick(model, c++, with_degree(4 | 2 << 3));
  check(model.xlat_degree() == 2, "translation degree halved to 2");
  check_fails(tick(model, c++, with_degree(4 | 4 << 3)), "degree 4 after the halving");

  // Useful prefetches: doubled, up to METHOD.DEGREE
  Model up;
  up.set_config(cfg);
  c = 0;
  seq = 0;
  tick(up, c++, with_degree(4 | 4 << 3));
  tick(up, c++, with_degree(4 | 4 << 3));
  check_ok(epoch(up, &c, kUnused, &seq, 4, false), "halving epoch");
  for (unsigned j = 0; j < 6; ++j) tick(up, c++, with_degree(4 | 2 << 3));
  check_ok(epoch(up, &c, kPrefetchHit, &seq, 2, false), "epoch of useful translations");
  for (unsigned j = 0; j < 6; ++j) tick(up, c++, with_degree(4 | 4 << 3));
  check(up.xlat_degree() == 4, "translation degree doubled to 4");

  // Sampled mode before and after: unchanged, and set to 1 on the return
  Model stay;
  stay.set_config(cfg);
  c = 0;
  seq = 0;
  Ports sampled;
  sampled.degree = 4 | 4 << 3;
  sampled.sampled = true;
  tick(stay, c++, sampled);
  tick(stay, c++, sampled);
  check_ok(epoch(stay, &c, kUnused, &seq, 4, true), "epoch in sampled mode");
  for (unsigned j = 0; j < 6; ++j) check_ok(tick(stay, c++, sampled), "unchanged in sampled mode");
  check(stay.xlat_degree() == 4, "sampled mode keeps the translation degree");
  check_ok(epoch(stay, &c, kUnused, &seq, 4, true), "second sampled epoch");
  for (unsigned j = 0; j < 6; ++j) tick(stay, c++, with_degree(1 | 1 << 3));
  check(stay.xlat_degree() == 1, "return to full mode sets the translation degree to 1");

  // METHOD write reloads it
  check(stay.write_reg(0x008, 0x4 | 0x4 << 4 | 0x2 << 8 | 0x3 << 12 | 0x2 << 16 | 0x4 << 20, c),
        "METHOD write");
  check(stay.xlat_degree() == 3, "METHOD reloads the translation degree");
}

// Translation prefetch port: payload held, transfers need record 5
void test_xlat_port() {
  Model model;
  model.set_config(xlat_config());
  Ports held;
  held.pf_valid = true;
  held.pf.vpn = 0x777;
  held.pf.ctx = 0x42;
  check_ok(tick(model, 0, held), "presented");
  check_ok(tick(model, 1, held), "held while ready is low");
  Ports changed = held;
  changed.pf.ctx = 0x43;
  check_fails(tick(model, 2, changed), "payload changed before its transfer");

  Model taken;
  taken.set_config(xlat_config());
  Ports transfer = held;
  transfer.pf_ready = true;
  check_ok(tick(taken, 0, transfer), "transfer");
  check(taken.pmu(76) == 1 && taken.xlat_issued().size() == 1, "counted in XLAT_PF_ISSUED");
  check_ok(tick(taken, 1, Ports()), "record 5 may follow");
  check_fails(tick(taken, 2, Ports()), "transfer without a record 5");

  Model stray;
  stray.set_config(xlat_config());
  PfRecord record{0x777, 0, true, 3, kPfIssued, 5};
  record.index = 5;
  record.xlat = true;
  check_fails(stray.on_pf(record), "record 5 for a line the translation queue does not hold");
  record.xlat = false;
  check_fails(stray.on_pf(record), "record 5 of the data class");

  Model reset;
  reset.set_config(xlat_config());
  check_ok(tick(reset, 0, held), "presented before reset");
  CycleView in_reset;
  in_reset.cycle = 1;
  in_reset.in_reset = true;
  check_ok(reset.on_cycle(in_reset), "withdrawn by reset");
  check_ok(tick(reset, 2, Ports()), "nothing presented after reset");
}

// A translation batch handled in cycle 10. BATCH 1 pools position 1 alone,
// which holds entries 0, 4 and 8 of the row.
constexpr uint64_t kXlatKey = 0x5000;

Ports at_degree4(const MmuRecord& mmu = MmuRecord()) {
  Ports ports;
  ports.degree = 4 | 4 << 3;
  ports.mmu = mmu;
  return ports;
}

std::vector<uint64_t> xlat_batch(Model& probe, Model& model, Verdict* verdict) {
  const uint8_t idx = static_cast<uint8_t>(pc_set(0x0042) * kPcWays);
  for (Model* m : {&probe, &model}) {
    Config cfg = xlat_config();
    cfg.batch = 1;
    cfg.degree = 4;
    m->set_config(cfg);
    Row row;
    row.key_tag = key_tag(kXlatKey, true, true);
    for (unsigned j = 0; j < 11; ++j) row.entry[j] = entry(0x700000 + 0x40 * j, 1 + j % 4, 1);
    m->dram_write(64 * uint64_t(row_index(kXlatKey, true, 18, true)), row);

    for (uint64_t c = 0; c < 2; ++c) tick(*m, c, at_degree4());
    m->mmu_event(mmu_of(kXlatKey), 2);
    tick(*m, 2, at_degree4());
    tick(*m, 3, at_degree4());
    tick(*m, 4, at_degree4(entered(0)));
    AccRecord record;
    record.seq = 0;
    record.xlat = true;
    record.idx = idx;
    record.cycle = 5;
    tick(*m, 5, at_degree4());
    m->on_acc(record);
    MergeRecord merge{idx, 0, 0, true, kMergeDone};
    merge.xlat = true;
    m->on_merge(merge);
    for (uint64_t c = 6; c <= 10; ++c) tick(*m, c, at_degree4());
  }
  BatchRecord batch;
  batch.idx = idx;
  batch.acc = 1;
  batch.after_merge = true;
  batch.seq = 0;
  batch.cycle = 10;
  batch.xlat = true;
  std::vector<uint64_t> lines;
  probe.on_batch(batch, &lines);
  batch.lines = lines;
  *verdict = model.on_batch(batch);
  tick(model, 11, at_degree4());
  return lines;
}

PfRecord xlat_left(uint64_t line, uint8_t outcome, uint64_t cycle) {
  PfRecord record{line, 0, true, 0, outcome, cycle};
  record.index = 5;
  record.xlat = true;
  return record;
}

Ports transfer_of(uint64_t line, uint16_t ctx = 0x0042) {
  Ports ports = at_degree4();
  ports.pf_valid = true;
  ports.pf_ready = true;
  ports.pf.vpn = line;
  ports.pf.ctx = ctx;
  return ports;
}

void test_xlat_queue() {
  Verdict verdict;
  Model probe, model;
  std::vector<uint64_t> lines = xlat_batch(probe, model, &verdict);
  check_ok(verdict, "translation batch compared");
  check(lines.size() == 3, "batch of three translation lines");
  if (lines.size() < 3) return;
  for (uint64_t line : lines) {
    check(model.line_in_key_rows(static_cast<uint8_t>(pc_set(0x0042) * kPcWays), line),
          "translation line in the row of its key");
  }
  check_ok(tick(model, 12, transfer_of(lines[0])), "first line taken on mmu_pf");
  check_ok(model.on_pf(xlat_left(lines[0], kPfIssued, 13)), "record 5 reports the transfer");
  check(model.pmu(76) == 1 && model.pmu(72) == 3, "issued and offered translation lines");
  check_ok(tick(model, 13, at_degree4()), "no transfer");
  check_fails(model.on_pf(xlat_left(lines[2], kPfIssued, 14)), "taken without a transfer");

  Model probe2, ctx;
  lines = xlat_batch(probe2, ctx, &verdict);
  tick(ctx, 12, transfer_of(lines[0], 0x0043));
  check_fails(ctx.on_pf(xlat_left(lines[0], kPfIssued, 13)), "transfer with another context identifier");

  Model probe3, order;
  lines = xlat_batch(probe3, order, &verdict);
  tick(order, 12, transfer_of(lines[1]));
  check_fails(order.on_pf(xlat_left(lines[1], kPfIssued, 13)), "taken ahead of an older line");

  Model probe4, stale;
  lines = xlat_batch(probe4, stale, &verdict);
  tick(stale, 12, at_degree4());
  check_fails(stale.on_pf(xlat_left(lines[0], kPfStale, 13)), "stale after 2 of 64 cycles");
  Model probe5, flushed;
  lines = xlat_batch(probe5, flushed, &verdict);
  tick(flushed, 12, at_degree4());
  check_fails(flushed.on_pf(xlat_left(lines[0], kPfFlushed, 13)), "flushed without sampled mode or fence");
  Model probe6, sampled;
  lines = xlat_batch(probe6, sampled, &verdict);
  Ports in_sampled = at_degree4();
  in_sampled.sampled = true;
  tick(sampled, 12, in_sampled);
  check_ok(sampled.on_pf(xlat_left(lines[0], kPfFlushed, 13)), "flushed in a sampled cycle");

  // Queue full counts the translation queue alone
  Model probe7, data_room;
  lines = xlat_batch(probe7, data_room, &verdict);
  PfRecord full{lines[0], 0, true, 0, kPfQueueFull, 11};
  full.index = 0;
  full.xlat = true;
  check_fails(data_room.on_pf(full), "queue full with 3 of 8 translation entries taken");
}

int main() {
  test_hashes();
  test_row_layout();
  test_decay();
  test_training();
  test_vote();
  test_batch_order();
  test_plru();
  test_filter();
  test_intake();
  test_part_off();
  test_lockstep();
  test_lockstep_clean();
  test_special();
  test_acc_record();
  test_shed();
  test_insert_at_training();
  test_sampled();
  test_exit();
  test_trigger_pool();
  test_batch_shed();
  test_slot_take();
  test_invalidate();
  test_partition_rules();
  test_input_buffer();
  test_queue_full();
  test_issue_flush();
  test_recent_filter();
  test_xlat_hashes();
  test_xlat_intake();
  test_xlat_share();
  test_xlat_degree();
  test_xlat_port();
  test_xlat_queue();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
