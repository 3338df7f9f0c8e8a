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

  check(select_batch(stream, now, 2, 2, false) ==
            std::vector<uint64_t>({0x10, 0x05, 0x30, 0x08}),
        "confidence then context, ties by position then line");
  check(select_batch(stream, now, 2, 2, true) ==
            std::vector<uint64_t>({0x08, 0x20, 0x01, 0x10}),
        "context then confidence, ties by position then line");
  check(select_batch(stream, now, 2, 4, false) ==
            std::vector<uint64_t>({0x10, 0x05, 0x30, 0x08, 0x20, 0x01}),
        "whole pool when k x l exceeds it");
  check(select_batch(stream, now, 2, 1, true) == std::vector<uint64_t>({0x08, 0x20}),
        "degree 1 keeps k lines");
  check(select_batch(stream, now, 3, 1, false) == std::vector<uint64_t>({0x40, 0x10, 0x05}),
        "k 3 pools position 3");
  check(select_batch({}, now, 2, 2, false).empty(), "empty stream gives an empty batch");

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

  // Equal position: the higher line is cut
  big.clear();
  for (unsigned j = 0; j < 23; ++j) big.push_back(cand(0x1000 + j, 0, 1 + j % 8, 10 + j, 1));
  big.push_back(cand(0x300, 0, 2, 5, 1));
  big.push_back(cand(0x301, 0, 2, 5, 1));
  cut_stream(big, 0, false);
  has_near = has_far = false;
  for (const Candidate& c : big) {
    has_near |= c.line == 0x300;
    has_far |= c.line == 0x301;
  }
  check(big.size() == 24 && has_near && !has_far, "cut drops the higher line of two ties");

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
  bool ok = true;
  for (unsigned j = 0; j < 9; ++j) {
    Event ev;
    ev.line = 0x4000 + j;
    ev.pc_hash = pcs[j];
    model.event(ev, false, false);
    ok &= model.pmu(12) == allocs[j];
  }
  check(ok, "PC table allocations follow the tree pseudo-LRU");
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
  Event ev;
  ev.line = 0x777;
  ev.pc_hash = 0x0001;
  model.event(ev, false, false);
  check(model.filter_member(0x777, 0, true), "sparsity 1 makes a new key at once");
  check(model.write_reg(0x058, 0x1201), "enable partition 1");
  check(!model.filter_member(0x777, 0, true), "enabling a partition clears the filter");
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
    check_ok(model.event(ev, false, false), "access " + std::to_string(j));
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
  check(!Model::pmu_known(20) && Model::pmu_known(33), "PMU counters the model can know");

  // Sampling processes events 0..255 of every 2048
  Model sampler;
  Config cfg;
  cfg.enable = true;
  cfg.part_enable[0] = true;
  sampler.set_config(cfg);
  ev = Event();
  for (unsigned j = 0; j < 257; ++j) {
    ev.line = j;
    sampler.event(ev, false, true);
    if (j == 255) check(sampler.last_class() == kClassAccess, "event 255 is in the window");
  }
  check(sampler.last_class() == kClassSampled, "event 256 is skipped in sampled mode");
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
  for (uint64_t line : walk) {
    Event ev;
    ev.line = line;
    ev.pc_hash = 0x0010;
    check_ok(model.event(ev, false, false), "walk access");
  }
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
  for (uint64_t line : walk) {
    Event ev;
    ev.line = line;
    ev.pc_hash = 0x0010;
    wrong.event(ev, false, false);
  }
  check_fails(wrong.on_upd(UpdRecord{2, 0, kUpdUnchanged}), "wrong training outcome");
  check_fails(wrong.on_upd(UpdRecord{9, 0, kUpdWritten}), "record of no training");

  check_fails(model.on_upd(UpdRecord{5, 0, kUpdWritten}), "second training of L1 before the first");
  Model fresh;
  fresh.set_config(cfg);
  for (uint64_t line : walk) {
    Event ev;
    ev.line = line;
    ev.pc_hash = 0x0010;
    fresh.event(ev, false, false);
  }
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
  check_ok(fresh.on_batch(batch, &expected), "empty trigger batch at count 2");
  check(expected.empty(), "trigger batch at count 2 is empty");

  // L1 predict hits at age 0: count 4, stream L2 at 1, L3 at 2, batch of k x l = 2
  check_ok(fresh.on_merge(MergeRecord{0, 3, 0, true, kMergeDone}), "merge seq 3 at age 0");
  batch.after_merge = true;
  batch.acc = 4;
  batch.seq = 3;
  batch.lines = {l2, l3};
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 3");

  // Trigger at count 4 after the merge at the same count
  batch.after_merge = false;
  check_ok(fresh.on_batch(batch), "trigger batch seq 3 sees the merge");

  // L2 predict misses and merges at age 1 (count 6): only L1 at 1 survives
  // A hit may merge at age 1 once a later access has passed the PC table
  check_ok(fresh.on_merge(MergeRecord{0, 4, 1, true, kMergeDone}), "hit at age 1");
  batch.after_merge = true;
  batch.acc = 6;
  batch.seq = 4;
  batch.lines = {l1};
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 4");
  check(expected == std::vector<uint64_t>({l1}), "merge batch seq 4 expected lines");
  check_ok(fresh.on_merge(MergeRecord{0, 5, 0, true, kMergeDone}), "merge seq 5 at age 0");
  batch.after_merge = true;
  batch.acc = 6;
  batch.seq = 5;
  batch.lines = {l1, l2};
  check_ok(fresh.on_batch(batch, &expected), "merge batch seq 5");
  check(expected == std::vector<uint64_t>({l1, l2}), "merge batch seq 5 expected lines");

  // Issue: L2 and L3 of seq 3 issue, the trigger batch copies are recent
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 3, kPfIssued}), "L2 issued");
  check_ok(fresh.on_pf(PfRecord{l3, 0, true, 3, kPfIssued}), "L3 issued after L2");
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 3, kPfRecent}), "L2 of the trigger batch recent");
  check_ok(fresh.on_pf(PfRecord{l3, 0, true, 3, kPfRecent}), "L3 of the trigger batch recent");
  check_ok(fresh.on_pf(PfRecord{l1, 0, true, 5, kPfRecent}), "L1 of seq 5 recent behind seq 4");
  check_ok(fresh.on_pf(PfRecord{l2, 0, true, 5, kPfRecent}), "L2 of seq 5 is recent");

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
  for (uint64_t line : walk) {
    Event ev;
    ev.line = line;
    ev.pc_hash = 0x0010;
    model.event(ev, false, false);
  }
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
  check_ok(model.on_batch(batch), "trigger at count 2");

  // Trigger at count 4 pooled before the merge at count 4: empty
  batch.acc = 4;
  batch.seq = 3;
  check_ok(model.on_batch(batch), "trigger seq 3 pooled before the merge");

  check_ok(model.on_merge(MergeRecord{0, 3, 0, true, kMergeDone}), "merge seq 3");
  batch.after_merge = true;
  batch.lines = {l2, l3};
  check_ok(model.on_batch(batch), "merge batch seq 3");

  // L2 row merges at age 1 (count 6): L3 has passed, L1 lands at position 1
  check_ok(model.on_merge(MergeRecord{0, 4, 1, false, kMergeDone}), "merge seq 4 at age 1");
  batch.acc = 6;
  batch.seq = 4;
  batch.lines = {l1};
  check_ok(model.on_batch(batch), "merge batch seq 4 holds L1 only");

  // L3 row at age 0: L1 gains context 2, L2 enters at position 2
  check_ok(model.on_merge(MergeRecord{0, 5, 0, true, kMergeDone}), "merge seq 5");
  batch.seq = 5;
  batch.lines = {l1, l2};
  check_ok(model.on_batch(batch), "merge batch seq 5");
  batch.after_merge = false;
  check_ok(model.on_batch(batch), "trigger batch seq 5 at count 6");

  check_ok(model.on_pf(PfRecord{l2, 0, true, 3, kPfIssued}), "L2 issued");
  check_ok(model.on_pf(PfRecord{l3, 0, true, 3, kPfIssued}), "L3 issued");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 4, kPfIssued}), "L1 issued");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 5, kPfRecent}), "L1 of seq 5 recent");
  check_ok(model.on_pf(PfRecord{l2, 0, true, 5, kPfRecent}), "L2 of seq 5 recent");
  check_ok(model.on_pf(PfRecord{l1, 0, true, 5, kPfRecent}), "L1 of trigger seq 5 recent");
  check_ok(model.on_pf(PfRecord{l2, 0, true, 5, kPfRecent}), "L2 of trigger seq 5 recent");
  check_ok(model.finish(), "nothing outstanding at the end");
  check(model.divergence().empty(), "no divergence in the clean run");
  check(model.pmu(32) == 6 && model.pmu(33) == 7 && model.pmu(34) == 4 && model.pmu(38) == 3,
        "batch and prefetch counters");

  // A merge of a key that left its list of 8 is stale
  Model stale;
  stale.set_config(cfg);
  for (unsigned j = 0; j < 10; ++j) {
    Event ev;
    ev.line = 0x8000 + (j << 12);
    ev.pc_hash = 0x0020;
    stale.event(ev, false, false);
  }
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
  for (uint64_t line : lines) {
    Event ev;
    ev.line = line;
    ev.pc_hash = 0x0010;
    model->event(ev, false, false);
  }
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
    Event ev;
    ev.line = l1;
    ev.pc_hash = 0x0010;
    model->event(ev, false, false);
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
    check(!model->filter_member(l1, 0, true), "invalidate completion clears the filter");
    check_fails(model->on_upd(UpdRecord{2, 0, kUpdWritten}), "record of a fenced training");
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
}

}  // namespace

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
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
