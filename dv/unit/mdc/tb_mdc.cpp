// =============================================================================
// tb_mdc.cpp : wry_mdc unit test against a flat reference store
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_mdc.h"
#include "verilated.h"

// =============================================================================
// Row helpers (layout of the interface specification, section 4.4)
// =============================================================================
static constexpr int ROW_WORDS   = 16;
static constexpr int ENTRY_BITS  = 44;
static constexpr int LINE_BITS   = 38;
static constexpr int GEN_BITS    = 20;
static constexpr int KEY_TAG_LSB = 484;
static constexpr int EPOCH_LSB   = 504;
static constexpr int NUM_WAYS    = 8;
#ifdef WRY_SIZE_LAYOUT
static constexpr int NUM_SETS    = 16;
static constexpr unsigned PC_ENTRIES     = 16;
static constexpr unsigned NUM_MSHR       = 4;
static constexpr unsigned NUM_WB_ENTRIES = 2;
#else
static constexpr int NUM_SETS    = 128;
static constexpr unsigned PC_ENTRIES     = 64;
static constexpr unsigned NUM_MSHR       = 16;
static constexpr unsigned NUM_WB_ENTRIES = 8;
#endif
static constexpr uint64_t XLAT_AGE       = 32;
static constexpr unsigned MDPF_MIN_FREE  = NUM_MSHR / 4;

// PMU increment bits, wry_pmu_mdc_t from its last field up
enum PmuBit {
    PMU_WB_DISCARD = 0,
    PMU_FENCED_DISCARD,
    PMU_DATA_ACCESS,
    PMU_WRITEBACK,
    PMU_FILL,
    PMU_MDPF_DROP,
    PMU_MDPF_MISS,
    PMU_MDPF_HIT,
    PMU_TRAIN_MISS,
    PMU_TRAIN_HIT,
    PMU_PREDICT_MISS,
    PMU_PREDICT_HIT,
    PMU_BITS
};

typedef std::array<uint32_t, ROW_WORDS> Row;

static uint64_t get_bits(const Row &r, int lo, int w) {
    uint64_t v = 0;
    for (int i = 0; i < w; i++) {
        int b = lo + i;
        v |= (uint64_t)((r[b / 32] >> (b % 32)) & 1u) << i;
    }
    return v;
}

static void set_bits(Row &r, int lo, int w, uint64_t v) {
    for (int i = 0; i < w; i++) {
        int b = lo + i;
        uint32_t m = 1u << (b % 32);
        if ((v >> i) & 1u) r[b / 32] |= m;
        else r[b / 32] &= ~m;
    }
}

static uint64_t entry_line(const Row &r, int j) { return get_bits(r, ENTRY_BITS * j, LINE_BITS); }
static unsigned entry_conf(const Row &r, int j) { return (unsigned)get_bits(r, ENTRY_BITS * j + 41, 3); }
static unsigned row_tag(const Row &r) { return (unsigned)get_bits(r, KEY_TAG_LSB, 20); }
static unsigned row_epoch(const Row &r) { return (unsigned)get_bits(r, EPOCH_LSB, 4); }

static bool row_live(const Row &r) {
    for (int j = 0; j < 11; j++) {
        if (entry_conf(r, j) != 0) return true;
    }
    return false;
}

// A member key's training is discarded on a row it does not own
static bool member_discard(const Row &r, bool new_key, unsigned tag) {
    return !new_key && (row_tag(r) != tag || !row_live(r));
}

// Confidences halve once per elapsed epoch, to zero from three on
static Row decay(const Row &r, unsigned epoch) {
    Row d = r;
    unsigned elapsed = (epoch - row_epoch(r)) & 15u;
    unsigned shift = elapsed > 3 ? 3 : elapsed;
    for (int j = 0; j < 11; j++) set_bits(d, ENTRY_BITS * j + 41, 3, entry_conf(r, j) >> shift);
    return d;
}

static Row wide_to_row(const VlWide<ROW_WORDS> &w) {
    Row r;
    for (int i = 0; i < ROW_WORDS; i++) r[i] = w[i];
    return r;
}

static void row_to_wide(const Row &r, VlWide<ROW_WORDS> &w) {
    for (int i = 0; i < ROW_WORDS; i++) w[i] = r[i];
}

static std::string row_str(const Row &r) {
    char buf[160];
    snprintf(buf, sizeof buf, "cnt=%llu seq=%llu tag=%05x ep=%u c0=%u",
             (unsigned long long)entry_line(r, 0), (unsigned long long)entry_line(r, 1), row_tag(r),
             row_epoch(r), entry_conf(r, 0));
    return buf;
}

// =============================================================================
// Stand-in training rule: a counter in entry 0, the seq in entry 1
// =============================================================================
enum Outcome { CHANGED = 0, UNCHANGED = 1, DISCARDED = 2 };

static Outcome train_outcome(unsigned seq) {
    if (seq % 9 == 4) return UNCHANGED;
    if (seq % 13 == 7) return DISCARDED;
    return CHANGED;
}

static Row train_apply(const Row &r, unsigned seq, unsigned epoch, unsigned tag, uint64_t succ) {
    Row n = r;
    uint64_t count = (entry_line(r, 0) + 1) & ((1ull << LINE_BITS) - 1);
    set_bits(n, 0, LINE_BITS, count);
    set_bits(n, 41, 3, 1 + count % 7);
    set_bits(n, ENTRY_BITS, LINE_BITS, seq);
    set_bits(n, ENTRY_BITS + 41, 3, 1 + seq % 7);
    set_bits(n, 2 * ENTRY_BITS, LINE_BITS, succ);
    set_bits(n, 2 * ENTRY_BITS + 41, 3, 3);
    set_bits(n, KEY_TAG_LSB, 20, tag);
    set_bits(n, EPOCH_LSB, 4, epoch);
    return n;
}

// =============================================================================
// Test environment
// =============================================================================
enum Op { OP_PREDICT = 0, OP_TRAIN = 1, OP_MDPF = 2 };

struct Stim {
    int op;
    unsigned part;
    unsigned row;
    unsigned tag;
    unsigned epoch;
    int gap;
    int new_key = -1;
    unsigned ev = 0;
};

struct Knobs {
    int mem_lat_min = 40;
    int mem_lat_max = 400;
    int fill_req_ready_pct = 80;
    int fill_rsp_ready_hold = 0;
    int wb_req_ready_pct = 80;
    int pred_ready_pct = 90;
    int upd_ready_pct = 85;
    int upd_lat = 5;
    bool wb_block = false;
    bool sampled = false;
};

struct PredExp {
    Row row;
    bool tag_ok;
    bool live;
    unsigned part;
    unsigned pc_idx;
    uint32_t pc_gen;
    bool fence_ok;
    bool xlat;
};

struct UpdRec {
    unsigned slot;
    unsigned seq;
    unsigned key;
    bool xlat;
    Outcome out;
    Row result;
    uint64_t out_cycle;
    bool presented;
};

struct FillPend {
    uint64_t due;
    unsigned id;
    unsigned part;
    unsigned row;
};

struct WbPend {
    uint64_t due;
    unsigned id;
};

static unsigned key_of(unsigned part, unsigned row) { return (part << 18) | row; }

static unsigned default_tag(unsigned part, unsigned row) { return (row * 2654435761u ^ part * 97u) & 0xfffffu; }

static Row initial_row(unsigned part, unsigned row) {
    Row r{};
    std::mt19937 g(key_of(part, row) * 7919u + 13u);
    for (int i = 0; i < ROW_WORDS; i++) r[i] = g();
    set_bits(r, 0, LINE_BITS, 0);
    set_bits(r, KEY_TAG_LSB, 20, default_tag(part, row));
    set_bits(r, EPOCH_LSB, 4, 0);
    set_bits(r, 508, 4, 0);
    return r;
}

class Env {
  public:
    std::unique_ptr<VerilatedContext> ctx;
    std::unique_ptr<Vtb_mdc> dut;
    std::mt19937 rng;
    Knobs k;
    uint64_t cycle = 0;
    int errors = 0;
    int assert_count = 0;
    std::string name;

    // Reference
    std::map<unsigned, Row> ref;
    std::map<unsigned, std::vector<Row>> versions;
    std::map<unsigned, size_t> written_ver;
    std::map<unsigned, PredExp> pred_exp;
    std::map<unsigned, Row> train_before;
    std::map<unsigned, unsigned> train_key;
    std::map<unsigned, bool> train_tag_discard;
    std::set<unsigned> empty_keys;
    unsigned trains_settled = 0;
    std::map<unsigned, std::pair<unsigned, uint64_t>> train_cmd;
    unsigned seq = 1;
    unsigned preds_out = 0;
    unsigned trains_out = 0;
    uint64_t last_progress = 0;
    std::map<unsigned, uint64_t> accept_cycle;
    std::vector<uint64_t> hit_latency;

    // Memory model
    std::map<unsigned, Row> mem;
    std::deque<FillPend> fills;
    std::vector<WbPend> wbs;
    std::map<unsigned, unsigned> rd_out;
    std::map<unsigned, unsigned> wr_out;
    std::map<unsigned, unsigned> wr_id_key;
    bool fill_rsp_active = false;
    FillPend fill_rsp_cur{};
    bool fill_err_next = false;
    unsigned fills_seen = 0;
    unsigned writes_seen = 0;

    // Stand-in row update
    std::vector<UpdRec> upd_hist;
    std::deque<size_t> upd_pipe;
    uint64_t upd_last_out = 0;

    // Driver
    std::deque<Stim> stim;
    bool stim_active = false;
    Stim cur{};
    int gap_left = 0;
    std::deque<std::pair<unsigned, unsigned>> mdpf_q;
    bool mdpf_active = false;
    std::pair<unsigned, unsigned> mdpf_cur{};
    bool mdpf_xlat = false;

    // Translation requests, numbered apart from data requests
    std::deque<Stim> xstim;
    bool xstim_active = false;
    Stim xcur{};
    int xgap_left = 0;
    unsigned xseq = 50000;
    unsigned xlat_limit = 4;
    uint64_t xlat_in = 0;
    uint64_t gens_checked = 0;
    uint32_t gen_bits_seen = 0;
    uint64_t xlat_done = 0;
    uint64_t xreq_taken = 0;
    std::map<unsigned, int> engine_rows;
    uint64_t xreq_missed = 0;
    std::vector<uint64_t> xreq_take_cycles;
    std::vector<uint64_t> xdone_cycles;
    std::vector<uint64_t> xpred_cycles;
    std::vector<uint64_t> xres_cycles;
    std::vector<uint64_t> xmdpf_cycles;

    // Event order of both classes. With the order model on, a data head
    // waits while a translation request of its row with a lower event number
    // is still to be admitted, as the PC table reports on req_wait_i.
    bool order_model = false;
    std::map<unsigned, unsigned> last_ev;
    uint64_t data_held = 0;
    uint64_t xlat_in_place = 0;

    // Translation head age, as the PC table reports it on xreq_first_i.
    // xwait_free counts the cycles of the head with room, a free row and no
    // older data request of its row still to be admitted.
    bool age_model = false;
    uint64_t xage = 0;
    uint64_t xwait_free = 0;
    uint64_t xwait_free_max = 0;
    uint64_t xlat_aged = 0;
    uint64_t xlat_aged_held = 0;
    uint64_t xtake_age = 0;
    uint64_t data_run = 0;
    uint64_t data_run_max = 0;

    // Watched translation row. It counts as busy while the memory model has
    // its fill outstanding or the stand-in update holds a training of it.
    unsigned watch_key = ~0u;
    uint64_t watch_held = 0;
    uint64_t watch_data = 0;
    uint64_t watch_wait = 0;
    std::map<unsigned, uint64_t> result_cycle;

    // Results waiting for their array write, for the yield checks
    struct PendWrite {
        unsigned slot;
        bool xlat;
        uint64_t presented;
        int read_run;
        bool behind_held;
    };
    std::deque<PendWrite> pend_writes;
    std::vector<std::pair<uint64_t, uint64_t>> xwrite_delays;
    std::vector<std::pair<uint64_t, uint64_t>> dwrite_delays;
    unsigned fence = 0;
    unsigned drop = 0;
    bool walk_pulse = false;
    unsigned walk_kind = 0;
    unsigned walk_part = 0;
    unsigned probe_set = 0;
    unsigned walk_done_count = 0;
    std::array<unsigned, PMU_BITS> pmu{};

    Env(const std::string &n, uint32_t seed, const Knobs &kn) : rng(seed), k(kn), name(n) {
        ctx = std::make_unique<VerilatedContext>();
        ctx->randReset(2);
        ctx->randSeed((int)seed);
        ctx->fatalOnError(false);
        ctx->errorLimit(1000000);
        dut = std::make_unique<Vtb_mdc>(ctx.get());
        reset();
    }

    int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
    bool pct(int p) { return rnd(0, 99) < p; }

    void fail(const char *fmt, const std::string &detail) {
        if (errors < 10) printf("  [%s] cycle %llu: %s %s\n", name.c_str(), (unsigned long long)cycle, fmt, detail.c_str());
        errors++;
    }

    Row &ref_row(unsigned key) {
        auto it = ref.find(key);
        if (it == ref.end()) {
            Row r = initial_row(key >> 18, key & 0x3ffff);
            if (empty_keys.count(key)) {
                for (int j = 0; j < 11; j++) set_bits(r, ENTRY_BITS * j + 41, 3, 0);
            }
            ref[key] = r;
            versions[key].push_back(r);
            mem[key] = r;
            return ref[key];
        }
        return it->second;
    }

    void reset() {
        dut->clk_i = 0;
        dut->rst_ni = 0;
        dut->eval();
        for (int i = 0; i < 4; i++) { dut->clk_i = !dut->clk_i; dut->eval(); }
        dut->rst_ni = 1;
        dut->eval();
    }

    // -------------------------------------------------------------------------
    // Drive inputs for the cycle before the rising edge
    // -------------------------------------------------------------------------
    void drive() {
        Vtb_mdc &d = *dut;
        d.fence_i = fence;
        d.drop_i = drop;
        d.ls_allow_i = k.sampled;

        if (!stim_active && !stim.empty()) {
            cur = stim.front();
            stim.pop_front();
            stim_active = true;
            gap_left = cur.gap;
        }
        bool present = stim_active && gap_left == 0;
        d.req_valid_i = present;
        d.req_op_i = present ? cur.op : 0;
        d.req_part_i = cur.part;
        d.req_row_i = cur.row;
        d.req_key_tag_i = cur.tag;
        d.req_new_key_i = cur.new_key >= 0 ? cur.new_key : (seq % 5) == 0;
        d.req_epoch_i = cur.epoch;
        d.req_seq_i = seq & 0xffff;
        d.req_pc_idx_i = seq % PC_ENTRIES;
        d.req_pc_gen_i = pc_gen_of(seq);
        d.req_succ_i = ((uint64_t)seq * 0x9e3779b1ull) & ((1ull << LINE_BITS) - 1);
        d.req_wait_i = present && order_model && older_xlat_queued(cur);

        if (!xstim_active && !xstim.empty() && xlat_in - xlat_done < xlat_limit) {
            xcur = xstim.front();
            xstim.pop_front();
            xstim_active = true;
            xgap_left = xcur.gap;
        }
        bool xpresent = xstim_active && xgap_left == 0;
        d.xreq_valid_i = xpresent;
        d.xreq_op_i = xpresent ? xcur.op : 0;
        d.xreq_part_i = xcur.part;
        d.xreq_row_i = xcur.row;
        d.xreq_key_tag_i = xcur.tag;
        d.xreq_new_key_i = xcur.new_key >= 0 ? xcur.new_key : (xseq % 5) == 0;
        d.xreq_epoch_i = xcur.epoch;
        d.xreq_seq_i = xseq & 0xffff;
        d.xreq_pc_idx_i = xseq % PC_ENTRIES;
        d.xreq_pc_gen_i = pc_gen_of(xseq ^ 0x5a5a5);
        d.xreq_succ_i = ((uint64_t)xseq * 0x9e3779b1ull) & ((1ull << LINE_BITS) - 1);
        d.xreq_first_i = xpresent && age_model && xage >= XLAT_AGE && !older_data_queued(xcur);

        if (!mdpf_active && !mdpf_q.empty()) {
            mdpf_cur = mdpf_q.front();
            mdpf_q.pop_front();
            mdpf_active = true;
        }
        d.mdpf_valid_i = mdpf_active;
        d.mdpf_part_i = mdpf_cur.first;
        d.mdpf_row_i = mdpf_cur.second;
        d.mdpf_seq_i = 0;
        d.mdpf_xlat_i = mdpf_xlat;

        d.pred_ready_i = pct(k.pred_ready_pct);
        d.upd_ready_i = pct(k.upd_ready_pct);
        d.fill_req_ready_i = pct(k.fill_req_ready_pct);
        d.wb_req_ready_i = k.wb_block ? 0 : pct(k.wb_req_ready_pct);

        // Stand-in update result, one per cycle in order
        d.upd_res_valid_i = 0;
        if (!upd_pipe.empty()) {
            UpdRec &u = upd_hist[upd_pipe.front()];
            if (u.out_cycle <= cycle) {
                u.presented = true;
                u.out_cycle = cycle;
                d.upd_res_valid_i = 1;
                d.upd_res_slot_i = u.slot;
                d.upd_res_xlat_i = u.xlat;
                engine_rows[u.key]--;
                result_cycle[u.key] = cycle;
                if (u.xlat) xres_cycles.push_back(cycle);
                // A data training in sampled mode may be written around the array
                if (u.out == CHANGED && (u.xlat || !k.sampled)) pend_writes.push_back(PendWrite{u.slot, u.xlat, cycle, 0, (bool)d.res_held_o});
                d.upd_res_outcome_i = u.out;
                row_to_wide(u.result, d.upd_res_row_i);
                upd_pipe.pop_front();
                upd_last_out = cycle;
            }
        }

        // Fill responses in due order
        if (!fill_rsp_active) {
            for (auto it = fills.begin(); it != fills.end(); ++it) {
                if (it->due <= cycle) {
                    fill_rsp_cur = *it;
                    fills.erase(it);
                    fill_rsp_active = true;
                    break;
                }
            }
        }
        d.fill_rsp_valid_i = fill_rsp_active;
        if (fill_rsp_active) {
            unsigned key = key_of(fill_rsp_cur.part, fill_rsp_cur.row);
            d.fill_rsp_id_i = fill_rsp_cur.id;
            d.fill_rsp_err_i = fill_err_next;
            row_to_wide(mem[key], d.fill_rsp_row_i);
        }

        // Write responses, one per cycle
        d.wb_rsp_valid_i = 0;
        for (size_t i = 0; i < wbs.size(); i++) {
            if (wbs[i].due <= cycle) {
                d.wb_rsp_valid_i = 1;
                d.wb_rsp_id_i = wbs[i].id;
                d.wb_rsp_err_i = 0;
                unsigned key = wr_id_key[wbs[i].id];
                wr_out[key]--;
                wbs.erase(wbs.begin() + (long)i);
                break;
            }
        }

        d.walk_valid_i = walk_pulse;
        d.walk_kind_i = walk_kind;
        d.walk_part_i = walk_part;
        d.probe_set_i = probe_set;
        walk_pulse = false;
    }

    // -------------------------------------------------------------------------
    // Sample handshakes at the rising edge
    // -------------------------------------------------------------------------
    // Reference effect of a request at its handshake, in admission order
    // Generation of the PC entry carried by a request. Every bit of it is
    // set in some requests, so a bit lost on the way back is seen.
    static uint32_t pc_gen_of(uint64_t n) {
        return uint32_t((n * 0x9e3779b97f4a7c15ull) >> 44) & ((1u << GEN_BITS) - 1);
    }

    void accept(const Stim &c, unsigned s, bool new_key, uint64_t succ, unsigned pc_idx, uint32_t pc_gen, bool xlat) {
        unsigned key = key_of(c.part, c.row);
        Row &r = ref_row(key);
        bool fenced = (fence >> c.part) & 1;
        if (c.op == OP_PREDICT) {
            PredExp e;
            e.row = decay(r, c.epoch);
            e.tag_ok = row_tag(r) == c.tag;
            e.live = row_live(r);
            e.part = c.part;
            e.pc_idx = pc_idx;
            e.pc_gen = pc_gen;
            e.fence_ok = fenced;
            e.xlat = xlat;
            if (!fenced) pred_exp[s] = e;
            if (!fenced) preds_out++;
            accept_cycle[s] = cycle;
        } else if (!fenced) {
            bool discard = member_discard(r, new_key, c.tag);
            train_before[s] = r;
            train_key[s] = key;
            train_tag_discard[s] = discard;
            trains_out++;
            if (!discard && train_outcome(s) == CHANGED) {
                r = train_apply(r, s, c.epoch, c.tag, succ);
                versions[key].push_back(r);
            }
        }
    }

    bool older_xlat_queued(const Stim &c) {
        unsigned key = key_of(c.part, c.row);
        if (xstim_active && key_of(xcur.part, xcur.row) == key && xcur.ev < c.ev) return true;
        for (const Stim &x : xstim) {
            if (key_of(x.part, x.row) == key && x.ev < c.ev) return true;
        }
        return false;
    }

    bool older_data_queued(const Stim &c) {
        unsigned key = key_of(c.part, c.row);
        if (stim_active && key_of(cur.part, cur.row) == key && cur.ev < c.ev) return true;
        for (const Stim &x : stim) {
            if (key_of(x.part, x.row) == key && x.ev < c.ev) return true;
        }
        return false;
    }

    // Requests of one row must be admitted in event order
    void check_event_order(const Stim &c, const char *cls) {
        if (c.ev == 0) return;
        unsigned key = key_of(c.part, c.row);
        auto it = last_ev.find(key);
        if (it != last_ev.end() && it->second > c.ev)
            fail("request admitted after a younger request of its row", std::string(cls) + " event " + std::to_string(c.ev) + " after " + std::to_string(it->second));
        last_ev[key] = c.ev;
    }

    void sample() {
        Vtb_mdc &d = *dut;

        // Admission order and the row check of translation requests
        bool xtake = d.xreq_valid_i && d.xreq_ready_o;
        if (xtake && d.req_valid_i && !d.req_wait_i && !d.xreq_first_i) fail("translation request admitted while the data queue held a request", std::to_string(xseq & 0xffff));
        if (d.req_valid_i && d.req_ready_o && d.req_wait_i) fail("data request admitted while it waits for a translation request", std::to_string(seq & 0xffff));
        if (d.req_valid_i && d.req_ready_o && d.xreq_first_i && !d.xrow_busy_o) fail("data request admitted past an aged translation head with a free row", std::to_string(seq & 0xffff));
        if (d.req_valid_i && !d.req_wait_i && d.admit_free_o && !d.req_ready_o && !xtake) fail("data head held in a cycle with no translation request taken", std::to_string(seq & 0xffff));
        if (d.xreq_valid_i && d.xreq_first_i && key_of(xcur.part, xcur.row) == watch_key &&
            (rd_out[watch_key] > 0 || engine_rows[watch_key] > 0)) {
            if (d.req_valid_i && !d.req_wait_i && d.admit_free_o && !d.req_ready_o) watch_held++;
            if (d.req_valid_i && d.req_ready_o) watch_data++;
            if (d.req_valid_i && d.req_wait_i) watch_wait++;
        }
        if (d.req_valid_i && d.req_wait_i) data_held++;
        if (d.xreq_valid_i) {
            bool older_data = older_data_queued(xcur);
            if (age_model && xage >= XLAT_AGE && older_data) xlat_aged_held++;
            if (xtake) {
                if (d.req_valid_i && !d.req_wait_i) xlat_aged++;
                xtake_age = xage;
                xage = 0;
                xwait_free = 0;
            } else {
                xage++;
                if (d.admit_free_o && !d.xrow_busy_o && !older_data) xwait_free++;
                if (xwait_free > xwait_free_max) xwait_free_max = xwait_free;
            }
        }
        data_run = d.req_valid_i ? data_run + 1 : 0;
        if (data_run > data_run_max) data_run_max = data_run;
        if (xtake && d.req_valid_i) xlat_in_place++;
        if (xtake && d.req_valid_i && d.req_ready_o) fail("two requests admitted in one cycle", "");
        if (xtake && engine_rows[key_of(xcur.part, xcur.row)] > 0)
            fail("translation request admitted while a training of its row is in the update engine", std::to_string(xseq & 0xffff));

        if (d.req_valid_i && d.req_ready_o) {
            check_event_order(cur, "data");
            uint64_t succ = ((uint64_t)seq * 0x9e3779b1ull) & ((1ull << LINE_BITS) - 1);
            accept(cur, seq & 0xffff, d.req_new_key_i, succ, seq % PC_ENTRIES, pc_gen_of(seq), false);
            seq++;
            stim_active = false;
            last_progress = cycle;
        } else if (stim_active && gap_left > 0) {
            gap_left--;
        }

        if (xtake) {
            check_event_order(xcur, "translation");
            uint64_t succ = ((uint64_t)xseq * 0x9e3779b1ull) & ((1ull << LINE_BITS) - 1);
            accept(xcur, xseq & 0xffff, d.xreq_new_key_i, succ, xseq % PC_ENTRIES, pc_gen_of(xseq ^ 0x5a5a5), true);
            xseq++;
            xstim_active = false;
            xlat_in++;
            xreq_taken++;
            xreq_take_cycles.push_back(cycle);
            last_progress = cycle;
        } else if (xstim_active && xgap_left > 0) {
            xgap_left--;
        }
        if (d.xreq_valid_i && !xtake && (!d.req_valid_i || d.req_wait_i || d.xreq_first_i) && d.admit_free_o && !d.xrow_busy_o)
            xreq_missed++;
        if (d.mdpf_valid_i && d.mdpf_ready_o && mdpf_xlat) {
            xlat_in++;
            xmdpf_cycles.push_back(cycle);
        }

        // Completion count of translation requests
        if (d.xlat_done_o) {
            xlat_done += d.xlat_done_o;
            for (unsigned i = 0; i < d.xlat_done_o; i++) xdone_cycles.push_back(cycle);
            last_progress = cycle;
        }
        if (xlat_done > xlat_in) fail("more translation requests completed than admitted", std::to_string(xlat_done) + " of " + std::to_string(xlat_in));

        // Data-array port: a pending write of a changed result is taken in
        // order, and only a translation write may wait behind data reads,
        // for at most two cycles in a row. A result that arrives while
        // another is held is held for its first cycle, whatever its class.
        if (d.array_write_o && !pend_writes.empty() && pend_writes.front().slot == d.array_slot_o) {
            PendWrite &w = pend_writes.front();
            (w.xlat ? xwrite_delays : dwrite_delays).push_back({w.presented, cycle});
            pend_writes.pop_front();
        }
        if (d.array_read_o && !pend_writes.empty()) {
            PendWrite &w = pend_writes.front();
            if (!w.xlat && !(w.behind_held && w.presented == cycle))
                fail("data result write yielded to a read", std::to_string(w.slot));
            if (++w.read_run > 2) fail("translation write yielded more than two cycles", std::to_string(w.slot));
        }

        if (d.mdpf_valid_i && d.mdpf_ready_o) {
            ref_row(key_of(mdpf_cur.first, mdpf_cur.second));
            mdpf_active = false;
        }

        if (d.pred_valid_o && d.pred_ready_i) {
            unsigned s = d.pred_seq_o;
            auto it = pred_exp.find(s);
            if (it == pred_exp.end()) {
                fail("unexpected predict response seq", std::to_string(s));
            } else {
                const PredExp &e = it->second;
                // The row of a tag miss, and the empty entries of a row, are
                // not read by wry_combine, so they are not compared.
                Row got = wide_to_row(d.pred_row_o);
                bool row_ok = !e.tag_ok || (e.live ? got == e.row : !row_live(got) && row_tag(got) == row_tag(e.row));
                if (!row_ok) fail("predict row mismatch", "seq " + std::to_string(s) + " got " + row_str(got) + " exp " + row_str(e.row));
                if ((bool)d.pred_tag_ok_o != e.tag_ok) fail("predict tag_ok mismatch", std::to_string(s));
                if (d.pred_part_o != e.part || d.pred_pc_idx_o != e.pc_idx || (bool)d.pred_xlat_o != e.xlat)
                    fail("predict header mismatch", std::to_string(s));
                if (d.pred_pc_gen_o != e.pc_gen) {
                    fail("predict generation mismatch", "seq " + std::to_string(s) + " got " + std::to_string(d.pred_pc_gen_o) +
                         " exp " + std::to_string(e.pc_gen));
                } else {
                    gens_checked++;
                    gen_bits_seen |= e.pc_gen;
                }
                if (d.pred_hit_o) hit_latency.push_back(cycle - accept_cycle[s]);
                if (d.pred_xlat_o) xpred_cycles.push_back(cycle);
                pred_exp.erase(it);
                preds_out--;
            }
            last_progress = cycle;
        }

        // Stand-in row update takes a command
        if (d.upd_valid_o && d.upd_ready_i) {
            unsigned s = d.upd_seq_o;
            unsigned slot = d.upd_slot_o;
            Row in = wide_to_row(d.upd_row_o);
            Row base = in;
            // Same forwarding rule as the row update engine: an older update
            // of the slot still inside, or on its output this cycle or the
            // last one, supplies the row
            for (auto it = upd_hist.rbegin(); it != upd_hist.rend(); ++it) {
                if (it->slot != slot) continue;
                if (!it->presented || it->out_cycle + 1 >= cycle) base = it->result;
                break;
            }
            auto tb = train_before.find(s);
            if (tb == train_before.end()) {
                fail("unexpected training seq", std::to_string(s));
            } else {
                // A training the cache settled from its tags comes with a row
                // that the member-key rule discards, as the stored row would be
                bool settled = train_tag_discard[s] && base != tb->second;
                if (settled) trains_settled++;
                if (settled ? !member_discard(base, d.upd_new_key_o, d.upd_key_tag_o) : base != tb->second)
                    fail("training saw a stale row", "seq " + std::to_string(s) + " got " + row_str(base) + " exp " + row_str(tb->second));
                train_before.erase(tb);
                train_tag_discard.erase(s);
                trains_out--;
            }
            UpdRec u;
            u.slot = slot;
            u.seq = s;
            u.xlat = d.upd_xlat_o;
            u.key = train_key.count(s) ? train_key[s] : ~0u;
            engine_rows[u.key]++;
            u.out = member_discard(base, d.upd_new_key_o, d.upd_key_tag_o) ? DISCARDED : train_outcome(s);
            u.result = u.out == CHANGED ? train_apply(base, s, d.upd_epoch_o, d.upd_key_tag_o, d.upd_succ_o) : base;
            u.out_cycle = std::max(cycle + (uint64_t)k.upd_lat, upd_last_out + 1);
            if (!upd_pipe.empty()) u.out_cycle = std::max(u.out_cycle, upd_hist[upd_pipe.back()].out_cycle + 1);
            u.presented = false;
            upd_hist.push_back(u);
            upd_pipe.push_back(upd_hist.size() - 1);
            last_progress = cycle;
        }

        // Memory
        if (d.fill_req_valid_o && d.fill_req_ready_i) {
            unsigned key = key_of(d.fill_req_part_o, d.fill_req_row_o);
            if (wr_out[key]) fail("fill requested while a write of the row is outstanding", std::to_string(key));
            if (rd_out[key]) fail("two reads of one row outstanding", std::to_string(key));
            rd_out[key]++;
            ref_row(key);
            FillPend f{cycle + (uint64_t)rnd(k.mem_lat_min, k.mem_lat_max), d.fill_req_id_o, d.fill_req_part_o, d.fill_req_row_o};
            fills.push_back(f);
            fills_seen++;
        }
        if (d.fill_rsp_valid_i && d.fill_rsp_ready_o) {
            rd_out[key_of(fill_rsp_cur.part, fill_rsp_cur.row)]--;
            fill_rsp_active = false;
            last_progress = cycle;
        }
        if (d.wb_req_valid_o && ((drop >> d.wb_req_part_o) & 1u)) {
            fail("write of a dropped partition presented to memory", std::to_string(key_of(d.wb_req_part_o, d.wb_req_row_o)));
        }
        if (d.wb_req_valid_o && d.wb_req_ready_i) {
            unsigned key = key_of(d.wb_req_part_o, d.wb_req_row_o);
            if (wr_out[key]) fail("two writes of one row outstanding", std::to_string(key));
            if (rd_out[key]) fail("write issued while a read of the row is outstanding", std::to_string(key));
            wr_out[key]++;
            wr_id_key[d.wb_req_id_o] = key;
            Row data = wide_to_row(d.wb_req_data_o);
            auto &vs = versions[key];
            size_t from = written_ver[key];
            size_t found = vs.size();
            for (size_t i = from; i < vs.size(); i++) {
                if (vs[i] == data) { found = i; }
            }
            if (found == vs.size()) fail("row written to memory matches no version", std::to_string(key) + " " + row_str(data));
            else written_ver[key] = found;
            mem[key] = data;
            wbs.push_back(WbPend{cycle + (uint64_t)rnd(k.mem_lat_min, k.mem_lat_max), d.wb_req_id_o});
            writes_seen++;
            last_progress = cycle;
        }

        if (d.walk_done_o) walk_done_count++;
        for (int i = 0; i < PMU_BITS; i++) pmu[i] += (d.pmu_o >> i) & 1u;
    }

    void step() {
        drive();
        dut->eval();
        sample();
        dut->clk_i = 1;
        dut->eval();
        dut->clk_i = 0;
        dut->eval();
        cycle++;
        if (ctx->errorCount() != assert_count) {
            assert_count = ctx->errorCount();
            fail("assertion failed in the design", "");
        }
    }


    bool idle() {
        return stim.empty() && !stim_active && xstim.empty() && !xstim_active && mdpf_q.empty() && !mdpf_active &&
               preds_out == 0 && trains_out == 0 && xlat_done >= xlat_in &&
               upd_pipe.empty() && fills.empty() && !fill_rsp_active;
    }

    // Run until idle; a stall longer than the watchdog is a hang
    bool run(uint64_t watchdog = 20000, uint64_t limit = 2000000) {
        last_progress = cycle;
        uint64_t start = cycle;
        while (!idle()) {
            step();
            if (cycle - last_progress > watchdog) {
                fail("hang: no progress", "preds " + std::to_string(preds_out) + " trains " + std::to_string(trains_out));
                return false;
            }
            if (cycle - start > limit) {
                fail("run limit reached", "");
                return false;
            }
        }
        for (int i = 0; i < 50; i++) step();
        return true;
    }

    // Flush every partition through the walker and compare memory
    bool flush_and_compare(unsigned parts) {
        for (unsigned p = 0; p < parts; p++) {
            walk_kind = 1;
            walk_part = p;
            walk_pulse = true;
            unsigned before = walk_done_count;
            uint64_t start = cycle;
            while (walk_done_count == before) {
                step();
                if (cycle - start > 50000) {
                    fail("walk did not complete", std::to_string(p));
                    return false;
                }
            }
        }
        uint64_t start = cycle;
        while (!wbs.empty() && cycle - start < 5000) step();
        for (auto &kv : ref) {
            if (mem[kv.first] != kv.second) fail("memory differs from reference after flush", std::to_string(kv.first) + " mem " + row_str(mem[kv.first]) + " ref " + row_str(kv.second));
        }
        if (dut->part_busy_o != 0) fail("partition busy after flush", std::to_string(dut->part_busy_o));
        return true;
    }
};

// =============================================================================
// Stimulus
// =============================================================================
// Rows sharing a few sets force set conflicts and evictions
static unsigned pick_row(std::mt19937 &g, int rows, int sets) {
    unsigned i = g() % rows;
    unsigned set = 5 + 17 * (i % sets);
    return ((i / sets + 1) << 7) | (set & 127);
}

static void random_stim(Env &e, int n, int rows, int sets, int parts, int op_mdpf_pct, int max_gap) {
    unsigned epoch = 0;
    for (int i = 0; i < n; i++) {
        Stim s;
        s.op = e.pct(55) ? OP_PREDICT : OP_TRAIN;
        s.part = e.rng() % parts;
        s.row = pick_row(e.rng, rows, sets);
        s.tag = e.pct(90) ? default_tag(s.part, s.row) : (e.rng() & 0xfffff);
        if (i % 97 == 96) epoch = (epoch + 1) & 15;
        s.epoch = epoch;
        s.gap = max_gap ? e.rnd(0, max_gap) : 0;
        e.stim.push_back(s);
        if (e.pct(op_mdpf_pct)) e.mdpf_q.push_back({(unsigned)(e.rng() % parts), pick_row(e.rng, rows, sets)});
    }
}

// =============================================================================
// Tests
// =============================================================================
struct Result {
    int passed = 0;
    int failed = 0;
};

static void report(Result &res, Env &e, bool ok) {
    bool pass = ok && e.errors == 0;
    printf("%s %s (cycles %llu, fills %u, writes %u, data accesses %u, errors %d)\n", pass ? "PASS" : "FAIL",
           e.name.c_str(), (unsigned long long)e.cycle, e.fills_seen, e.writes_seen, e.pmu[PMU_DATA_ACCESS], e.errors);
    if (pass) res.passed++;
    else res.failed++;
}

static void test_random(Result &res, const char *name, uint32_t seed, int rows, int sets, Knobs k) {
    Env e(name, seed, k);
    random_stim(e, 6000, rows, sets, 2, 8, 2);
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    printf("  [%s] %llu predict generations compared, bits seen 0x%05x\n", name, (unsigned long long)e.gens_checked,
           e.gen_bits_seen);
    if (e.gen_bits_seen != (1u << GEN_BITS) - 1) e.fail("not every generation bit was set in a predict", name);
    report(res, e, ok);
}

// Replay queue held full with 400-cycle fills
static void test_replay_full(Result &res) {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    Env e("replay_full_slow_fills", 11, k);
    for (int i = 0; i < 600; i++) {
        Stim s{e.pct(30) ? OP_PREDICT : OP_TRAIN, 0, (unsigned)(((i % 24) + 1) << 7 | (i % 24)), 0, 0, 0};
        s.tag = default_tag(0, s.row);
        e.stim.push_back(s);
    }
    bool ok = e.run(3000);
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// A predict on the cycle after its training, and a key that is its own
// successor (predict and training of one row back to back)
static void test_forwarding(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("train_then_predict_forwarding", 12, k);
    unsigned row = (3 << 7) | 9;
    unsigned tag = default_tag(0, row);
    e.stim.push_back({OP_PREDICT, 0, row, tag, 0, 0});
    bool ok = e.run();
    for (int i = 0; i < 40 && ok; i++) {
        e.stim.push_back({OP_TRAIN, 0, row, tag, 0, 0});
        e.stim.push_back({OP_PREDICT, 0, row, tag, 0, 0});
        e.stim.push_back({OP_PREDICT, 0, row, tag, 0, 0});
        e.stim.push_back({OP_TRAIN, 0, row, tag, 0, 0});
    }
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// Repeated training of a row whose fill is outstanding
static void test_train_during_fill(Result &res) {
    Knobs k;
    k.mem_lat_min = 300;
    k.mem_lat_max = 300;
    Env e("repeated_training_during_fill", 13, k);
    unsigned row = (7 << 7) | 33;
    unsigned tag = default_tag(1, row);
    e.stim.push_back({OP_PREDICT, 1, row, tag, 2, 0});
    for (int i = 0; i < 12; i++) e.stim.push_back({OP_TRAIN, 1, row, tag, 2, 0});
    e.stim.push_back({OP_PREDICT, 1, row, tag, 3, 0});
    e.stim.push_back({OP_TRAIN, 1, row, tag, 3, 0});
    e.stim.push_back({OP_PREDICT, 1, row, tag, 3, 0});
    bool ok = e.run();
    if (ok && e.fills_seen != 1) e.fail("expected exactly one fill", std::to_string(e.fills_seen));
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// A training that misses is applied to the fill data, and the row is written
// once whether the training changes it, leaves it or is discarded. A predict
// behind it then reads the trained row.
static void test_train_behind_fill(Result &res) {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("training_behind_fill_one_write", 15, k);
    struct Case {
        const char *what;
        unsigned seq;
        bool foreign;
    };
    // Seqs chosen for the stand-in outcome: 9k+4 unchanged, otherwise changed
    const Case cases[] = {{"changed", 100, false}, {"unchanged", 103 * 9 + 4, false}, {"discarded", 300, true}};
    unsigned set = 40;
    for (const Case &c : cases) {
        unsigned row = (5 << 7) | set++;
        unsigned tag = default_tag(0, row);
        e.seq = c.seq;
        unsigned before = e.pmu[PMU_DATA_ACCESS];
        e.stim.push_back({OP_TRAIN, 0, row, c.foreign ? tag ^ 0x33333 : tag, 1, 0, 0});
        bool ok = e.run();
        unsigned install = e.pmu[PMU_DATA_ACCESS] - before;
        before = e.pmu[PMU_DATA_ACCESS];
        e.stim.push_back({OP_PREDICT, 0, row, tag, 1, 0});
        if (ok) ok = e.run();
        unsigned read = e.pmu[PMU_DATA_ACCESS] - before;
        printf("  %s: training miss %u accesses, predict after it %u\n", c.what, install, read);
        if (install != 1) e.fail("accesses of a missed training", std::string(c.what) + " " + std::to_string(install));
        if (read != 1) e.fail("accesses of a predict hit", std::string(c.what) + " " + std::to_string(read));
        if (!ok) break;
    }
    e.flush_and_compare(1);
    report(res, e, e.errors == 0);
}

// Trainings queued behind one fill: the first installs the row, and each
// later one reads it, takes the earlier results through the forwarding and
// writes only when it changes the row
static void test_train_burst_fill(Result &res) {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("repeated_training_one_install", 16, k);
    unsigned row = (6 << 7) | 60;
    unsigned tag = default_tag(0, row);
    std::vector<int> ops = {OP_PREDICT, OP_TRAIN, OP_TRAIN, OP_PREDICT, OP_TRAIN, OP_TRAIN,
                            OP_TRAIN,   OP_TRAIN, OP_PREDICT, OP_TRAIN, OP_PREDICT};
    // The first training (seq 201) changes the row, and the second (seq 202)
    // leaves it unchanged
    e.seq = 200;
    unsigned expect = 0;
    bool trained = false;
    for (size_t i = 0; i < ops.size(); i++) {
        unsigned s = e.seq + (unsigned)i;
        if (ops[i] == OP_TRAIN) {
            expect += trained ? 1 + (train_outcome(s) == CHANGED) : 1;
            trained = true;
        } else if (trained) {
            expect++;
        }
        e.stim.push_back({ops[i], 0, row, tag, 2, 0, 0});
    }
    unsigned before = e.pmu[PMU_DATA_ACCESS];
    bool ok = e.run();
    unsigned got = e.pmu[PMU_DATA_ACCESS] - before;
    printf("  data-array accesses %u, expected %u, fills %u\n", got, expect, e.fills_seen);
    if (got != expect) e.fail("data-array accesses", std::to_string(got) + " expected " + std::to_string(expect));
    if (e.fills_seen != 1) e.fail("expected exactly one fill", std::to_string(e.fills_seen));
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// A key that is its own successor takes a new key tag from its training
// while its fill is outstanding. The second predict joins the MSHR behind
// that training, and later requests arrive while the installing result is
// still in the update engine. None may be answered from the old key tag.
static void test_new_tag_behind_fill(Result &res) {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.upd_lat = 12;
    Env e("new_key_tag_behind_fill", 17, k);
    unsigned row = (2 << 7) | 70;
    unsigned old_tag = default_tag(0, row);
    unsigned new_tag = old_tag ^ 0x0f0f0;
    e.seq = 400;
    e.stim.push_back({OP_PREDICT, 0, row, new_tag, 3, 0});
    e.stim.push_back({OP_TRAIN, 0, row, new_tag, 3, 0, 1});
    e.stim.push_back({OP_PREDICT, 0, row, new_tag, 3, 0});
    e.stim.push_back({OP_TRAIN, 0, row, new_tag, 3, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, row, new_tag, 3, 0});
    for (int i = 0; i < 160; i++) {
        unsigned tag = (i % 3 == 2) ? old_tag : new_tag;
        e.stim.push_back({i % 2 ? OP_TRAIN : OP_PREDICT, 0, row, tag, 3, 2, i % 7 == 3 ? 1 : 0});
    }
    bool ok = e.run();
    printf("  trainings settled from the tags %u\n", e.trains_settled);
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// A miss to a row still in the writeback buffer never reads memory
static void test_wb_forward(Result &res) {
    Knobs k;
    k.wb_block = true;
    k.mem_lat_min = 40;
    k.mem_lat_max = 60;
    Env e("miss_served_from_writeback_buffer", 14, k);
    unsigned set = 21;
    unsigned x = (1 << 7) | set;
    e.stim.push_back({OP_TRAIN, 0, x, default_tag(0, x), 0, 0});
    for (unsigned i = 2; i < 12; i++) {
        unsigned r = (i << 7) | set;
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    bool ok = e.run();
    unsigned fills_before = e.fills_seen;
    e.stim.push_back({OP_PREDICT, 0, x, default_tag(0, x), 0, 0});
    e.stim.push_back({OP_TRAIN, 0, x, default_tag(0, x), 0, 0});
    e.stim.push_back({OP_PREDICT, 0, x, default_tag(0, x), 0, 0});
    if (ok) ok = e.run();
    if (ok && e.fills_seen != fills_before) e.fail("miss on a buffered row read memory", "");
    if (ok && e.writes_seen != 0) e.fail("write left the buffer while blocked", "");
    e.k.wb_block = false;
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// Fills keep going on clean ways while every writeback entry waits for a
// write that is held back
static void test_clean_victim(Result &res) {
    Knobs k;
    k.wb_block = true;
    k.mem_lat_min = 40;
    k.mem_lat_max = 60;
    Env e("clean_victim_with_writeback_buffer_full", 25, k);
    const unsigned sets[3] = {37, 52, 71};
    for (unsigned set : sets) {
        for (unsigned i = 1; i <= 8; i++) {
            unsigned r = (i << 7) | set;
            e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
        }
    }
    bool ok = e.run();
    for (unsigned set : sets) {
        for (unsigned i = 9; i <= 24; i++) {
            unsigned r = (i << 7) | set;
            e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
        }
    }
    if (ok) ok = e.run();
    if (ok && e.writes_seen != 0) e.fail("write left the buffer while blocked", "");
    e.k.wb_block = false;
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// Metadata prefetches are dropped when fewer than a quarter of the MSHRs are free
static void test_mdpf_drop(Result &res) {
    Knobs k;
    k.mem_lat_min = 2000;
    k.mem_lat_max = 2000;
    k.fill_req_ready_pct = 100;
    Env e("mdpf_drop_few_mshrs", 15, k);
    for (unsigned i = 0; i < NUM_MSHR - MDPF_MIN_FREE + 1; i++) {
        unsigned r = ((i + 1) << 7) | (40 + i);
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    for (int i = 0; i < 30; i++) e.step();
    for (unsigned i = 0; i < 3; i++) e.mdpf_q.push_back({0, ((i + 1) << 7) | (90 + i)});
    for (int i = 0; i < 30; i++) e.step();
    if (e.pmu[PMU_MDPF_DROP] != 3) e.fail("mdpf_drop count", std::to_string(e.pmu[PMU_MDPF_DROP]));
    if (e.pmu[PMU_MDPF_MISS] != 0) e.fail("mdpf_miss count", std::to_string(e.pmu[PMU_MDPF_MISS]));
    bool ok = e.run(5000);
    e.mdpf_q.push_back({0, (5 << 7) | 90});
    if (ok) ok = e.run(5000);
    if (e.pmu[PMU_MDPF_MISS] != 1) e.fail("mdpf_miss count after the fills", std::to_string(e.pmu[PMU_MDPF_MISS]));
    report(res, e, ok);
}

// Metadata prefetches are dropped at once while a predict waits for an MSHR
static void test_mdpf_drop_waiting(Result &res) {
    Knobs k;
    k.mem_lat_min = 2000;
    k.mem_lat_max = 2000;
    k.fill_req_ready_pct = 100;
    Env e("mdpf_drop_behind_waiting_request", 24, k);
    for (unsigned i = 0; i < NUM_MSHR + 1; i++) {
        unsigned r = ((i + 1) << 7) | (40 + i);
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    for (int i = 0; i < 60; i++) e.step();
    if (!e.stim_active || e.dut->req_ready_o) e.fail("predict beyond the MSHRs not waiting", "");
    for (unsigned i = 0; i < 3; i++) e.mdpf_q.push_back({0, ((i + 1) << 7) | (90 + i)});
    int cycles = 0;
    while ((e.mdpf_active || !e.mdpf_q.empty()) && cycles < 100) {
        e.step();
        cycles++;
    }
    if (cycles > 12) e.fail("metadata prefetches not dropped promptly, cycles", std::to_string(cycles));
    for (int i = 0; i < 5; i++) e.step();
    if (e.pmu[PMU_MDPF_DROP] != 3) e.fail("mdpf_drop count", std::to_string(e.pmu[PMU_MDPF_DROP]));
    bool ok = e.run(5000);
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// Fenced partition: requests and fills are discarded, then an invalidate walk
static void test_fence(Result &res) {
    Knobs k;
    k.mem_lat_min = 200;
    k.mem_lat_max = 200;
    Env e("fenced_requests_and_invalidate", 16, k);
    for (unsigned i = 0; i < 6; i++) {
        unsigned r = ((i + 1) << 7) | 60;
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
        e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
    }
    bool ok = e.run();
    // Partition 1 rows miss; fence them while their fills are outstanding
    std::vector<unsigned> p1;
    for (unsigned i = 0; i < 4; i++) p1.push_back(((i + 1) << 7) | 61);
    for (unsigned r : p1) e.stim.push_back({OP_TRAIN, 1, r, default_tag(1, r), 0, 0});
    for (int i = 0; i < 40; i++) e.step();
    e.fence = 2;
    e.trains_out = 0;
    e.train_before.clear();
    unsigned disc_before = e.pmu[PMU_FENCED_DISCARD];
    for (unsigned r : p1) e.stim.push_back({OP_PREDICT, 1, r, default_tag(1, r), 0, 0});
    for (int i = 0; i < 30; i++) e.step();
    e.walk_kind = 2;
    e.walk_part = 1;
    e.walk_pulse = true;
    uint64_t start = e.cycle;
    while (e.walk_done_count == 0 && e.cycle - start < 5000) e.step();
    if (e.walk_done_count != 1) e.fail("invalidate walk did not complete", "");
    if (e.dut->part_busy_o & 2) e.fail("partition 1 busy after the walk", "");
    unsigned disc = e.pmu[PMU_FENCED_DISCARD] - disc_before;
    if (disc != 8) e.fail("fenced discards", std::to_string(disc));
    e.fence = 0;
    // Rows of partition 1 were dropped, so the reference forgets them
    for (unsigned r : p1) {
        unsigned key = key_of(1, r);
        e.ref[key] = e.mem[key];
        e.versions[key].push_back(e.mem[key]);
    }
    for (unsigned r : p1) e.stim.push_back({OP_PREDICT, 1, r, default_tag(1, r), 0, 0});
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// A predict that hits answers three cycles after its handshake
static void test_hit_latency(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("hit_latency_and_throughput", 17, k);
    std::vector<unsigned> rows;
    for (unsigned i = 0; i < 8; i++) rows.push_back(((i + 1) << 7) | (70 + i));
    for (unsigned r : rows) e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    bool ok = e.run();
    e.hit_latency.clear();
    uint64_t start = e.cycle;
    for (int i = 0; i < 64; i++) {
        unsigned r = rows[i % 8];
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    if (ok) ok = e.run();
    if (e.hit_latency.size() != 64) e.fail("hits", std::to_string(e.hit_latency.size()));
    for (uint64_t l : e.hit_latency) {
        if (l != 3) { e.fail("hit latency", std::to_string(l)); break; }
    }
    if (e.cycle - start > 64 + 60) e.fail("hits not one per cycle", std::to_string(e.cycle - start));
    report(res, e, ok);
}

// Fill error: data discarded, waiters dropped as fenced discards
static void test_fill_error(Result &res) {
    Knobs k;
    k.mem_lat_min = 100;
    k.mem_lat_max = 100;
    Env e("fill_error_drops_waiters", 18, k);
    unsigned r = (2 << 7) | 80;
    e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
    e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
    for (int i = 0; i < 20; i++) e.step();
    e.fill_err_next = true;
    uint64_t start = e.cycle;
    while (e.fill_rsp_active || !e.fills.empty()) {
        e.step();
        if (e.cycle - start > 1000) break;
    }
    e.fill_err_next = false;
    for (int i = 0; i < 20; i++) e.step();
    if (e.pmu[PMU_FENCED_DISCARD] != 2) e.fail("fenced discards after a fill error", std::to_string(e.pmu[PMU_FENCED_DISCARD]));
    if (e.dut->part_busy_o != 0) e.fail("busy after a fill error", "");
    report(res, e, true);
}

// =============================================================================
// Flush under traffic
// =============================================================================
// Partition 0 holds a dirty row in every set and is flushed with slow writes
// while partition 1 keeps hitting. The walker spends most of the flush
// waiting for writeback entries, and requests must keep entering meanwhile.
static void test_flush_under_traffic(Result &res) {
    Knobs k;
    k.mem_lat_min = 300;
    k.mem_lat_max = 400;
    k.wb_req_ready_pct = 50;
    Env e("flush_under_traffic", 19, k);

    // Dirty rows of partition 0, hit rows of partition 1
    for (unsigned i = 0; i < 2 * NUM_SETS; i++) {
        unsigned r = ((i / NUM_SETS + 1) << 7) | (i % NUM_SETS);
        e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
    }
    std::vector<unsigned> hot;
    for (unsigned i = 0; i < 16; i++) hot.push_back((5u << 7) | (8 * i + 3));
    for (unsigned r : hot) e.stim.push_back({OP_PREDICT, 1, r, default_tag(1, r), 0, 0});
    bool ok = e.run();

    // Fence, then flush with partition 1 traffic flowing
    e.fence = 1;
    for (int i = 0; i < 4000; i++) {
        unsigned r = hot[e.rng() % hot.size()];
        e.stim.push_back({e.pct(60) ? OP_PREDICT : OP_TRAIN, 1, r, default_tag(1, r), 0, e.rnd(0, 1)});
    }
    for (int i = 0; i < 20; i++) e.step();
    e.walk_kind = 1;
    e.walk_part = 0;
    e.walk_pulse = true;
    unsigned writes_before = e.writes_seen;
    uint64_t start = e.cycle;
    uint64_t last_accept = e.cycle;
    uint64_t max_wait = 0;
    unsigned seq_seen = e.seq;
    while (ok && e.walk_done_count == 0) {
        e.step();
        if (e.seq != seq_seen || e.stim.empty()) {
            seq_seen = e.seq;
            last_accept = e.cycle;
        }
        max_wait = std::max(max_wait, e.cycle - last_accept);
        if (e.cycle - start > 100000) {
            e.fail("flush did not complete", "");
            ok = false;
        }
    }
    if (ok && e.writes_seen - writes_before < NUM_SETS) e.fail("flush wrote too few rows", std::to_string(e.writes_seen - writes_before));
    if (max_wait > 1000) e.fail("request held during the flush for cycles", std::to_string(max_wait));
    if (ok && (e.dut->part_busy_o & 1)) e.fail("partition 0 busy after the flush", "");
    e.fence = 0;
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// =============================================================================
// Invalidate with dirty rows
// =============================================================================
// Partition 0 holds a dirty row in every way of 16 sets, and the write port
// is slowed so that its evictions queue in the writeback buffer. Partition 1
// then misses in the same sets while partition 0 is dropped and invalidated,
// so its fills evict partition 0's dirty rows. No write of partition 0 may
// reach the memory port from the cycle its drop rises.
static void test_invalidate_drop(Result &res) {
    Knobs k;
    k.mem_lat_min = 200;
    k.mem_lat_max = 300;
    Env e("invalidate_drops_dirty_rows", 20, k);
    const unsigned sets = 16;

    for (unsigned i = 0; i < NUM_WAYS * sets; i++) {
        unsigned r = ((i / sets + 1) << 7) | (i % sets);
        e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0});
    }
    bool ok = e.run();

    // Partition 1 starts evicting into a nearly stalled write port
    e.k.wb_req_ready_pct = 3;
    for (unsigned i = 0; i < NUM_WAYS * sets; i++) {
        unsigned r = ((i / sets + 1) << 7) | (i % sets);
        e.stim.push_back({i % 3 ? OP_PREDICT : OP_TRAIN, 1, r, default_tag(1, r), 0, e.rnd(0, 3)});
    }
    for (int i = 0; i < 300 && ok; i++) e.step();
    unsigned writes_before = e.writes_seen;

    // The walk starts late, so that most of partition 1's fills meet a
    // dirty row of partition 0
    e.fence = 1;
    e.drop = 1;
    for (int i = 0; i < 800; i++) e.step();
    e.walk_kind = 2;
    e.walk_part = 0;
    e.walk_pulse = true;
    uint64_t start = e.cycle;
    while (ok && e.walk_done_count == 0) {
        e.step();
        if (e.cycle - start > 50000) {
            e.fail("invalidate walk did not complete", "");
            ok = false;
        }
    }
    if (ok && (e.dut->part_busy_o & 1)) e.fail("partition 0 busy after the invalidate", "");
    e.k.wb_req_ready_pct = 80;
    if (ok) ok = e.run();
    printf("  partition 0 writes before the drop %u, rows discarded %u\n", writes_before, e.pmu[PMU_WB_DISCARD]);
    if (ok && e.pmu[PMU_WB_DISCARD] < 4 * NUM_WB_ENTRIES) e.fail("too few dirty rows discarded", std::to_string(e.pmu[PMU_WB_DISCARD]));

    // Partition 0's rows were dropped, so the reference takes memory's copy
    e.fence = 0;
    e.drop = 0;
    for (auto &kv : e.ref) {
        if ((kv.first >> 18) != 0) continue;
        kv.second = e.mem[kv.first];
        e.versions[kv.first].push_back(kv.second);
        e.written_ver[kv.first] = e.versions[kv.first].size() - 1;
    }
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// =============================================================================
// Requests settled by the key tag
// =============================================================================
// Row a is owned by its default tag, and row b holds no live entry. A
// predict or member training of a key that does not own its cached row must
// be answered without a data-array access, and one that follows a settled
// training of the same row must still see the stored row.
static void test_false_member(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.upd_lat = 2;
    Env e("false_member_no_data_access", 21, k);
    unsigned a = (3 << 7) | 50;
    unsigned b = (4 << 7) | 51;
    unsigned tag_a = default_tag(0, a);
    unsigned tag_b = default_tag(0, b);
    unsigned other = tag_a ^ 0x5a5a5;
    e.empty_keys.insert(key_of(0, b));
    e.stim.push_back({OP_PREDICT, 0, a, tag_a, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, b, tag_b, 0, 0});
    bool ok = e.run();

    // Settled: no data-array access
    unsigned access_before = e.pmu[PMU_DATA_ACCESS];
    unsigned hits_before = e.pmu[PMU_PREDICT_HIT] + e.pmu[PMU_TRAIN_HIT];
    e.stim.push_back({OP_PREDICT, 0, a, other, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, a, other, 0, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, b, tag_b, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, b, tag_b, 0, 0, 0});
    if (ok) ok = e.run();
    unsigned settled_access = e.pmu[PMU_DATA_ACCESS] - access_before;
    unsigned settled_hits = e.pmu[PMU_PREDICT_HIT] + e.pmu[PMU_TRAIN_HIT] - hits_before;
    if (settled_access != 0) e.fail("data-array accesses for settled requests", std::to_string(settled_access));
    if (settled_hits != 4) e.fail("hits counted for settled requests", std::to_string(settled_hits));
    if (e.trains_settled != 2) e.fail("trainings settled from the tags", std::to_string(e.trains_settled));

    // Owner and new-key requests read the row, including one right behind a
    // settled training of its row
    access_before = e.pmu[PMU_DATA_ACCESS];
    e.stim.push_back({OP_TRAIN, 0, a, other, 0, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, a, tag_a, 0, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, a, tag_a, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, a, other, 0, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, a, other, 0, 0, 1});
    e.stim.push_back({OP_PREDICT, 0, a, other, 0, 0});
    if (ok) ok = e.run();
    unsigned owner_access = e.pmu[PMU_DATA_ACCESS] - access_before;
    printf("  data-array accesses: settled %u, owner and new key %u\n", settled_access, owner_access);
    if (owner_access < 4) e.fail("data-array accesses for owner and new-key requests", std::to_string(owner_access));
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// Rows of partition 0 are evicted into a nearly stalled write port, trained
// again from the buffer and then invalidated. Every row whose last version
// never reached memory counts once, whether it is dropped from the buffer,
// as a victim or by the walk.
static void test_wb_discard_once(Result &res) {
    Knobs k;
    k.mem_lat_min = 100;
    k.mem_lat_max = 200;
    Env e("wb_discard_counts_each_row_once", 21, k);
    const unsigned sets = 16;
    auto row_of = [&](unsigned i) { return ((i / sets + 1) << 7) | (i % sets); };

    for (unsigned i = 0; i < NUM_WAYS * sets; i++) {
        e.stim.push_back({OP_TRAIN, 0, row_of(i), default_tag(0, row_of(i)), 0, 0});
    }
    bool ok = e.run();

    // Evictions of partition 0 queue in the buffer, and partition 0 trains
    // rows that may still wait there
    e.k.wb_req_ready_pct = 2;
    for (unsigned i = 0; i < NUM_WAYS * sets; i++) {
        e.stim.push_back({OP_TRAIN, 1, row_of(i), default_tag(1, row_of(i)), 0, e.rnd(0, 2)});
        if (i % 2 == 0) e.stim.push_back({OP_TRAIN, 0, row_of(i / 2), default_tag(0, row_of(i / 2)), 0, 0});
    }
    if (ok) ok = e.run();

    // Invalidate while part of the buffer still holds partition 0
    unsigned discards_before = e.pmu[PMU_WB_DISCARD];
    e.fence = 1;
    e.drop = 1;
    for (int i = 0; i < 20; i++) e.step();
    e.walk_kind = 2;
    e.walk_part = 0;
    e.walk_pulse = true;
    uint64_t start = e.cycle;
    while (ok && e.walk_done_count == 0) {
        e.step();
        if (e.cycle - start > 50000) {
            e.fail("invalidate walk did not complete", "");
            ok = false;
        }
    }
    for (int i = 0; i < 20; i++) e.step();

    unsigned expected = 0;
    for (auto &kv : e.ref) {
        if ((kv.first >> 18) == 0 && kv.second != e.mem[kv.first]) expected++;
    }
    unsigned counted = e.pmu[PMU_WB_DISCARD] - discards_before;
    printf("  partition 0 rows never written %u, discards counted %u\n", expected, counted);
    if (ok && counted != expected) e.fail("WB_DISCARD differs from the rows never written", std::to_string(counted));
    if (ok && expected < NUM_WB_ENTRIES) e.fail("too few dirty rows at the invalidate", std::to_string(expected));

    // Partition 0's rows were dropped, so the reference takes memory's copy
    e.fence = 0;
    e.drop = 0;
    e.k.wb_req_ready_pct = 80;
    for (auto &kv : e.ref) {
        if ((kv.first >> 18) != 0) continue;
        kv.second = e.mem[kv.first];
        e.versions[kv.first].push_back(kv.second);
        e.written_ver[kv.first] = e.versions[kv.first].size() - 1;
    }
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// =============================================================================
// Fence before the install
// =============================================================================
// A training waits on the fill of a row of partition 1 behind three predicts,
// in a set whose eight ways hold clean rows of partition 0. With pred_ready
// low the third predict stalls in S1 and the installing training waits in
// the replay register, and partition 1 is fenced there. The fill took a way
// and wrote its tags but not its data, so that way must be invalid again and
// nothing of the fill may be written or answered later. Every request taken
// before the fence is either answered or counted once as a fenced discard.
// With the way clear of the lookup stage removed on a copy of the tree, the
// case fails on the valid ways, the predict that follows and the flush.
static unsigned count_ways(unsigned valid) {
    unsigned n = 0;
    for (int w = 0; w < NUM_WAYS; w++) n += (valid >> w) & 1u;
    return n;
}

static void test_fenced_install(Result &res) {
    Knobs k;
    k.mem_lat_min = 100;
    k.mem_lat_max = 100;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("fence_before_install", 25, k);
    const unsigned set = 90;
    const unsigned row = (9u << 7) | set;
    const unsigned key = key_of(1, row);
    const unsigned tag = default_tag(1, row);
    e.probe_set = set % NUM_SETS;

    // Clean rows of partition 0 in every way of the set
    for (unsigned w = 0; w < NUM_WAYS; w++) {
        unsigned r = ((w + 1) << 7) | set;
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    bool ok = e.run();
    for (int i = 0; i < 4; i++) e.step();
    if (count_ways(e.dut->probe_valid_o) != NUM_WAYS) e.fail("set not full before the fill", std::to_string(count_ways(e.dut->probe_valid_o)));

    // Miss with a training behind three predicts, and one predict after it
    unsigned fills_before = e.fills_seen;
    e.k.pred_ready_pct = 0;
    for (int i = 0; i < 3; i++) e.stim.push_back({OP_PREDICT, 1, row, tag, 0, 0});
    e.stim.push_back({OP_TRAIN, 1, row, tag, 0, 0, 0});
    e.stim.push_back({OP_PREDICT, 1, row, tag, 0, 0});
    const unsigned taken = 5;
    uint64_t start = e.cycle;
    while (ok && !(e.fills_seen > fills_before && e.fills.empty() && !e.fill_rsp_active)) {
        e.step();
        if (e.cycle - start > 2000) {
            e.fail("fill did not return", "");
            ok = false;
        }
    }

    // The fill is placed and the replays stall behind the response queue
    std::array<unsigned, PMU_BITS> before = e.pmu;
    unsigned preds_before = e.preds_out;
    for (int i = 0; i < 16; i++) e.step();

    e.fence = 2;
    for (int i = 0; i < 16; i++) e.step();
    e.k.pred_ready_pct = 100;
    for (int i = 0; i < 40; i++) e.step();

    unsigned answered = (preds_before - e.preds_out) + (e.trains_out == 0 ? 1 : 0);
    unsigned discarded = e.pmu[PMU_FENCED_DISCARD] - before[PMU_FENCED_DISCARD];
    printf("  answered %u, fenced discards %u, valid ways %u\n", answered, discarded, count_ways(e.dut->probe_valid_o));
    if (e.trains_out != 1) e.fail("fenced installing training reached the update engine", "");
    if (answered + discarded != taken) e.fail("requests answered plus discarded", std::to_string(answered + discarded));
    if (discarded < 2) e.fail("too few fenced discards, the install was not reached", std::to_string(discarded));
    if (count_ways(e.dut->probe_valid_o) != NUM_WAYS - 1) e.fail("way of the discarded fill still valid", "");
    if (e.pmu[PMU_DATA_ACCESS] != before[PMU_DATA_ACCESS]) e.fail("data-array access for the discarded fill", std::to_string(e.pmu[PMU_DATA_ACCESS] - before[PMU_DATA_ACCESS]));
    if (e.pmu[PMU_WB_DISCARD] != before[PMU_WB_DISCARD] || e.pmu[PMU_WRITEBACK] != before[PMU_WRITEBACK]) e.fail("clean victim written or discarded", "");
    if (e.dut->part_busy_o & 2) e.fail("partition 1 busy after the fence", "");

    // Requests that were discarded are forgotten, and the row keeps memory's copy
    for (auto it = e.pred_exp.begin(); it != e.pred_exp.end();) {
        if (it->second.part == 1) {
            it = e.pred_exp.erase(it);
            e.preds_out--;
        } else {
            ++it;
        }
    }
    e.trains_out = 0;
    e.train_before.clear();
    e.train_tag_discard.clear();
    e.ref[key] = e.mem[key];
    e.versions[key].push_back(e.mem[key]);

    // With the fence lifted the row must be read from memory again
    e.fence = 0;
    fills_before = e.fills_seen;
    unsigned misses_before = e.pmu[PMU_PREDICT_MISS];
    e.stim.push_back({OP_PREDICT, 1, row, tag, 0, 0});
    if (ok) ok = e.run();
    if (e.fills_seen != fills_before + 1) e.fail("row of the discarded fill answered without a read", "");
    if (e.pmu[PMU_PREDICT_MISS] != misses_before + 1) e.fail("predict of the discarded fill did not miss", "");
    e.stim.push_back({OP_TRAIN, 1, row, tag, 0, 0, 0});
    e.stim.push_back({OP_PREDICT, 1, row, tag, 0, 0});
    for (unsigned w = 0; w < NUM_WAYS; w++) {
        unsigned r = ((w + 1) << 7) | set;
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    report(res, e, ok);
}

// =============================================================================
// Discard count over two overlapping drops
// =============================================================================
// Row a of partition 0 waits in writeback entry 0 with its write held, is
// refilled from there and trained, and partition 0 is dropped. Entry 0 then
// takes row b of partition 1 the same way, and partition 1 is dropped while
// partition 0 still is. The invalidate walk of partition 0 evicts the dirty
// cached copy of a, which was already counted from the buffer. Each row must
// be counted once, two in all. With the single kept row per entry of the
// earlier writeback buffer, applied to a copy of the tree, the case counts
// three, because the drop of b overwrites the row kept for a.
static void make_refilled_dirty(Env &e, unsigned part, unsigned set, bool &ok) {
    unsigned row = (1u << 7) | set;
    unsigned tag = default_tag(part, row);

    // The row is trained into way 0 and pushed out by seven clean rows and
    // an eighth, which takes the pseudo-LRU way
    e.stim.push_back({OP_TRAIN, part, row, tag, 0, 0, 0});
    if (ok) ok = e.run();
    for (unsigned w = 0; w < NUM_WAYS; w++) {
        unsigned other = ((w + 2) << 7) | set;
        e.stim.push_back({OP_PREDICT, 2, other, default_tag(2, other), 0, 0});
    }
    if (ok) ok = e.run();

    // Refilled from the buffer, then trained again
    unsigned fills = e.fills_seen;
    e.stim.push_back({OP_PREDICT, part, row, tag, 0, 0});
    e.stim.push_back({OP_TRAIN, part, row, tag, 0, 0, 0});
    if (ok) ok = e.run();
    if (e.fills_seen != fills) e.fail("row not refilled from the writeback buffer", std::to_string(row));
}

static void wait_walk(Env &e, unsigned kind, unsigned part, bool &ok) {
    unsigned before = e.walk_done_count;
    e.walk_kind = kind;
    e.walk_part = part;
    e.walk_pulse = true;
    uint64_t start = e.cycle;
    while (ok && e.walk_done_count == before) {
        e.step();
        if (e.cycle - start > 50000) {
            e.fail("walk did not complete", std::to_string(part));
            ok = false;
        }
    }
}

static void test_wb_discard_overlap(Result &res) {
    Knobs k;
    k.mem_lat_min = 40;
    k.mem_lat_max = 60;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    Env e("wb_discard_overlapping_drops", 26, k);
    e.seq = 1000;
    bool ok = true;

    e.k.wb_block = true;
    unsigned discards_before = e.pmu[PMU_WB_DISCARD];
    make_refilled_dirty(e, 0, 100, ok);
    e.fence = 1;
    e.drop = 1;
    for (int i = 0; i < 20; i++) e.step();

    make_refilled_dirty(e, 1, 101, ok);
    e.fence = 3;
    e.drop = 3;
    for (int i = 0; i < 20; i++) e.step();

    wait_walk(e, 2, 0, ok);
    wait_walk(e, 2, 1, ok);
    for (int i = 0; i < 20; i++) e.step();

    unsigned expected = 0;
    for (auto &kv : e.ref) {
        if ((kv.first >> 18) < 2 && kv.second != e.mem[kv.first]) expected++;
    }
    unsigned counted = e.pmu[PMU_WB_DISCARD] - discards_before;
    printf("  rows never written %u, discards counted %u, writes %u\n", expected, counted, e.writes_seen);
    if (expected != 2) e.fail("dirty rows at the drops", std::to_string(expected));
    if (counted != expected) e.fail("WB_DISCARD differs from the rows never written", std::to_string(counted));

    // The dropped rows keep memory's copy
    e.fence = 0;
    e.drop = 0;
    e.k.wb_block = false;
    for (auto &kv : e.ref) {
        if ((kv.first >> 18) >= 2) continue;
        kv.second = e.mem[kv.first];
        e.versions[kv.first].push_back(kv.second);
        e.written_ver[kv.first] = e.versions[kv.first].size() - 1;
    }
    if (ok) ok = e.run();
    if (ok) ok = e.flush_and_compare(3);
    report(res, e, ok);
}

// =============================================================================
// Translation requests
// =============================================================================
// Expected values follow the rules for translation requests: one admission
// per cycle with the data head first, a translation head taken only while no
// data request waits and no training of its row is past the tag compare, a
// translation write yielding to data reads for at most two cycles, and one
// completion per translation request.
static void next_xseq(Env &e, Outcome want) {
    while (train_outcome(e.xseq & 0xffff) != want) e.xseq++;
}

static bool run_until(Env &e, const std::function<bool()> &done, uint64_t limit = 5000) {
    uint64_t start = e.cycle;
    while (!done()) {
        e.step();
        if (e.cycle - start > limit) {
            e.fail("wait limit reached", "");
            return false;
        }
    }
    return true;
}

static void check_xlat_balance(Env &e) {
    if (e.xlat_done != e.xlat_in)
        e.fail("translation completions differ from admissions", std::to_string(e.xlat_done) + " of " + std::to_string(e.xlat_in));
}

// A burst of data predicts holds every translation request back, and an
// idle data queue lets the head in at once
static void test_xlat_admission(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.mem_lat_min = 60;
    k.mem_lat_max = 60;
    Env e("xlat_admission_data_first", 31, k);
    for (unsigned i = 0; i < 24; i++) {
        unsigned r = ((i % 4 + 1) << 7) | (20 + i);
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    for (unsigned i = 0; i < 4; i++) {
        unsigned r = (3u << 7) | (60 + i);
        e.xstim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    uint64_t last_data = 0;
    bool ok = run_until(e, [&] {
        if (e.stim.empty() && !e.stim_active && last_data == 0) last_data = e.cycle;
        return e.xreq_taken == 4;
    });
    if (ok) ok = e.run();
    if (e.xreq_take_cycles.empty() || e.xreq_take_cycles[0] < last_data)
        e.fail("translation request taken during the data burst", "");
    if (e.xreq_missed != 0) e.fail("translation head left waiting in a free cycle", std::to_string(e.xreq_missed));

    // Data predicts with gaps share the cycles with translation predicts
    for (unsigned i = 0; i < 32; i++) {
        unsigned r = ((i % 4 + 1) << 7) | (20 + i % 24);
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, (int)(i % 3)});
        unsigned x = (3u << 7) | (60 + i % 4);
        e.xstim.push_back({OP_PREDICT, 0, x, default_tag(0, x), 0, 0});
    }
    if (ok) ok = e.run();
    if (e.xreq_missed != 0) e.fail("translation head left waiting in a free cycle", std::to_string(e.xreq_missed));
    check_xlat_balance(e);
    printf("  translation requests taken %llu, first after the burst by %lld cycles\n",
           (unsigned long long)e.xreq_taken, (long long)e.xreq_take_cycles[0] - (long long)last_data);
    report(res, e, ok);
}

// A translation predict waits while a training of its row, of either class,
// is in the update engine, and then hits without a wait in S1
static void test_xlat_same_row(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.upd_lat = 30;
    k.mem_lat_min = 60;
    k.mem_lat_max = 60;
    Env e("xlat_same_row_wait", 32, k);
    unsigned r = (2u << 7) | 40;
    unsigned key = key_of(0, r);
    e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    bool ok = e.run();

    for (int round = 0; round < 2 && ok; round++) {
        // Round 0 trains the row with a data training, round 1 with a
        // translation training
        if (round == 0) {
            e.stim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0, 0});
        } else {
            e.xstim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0, 0});
        }
        ok = run_until(e, [&] { return e.engine_rows[key] > 0; });
        size_t taken = e.xreq_take_cycles.size();
        e.hit_latency.clear();
        e.xstim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
        size_t results = e.xres_cycles.size();
        uint64_t result_cycle = 0;
        if (ok) ok = run_until(e, [&] {
            if (result_cycle == 0 && e.engine_rows[key] == 0) result_cycle = e.cycle - 1;
            return e.xreq_take_cycles.size() > taken;
        });
        if (ok) ok = e.run();
        (void)results;
        uint64_t take = e.xreq_take_cycles.back();
        if (take < result_cycle) e.fail("translation predict taken before the training result", std::to_string(round));
        if (take > result_cycle + 4) e.fail("translation predict held after the training result", std::to_string(take - result_cycle));
        if (e.hit_latency.size() != 1 || e.hit_latency[0] != 3) e.fail("translation predict waited in the lookup", std::to_string(round));
        printf("  round %d: result at %llu, predict taken at %llu\n", round, (unsigned long long)result_cycle, (unsigned long long)take);
    }
    check_xlat_balance(e);
    report(res, e, ok);
}

// A translation write yields to data reads twice and takes the port in the
// third cycle; a data write and an unopposed translation write never wait
static void test_xlat_write_yield(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.upd_lat = 10;
    k.mem_lat_min = 40;
    k.mem_lat_max = 40;
    Env e("xlat_write_yield", 33, k);
    std::vector<unsigned> rows;
    for (unsigned i = 0; i < 8; i++) rows.push_back(((i + 1) << 7) | (90 + i));
    unsigned x = (5u << 7) | 110;
    for (unsigned r : rows) e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    e.xstim.push_back({OP_PREDICT, 0, x, default_tag(0, x), 0, 0});
    bool ok = e.run();

    // Translation training, then data predicts on every cycle
    next_xseq(e, CHANGED);
    e.xstim.push_back({OP_TRAIN, 0, x, default_tag(0, x), 0, 0, 0});
    if (ok) ok = run_until(e, [&] { return e.xreq_taken == 2; });
    for (int i = 0; i < 48; i++) {
        unsigned r = rows[i % 8];
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    if (ok) ok = e.run();
    if (e.xwrite_delays.size() != 1) e.fail("translation writes", std::to_string(e.xwrite_delays.size()));
    else {
        uint64_t delay = e.xwrite_delays[0].second - e.xwrite_delays[0].first;
        printf("  translation write %llu cycles after its result, beside data reads\n", (unsigned long long)delay);
        if (delay != 2) e.fail("translation write beside data reads", std::to_string(delay));
    }

    // Data training beside data reads
    while (train_outcome(e.seq & 0xffff) != CHANGED) e.seq++;
    e.stim.push_back({OP_TRAIN, 0, rows[0], default_tag(0, rows[0]), 0, 0, 0});
    for (int i = 0; i < 48; i++) {
        unsigned r = rows[1 + i % 7];
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    if (ok) ok = e.run();
    if (e.dwrite_delays.empty()) e.fail("data write not seen", "");
    else if (e.dwrite_delays.back().second != e.dwrite_delays.back().first)
        e.fail("data write waited", std::to_string(e.dwrite_delays.back().second - e.dwrite_delays.back().first));

    // Translation training with no data lookup
    next_xseq(e, CHANGED);
    e.xstim.push_back({OP_TRAIN, 0, x, default_tag(0, x), 0, 0, 0});
    if (ok) ok = e.run();
    if (e.xwrite_delays.size() != 2) e.fail("translation writes", std::to_string(e.xwrite_delays.size()));
    else if (e.xwrite_delays[1].second != e.xwrite_delays[1].first)
        e.fail("translation write waited with no data read", std::to_string(e.xwrite_delays[1].second - e.xwrite_delays[1].first));
    check_xlat_balance(e);
    report(res, e, ok);
}

// Each completion case of a translation request is counted once, in the
// cycle it happens
static void test_xlat_done(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.upd_lat = 6;
    k.mem_lat_min = 50;
    k.mem_lat_max = 50;
    Env e("xlat_done_counts", 34, k);
    unsigned a = (2u << 7) | 10;
    unsigned b = (3u << 7) | 11;
    bool ok = true;

    // Predict handed to the combiner, after a miss and on a hit
    for (int i = 0; i < 2 && ok; i++) {
        size_t before = e.xdone_cycles.size();
        e.xstim.push_back({OP_PREDICT, 0, a, default_tag(0, a), 0, 0});
        ok = e.run();
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() != e.xpred_cycles.back())
            e.fail("predict completion", std::to_string(i));
    }

    // Trainings written, kept and discarded by the row update
    const Outcome outcomes[3] = {CHANGED, UNCHANGED, DISCARDED};
    for (int i = 0; i < 3 && ok; i++) {
        size_t before = e.xdone_cycles.size();
        unsigned tag = default_tag(0, a);
        if (outcomes[i] == DISCARDED) tag ^= 0x5a5a5;
        else next_xseq(e, outcomes[i]);
        e.xstim.push_back({OP_TRAIN, 0, a, tag, 0, 0, 0});
        ok = e.run();
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() != e.xres_cycles.back())
            e.fail("training completion", std::to_string(i));
    }

    // Training discarded by a fence of its partition
    if (ok) {
        size_t before = e.xdone_cycles.size();
        size_t cmds = e.upd_hist.size();
        unsigned fenced_before = e.pmu[PMU_FENCED_DISCARD];
        e.fence = 2;
        e.xstim.push_back({OP_TRAIN, 1, a, default_tag(1, a), 0, 0, 0});
        ok = run_until(e, [&] { return e.xreq_taken > 0 && e.xstim.empty() && !e.xstim_active; });
        for (int i = 0; i < 20; i++) e.step();
        e.trains_out = 0;
        e.fence = 0;
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() > e.xreq_take_cycles.back() + 4)
            e.fail("fenced training completion", "");
        if (e.upd_hist.size() != cmds) e.fail("fenced training reached the update engine", "");
        if (e.pmu[PMU_FENCED_DISCARD] != fenced_before + 1) e.fail("fenced discard count", "");
    }

    // Metadata prefetch that hits, that installs its row and that is dropped
    e.mdpf_xlat = true;
    if (ok) {
        size_t before = e.xdone_cycles.size();
        e.mdpf_q.push_back({0, a});
        ok = e.run();
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() > e.xmdpf_cycles.back() + 3)
            e.fail("metadata prefetch hit completion", "");
    }
    if (ok) {
        size_t before = e.xdone_cycles.size();
        unsigned fills = e.fills_seen;
        e.mdpf_q.push_back({0, b});
        ok = e.run();
        if (e.fills_seen != fills + 1) e.fail("metadata prefetch did not read its row", "");
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() < e.xmdpf_cycles.back() + 50)
            e.fail("metadata prefetch install completion",
                   std::to_string(e.xdone_cycles.size() - before) + " at " + std::to_string(e.xdone_cycles.back()) + " sent " + std::to_string(e.xmdpf_cycles.back()));
        size_t preds = e.xpred_cycles.size();
        e.hit_latency.clear();
        e.xstim.push_back({OP_PREDICT, 0, b, default_tag(0, b), 0, 0});
        if (ok) ok = e.run();
        if (e.xpred_cycles.size() != preds + 1 || e.hit_latency.size() != 1) e.fail("installed row not hit", "");
    }
    if (ok) {
        // Slow reads hold MSHRs until fewer than a quarter are free
        e.k.mem_lat_min = 400;
        e.k.mem_lat_max = 400;
        for (unsigned i = 0; i < NUM_MSHR - MDPF_MIN_FREE + 1; i++) {
            unsigned r = ((i + 8) << 7) | (30 + i);
            e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
        }
        ok = run_until(e, [&] { return e.stim.empty() && !e.stim_active; });
        for (int i = 0; i < 10; i++) e.step();
        size_t before = e.xdone_cycles.size();
        unsigned drops = e.pmu[PMU_MDPF_DROP];
        e.mdpf_q.push_back({0, (40u << 7) | 50});
        if (ok) ok = run_until(e, [&] { return e.mdpf_q.empty() && !e.mdpf_active; });
        for (int i = 0; i < 6; i++) e.step();
        if (e.pmu[PMU_MDPF_DROP] != drops + 1) e.fail("metadata prefetch not dropped", "");
        if (e.xdone_cycles.size() != before + 1 || e.xdone_cycles.back() > e.xmdpf_cycles.back() + 3)
            e.fail("dropped metadata prefetch completion", "");
        if (ok) ok = e.run();
    }
    check_xlat_balance(e);
    printf("  translation requests %llu, completions %llu\n", (unsigned long long)e.xlat_in, (unsigned long long)e.xlat_done);
    report(res, e, ok);
}

// A read error on translation work drops it as a fence would, and the row is
// not installed or trained
static void test_xlat_bus_error(Result &res) {
    Knobs k;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.mem_lat_min = 100;
    k.mem_lat_max = 100;
    Env e("xlat_bus_error", 35, k);
    unsigned r = (2u << 7) | 80;
    unsigned q = (3u << 7) | 81;
    unsigned key = key_of(0, r);
    Row before_row = e.ref_row(key);
    size_t cmds = e.upd_hist.size();
    e.xstim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    e.xstim.push_back({OP_TRAIN, 0, r, default_tag(0, r), 0, 0, 0});
    e.mdpf_xlat = true;
    e.mdpf_q.push_back({0, q});
    bool ok = run_until(e, [&] { return e.xlat_in == 3 && e.fills_seen == 2; });
    e.fill_err_next = true;
    if (ok) ok = run_until(e, [&] { return e.fills.empty() && !e.fill_rsp_active; });
    e.fill_err_next = false;
    for (int i = 0; i < 30; i++) e.step();
    if (e.pmu[PMU_FENCED_DISCARD] != 2) e.fail("fenced discards after a read error", std::to_string(e.pmu[PMU_FENCED_DISCARD]));
    if (e.upd_hist.size() != cmds) e.fail("training of a failed read reached the update engine", "");
    if (!e.xpred_cycles.empty()) e.fail("predict of a failed read answered", "");
    check_xlat_balance(e);
    if (e.dut->part_busy_o != 0) e.fail("busy after a read error", "");

    // The rows were not installed, so the next predicts read memory again
    e.pred_exp.clear();
    e.train_before.clear();
    e.preds_out = 0;
    e.trains_out = 0;
    e.ref[key] = before_row;
    unsigned fills = e.fills_seen;
    e.xstim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    e.xstim.push_back({OP_PREDICT, 0, q, default_tag(0, q), 0, 0});
    if (ok) ok = e.run();
    if (e.fills_seen != fills + 2) e.fail("row of a failed read was installed", std::to_string(e.fills_seen - fills));
    check_xlat_balance(e);
    report(res, e, ok);
}

// Random traffic of both classes on shared rows
static void test_xlat_random(Result &res) {
    Knobs k;
    k.upd_lat = 3;
    Env e("random_both_classes", 36, k);
    random_stim(e, 4000, 40, 3, 2, 0, 2);
    for (int i = 0; i < 1500; i++) {
        Stim s;
        s.op = e.pct(50) ? OP_PREDICT : OP_TRAIN;
        s.part = e.rng() % 2;
        s.row = pick_row(e.rng, 40, 3);
        s.tag = e.pct(90) ? default_tag(s.part, s.row) : (e.rng() & 0xfffff);
        s.epoch = 0;
        s.gap = e.rnd(0, 3);
        e.xstim.push_back(s);
    }
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    check_xlat_balance(e);
    size_t yielded = 0;
    for (auto &w : e.xwrite_delays) yielded += w.second != w.first;
    printf("  translation requests %llu, translation writes %zu, of which delayed %zu\n",
           (unsigned long long)e.xlat_in, e.xwrite_delays.size(), yielded);
    report(res, e, ok);
}

// Three translation requests of a row, then 24 data requests of the same
// row, in 20 rounds with every request queued at once. Each data head waits
// for the older translation requests, which are taken in its place.
static void test_xlat_order_one_row(Result &res) {
    Knobs k;
    k.mem_lat_min = 40;
    k.mem_lat_max = 400;
    Env e("xlat_order_one_row", 37, k);
    e.order_model = true;
    unsigned ev = 1;
    unsigned r = (1u << 7) | 5;
    for (int round = 0; round < 20; round++) {
        for (int i = 0; i < 3; i++) {
            Stim x{i == 2 ? OP_PREDICT : OP_TRAIN, 0, r, default_tag(0, r), 0, 0, 0};
            x.ev = ev++;
            e.xstim.push_back(x);
        }
        for (int i = 0; i < 24; i++) {
            Stim s{i % 2 ? OP_TRAIN : OP_PREDICT, 0, r, default_tag(0, r), 0, 0, 0};
            s.ev = ev++;
            e.stim.push_back(s);
        }
    }
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    check_xlat_balance(e);
    if (e.xreq_taken != 60) e.fail("translation requests taken", std::to_string(e.xreq_taken));
    if (e.xlat_in_place < 20) e.fail("translation heads taken ahead of a held data head", std::to_string(e.xlat_in_place));
    if (e.xreq_missed != 0) e.fail("translation head left waiting in a free cycle", std::to_string(e.xreq_missed));
    printf("  data heads held %llu cycles, translation heads taken in their place %llu\n",
           (unsigned long long)e.data_held, (unsigned long long)e.xlat_in_place);
    report(res, e, ok);
}

// Both classes on a few rows, numbered in one event order
static void test_xlat_order_random(Result &res) {
    Knobs k;
    k.upd_lat = 3;
    Env e("random_order_both_classes", 38, k);
    e.order_model = true;
    for (unsigned ev = 1; ev <= 4000; ev++) {
        Stim s;
        s.op = e.pct(50) ? OP_PREDICT : OP_TRAIN;
        s.part = e.rng() % 2;
        s.row = pick_row(e.rng, 6, 2);
        s.tag = e.pct(90) ? default_tag(s.part, s.row) : (e.rng() & 0xfffff);
        s.epoch = 0;
        s.gap = 0;
        s.ev = ev;
        (e.pct(30) ? e.xstim : e.stim).push_back(s);
    }
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    check_xlat_balance(e);
    if (e.xlat_in_place < 100) e.fail("translation heads taken ahead of a held data head", std::to_string(e.xlat_in_place));
    printf("  data heads held %llu cycles, translation heads taken in their place %llu\n",
           (unsigned long long)e.data_held, (unsigned long long)e.xlat_in_place);
    report(res, e, ok);
}

// Data requests to many rows of partition 0 with no gap, so the data queue
// stays busy for thousands of cycles, and translation requests of partition
// 1 beside them. Every translation head must be taken once it is aged.
static void test_xlat_aged_busy_data(Result &res) {
    Knobs k;
    k.mem_lat_min = 40;
    k.mem_lat_max = 400;
    Env e("xlat_aged_busy_data", 39, k);
    e.age_model = true;
    for (int i = 0; i < 3000; i++) {
        Stim s{i % 2 ? OP_TRAIN : OP_PREDICT, 0, pick_row(e.rng, 400, 64), 0, 0, 0, 0};
        s.tag = default_tag(0, s.row);
        e.stim.push_back(s);
    }
    for (int i = 0; i < 60; i++) {
        Stim x{i % 2 ? OP_TRAIN : OP_PREDICT, 1, pick_row(e.rng, 40, 16), 0, 0, 0, 0};
        x.tag = default_tag(1, x.row);
        e.xstim.push_back(x);
    }
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(2);
    check_xlat_balance(e);
    if (e.xreq_taken != 60) e.fail("translation requests taken", std::to_string(e.xreq_taken));
    if (e.xlat_aged < 50) e.fail("aged translation heads taken ahead of the data head", std::to_string(e.xlat_aged));
    if (e.data_run_max < 2000) e.fail("longest busy data queue too short", std::to_string(e.data_run_max));
    if (e.xwait_free_max > XLAT_AGE) e.fail("translation head waited beyond its age with room", std::to_string(e.xwait_free_max));
    if (e.xreq_missed != 0) e.fail("translation head left waiting in a free cycle", std::to_string(e.xreq_missed));
    printf("  longest busy data queue %llu cycles, aged heads taken %llu, most free cycles waited %llu\n",
           (unsigned long long)e.data_run_max, (unsigned long long)e.xlat_aged,
           (unsigned long long)e.xwait_free_max);
    report(res, e, ok);
}

// A translation request of a row whose older data request of the same row
// sits deep in a busy data queue. The head ages while that request is still
// queued and is held until it is admitted, then goes ahead of the younger
// data requests behind it.
static void test_xlat_aged_held(Result &res) {
    Knobs k;
    k.mem_lat_min = 40;
    k.mem_lat_max = 400;
    Env e("xlat_aged_held", 40, k);
    e.age_model = true;
    e.order_model = true;
    unsigned ev = 1;
    for (int round = 0; round < 10; round++) {
        unsigned r = (1u << 7) | (3 + 11 * round);
        for (int i = 0; i < 60; i++) {
            Stim s{i % 2 ? OP_TRAIN : OP_PREDICT, 0, pick_row(e.rng, 400, 64), 0, 0, 0, 0};
            s.tag = default_tag(0, s.row);
            s.ev = ev++;
            if (i == 40) s.row = r, s.tag = default_tag(0, r);
            e.stim.push_back(s);
        }
        Stim x{OP_PREDICT, 0, r, default_tag(0, r), 0, 0, 0};
        x.ev = ev++;
        e.xstim.push_back(x);
        for (int i = 0; i < 60; i++) {
            Stim s{i % 2 ? OP_TRAIN : OP_PREDICT, 0, pick_row(e.rng, 400, 64), 0, 0, 0, 0};
            s.tag = default_tag(0, s.row);
            s.ev = ev++;
            e.stim.push_back(s);
        }
    }
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    check_xlat_balance(e);
    if (e.xreq_taken != 10) e.fail("translation requests taken", std::to_string(e.xreq_taken));
    if (e.xlat_aged_held < 100) e.fail("cycles of aged heads held by an older data request", std::to_string(e.xlat_aged_held));
    if (e.xlat_aged < 5) e.fail("aged translation heads taken ahead of the data head", std::to_string(e.xlat_aged));
    if (e.xwait_free_max > XLAT_AGE) e.fail("translation head waited beyond its age with room", std::to_string(e.xwait_free_max));
    printf("  aged heads held %llu cycles, taken ahead %llu, most free cycles waited %llu\n",
           (unsigned long long)e.xlat_aged_held, (unsigned long long)e.xlat_aged,
           (unsigned long long)e.xwait_free_max);
    report(res, e, ok);
}

// An aged translation predict of a row whose training misses in memory for
// 400 cycles, beside a data queue that is never empty. Data predicts of other
// rows, all cached, must keep going in while that fill is outstanding, and the
// aged head must go in ahead of the data head once the training result
// leaves. With a younger data request of the same row in the queue, that
// request stays behind the translation predict.
static void aged_busy_row(Env &e, unsigned row, int data_count, int same_row_at) {
    e.age_model = true;
    e.order_model = true;
    for (unsigned i = 0; i < 32; i++) {
        unsigned r = (1u << 7) | (10 + i);
        e.stim.push_back({OP_PREDICT, 0, r, default_tag(0, r), 0, 0});
    }
    e.run();

    unsigned ev = 1;
    Stim t{OP_TRAIN, 0, row, default_tag(0, row), 0, 0, 0};
    t.ev = ev++;
    e.stim.push_back(t);
    Stim x{OP_PREDICT, 0, row, default_tag(0, row), 0, 0};
    x.ev = ev++;
    e.xstim.push_back(x);
    for (int i = 0; i < data_count; i++) {
        unsigned r = i == same_row_at ? row : (1u << 7) | (10 + i % 32);
        Stim s{OP_PREDICT, 0, r, default_tag(0, r), 0, 0};
        s.ev = ev++;
        e.stim.push_back(s);
    }
    e.watch_key = key_of(0, row);
}

static Knobs aged_busy_knobs() {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.fill_req_ready_pct = 100;
    return k;
}

static void test_xlat_aged_busy_row_flow(Result &res) {
    Env e("xlat_aged_busy_row_data_flows", 41, aged_busy_knobs());
    aged_busy_row(e, (2u << 7) | 60, 1000, -1);
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    check_xlat_balance(e);
    if (e.watch_held != 0) e.fail("cycles of the data head held beside an aged head of a busy row", std::to_string(e.watch_held));
    if (e.watch_data < 300) e.fail("data requests admitted beside an aged head of a busy row", std::to_string(e.watch_data));
    printf("  data requests admitted beside the aged head of a busy row %llu, data head held %llu cycles\n",
           (unsigned long long)e.watch_data, (unsigned long long)e.watch_held);
    report(res, e, ok);
}

static void test_xlat_aged_busy_row_first(Result &res) {
    Env e("xlat_aged_busy_row_first_free", 42, aged_busy_knobs());
    unsigned row = (2u << 7) | 61;
    aged_busy_row(e, row, 1000, -1);
    size_t taken = e.xreq_take_cycles.size();
    uint64_t aged_before = e.xlat_aged;
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    check_xlat_balance(e);
    uint64_t free_cycle = e.result_cycle[key_of(0, row)];
    uint64_t take = e.xreq_take_cycles.size() == taken + 1 ? e.xreq_take_cycles.back() : 0;
    if (take == 0) e.fail("translation predict not taken once", std::to_string(e.xreq_take_cycles.size() - taken));
    if (e.xlat_aged != aged_before + 1) e.fail("translation predict not taken as an aged head ahead of the data head", "");
    if (take < free_cycle) e.fail("translation predict taken before the training result", std::to_string(free_cycle - take));
    if (take > free_cycle + 4) e.fail("translation predict held after the training result", std::to_string(take - free_cycle));
    if (e.xreq_missed != 0) e.fail("translation head left waiting in a free cycle", std::to_string(e.xreq_missed));
    if (e.xtake_age < XLAT_AGE) e.fail("translation predict taken before it was aged", std::to_string(e.xtake_age));
    printf("  training result at %llu, aged translation predict taken at %llu\n", (unsigned long long)free_cycle,
           (unsigned long long)take);
    report(res, e, ok);
}

static void test_xlat_aged_busy_row_order(Result &res) {
    Env e("xlat_aged_busy_row_order", 43, aged_busy_knobs());
    aged_busy_row(e, (2u << 7) | 62, 1000, 200);
    bool ok = e.run();
    if (ok) ok = e.flush_and_compare(1);
    check_xlat_balance(e);
    if (e.watch_wait < 50) e.fail("cycles of a younger data request of the row held beside the aged head", std::to_string(e.watch_wait));
    if (e.watch_data < 120) e.fail("data requests admitted beside an aged head of a busy row", std::to_string(e.watch_data));
    if (e.xlat_in_place != 1) e.fail("translation predict not taken in place of the held data head", std::to_string(e.xlat_in_place));
    printf("  data requests admitted beside the aged head %llu, younger request of the row held %llu cycles\n",
           (unsigned long long)e.watch_data, (unsigned long long)e.watch_wait);
    report(res, e, ok);
}

// In sampled mode a training that misses is not installed. Its fill is
// trained on the way, and only a changed row is written to memory. A predict
// behind a changed row is served from the writeback buffer while the write is
// outstanding, and one behind an unchanged row reads memory again.
static void test_sampled_write_around(Result &res) {
    Knobs k;
    k.mem_lat_min = 400;
    k.mem_lat_max = 400;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.fill_req_ready_pct = 100;
    k.sampled = true;
    Env e("sampled_training_written_around", 61, k);
    struct Case {
        const char *what;
        unsigned seq;
        bool foreign;
        bool changed;
    };
    // Seqs chosen for the stand-in outcome: 9k+4 unchanged, otherwise changed
    const Case cases[] = {{"changed", 100, false, true},
                          {"unchanged", 103 * 9 + 4, false, false},
                          {"discarded", 300, true, false}};
    unsigned set = 50;
    bool ok = true;
    for (const Case &c : cases) {
        unsigned row = (9 << 7) | set++;
        unsigned tag = default_tag(0, row);
        e.seq = c.seq;
        unsigned accesses = e.pmu[PMU_DATA_ACCESS];
        unsigned writes = e.writes_seen;
        unsigned fills = e.fills_seen;
        e.stim.push_back({OP_TRAIN, 0, row, c.foreign ? tag ^ 0x33333 : tag, 1, 0, 0});
        ok = e.run();
        for (int i = 0; ok && i < 20; i++) e.step();
        accesses = e.pmu[PMU_DATA_ACCESS] - accesses;
        writes = e.writes_seen - writes;
        e.stim.push_back({OP_PREDICT, 0, row, tag, 1, 0});
        if (ok) ok = e.run();
        fills = e.fills_seen - fills;
        printf("  %s: data-array accesses %u, row writes %u, fills with the predict behind it %u\n", c.what,
               accesses, writes, fills);
        if (accesses != 0) e.fail("data-array accesses of a written-around training", c.what);
        if (writes != (c.changed ? 1u : 0u)) e.fail("row writes of a written-around training", c.what);
        if (fills != (c.changed ? 1u : 2u)) e.fail("fills of a written-around row and a predict behind it", c.what);
        if (!ok) break;
    }
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// A sampled training miss joined by another request. One that joins before
// the fill is installed as in full mode. One that joins while the training
// is in the row update waits, and the trained row is then installed, dirty
// if the training changed it, with no row write until the flush. The join
// time is swept because the window is a few tens of cycles wide.
static void test_sampled_join(Result &res) {
    Knobs k;
    k.mem_lat_min = 200;
    k.mem_lat_max = 200;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.fill_req_ready_pct = 100;
    k.upd_lat = 40;
    k.sampled = true;
    Env e("sampled_training_joined_by_another_request", 62, k);
    bool ok = true;

    // Joined before the fill: installed, and a later predict hits
    unsigned row = (11 << 7) | 5;
    unsigned tag = default_tag(0, row);
    e.seq = 500;
    e.stim.push_back({OP_TRAIN, 0, row, tag, 1, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, row, tag, 1, 0});
    ok = e.run();
    e.stim.push_back({OP_PREDICT, 0, row, tag, 1, 0});
    if (ok) ok = e.run();
    if (ok && e.fills_seen != 1) e.fail("a row joined before its fill was not installed", std::to_string(e.fills_seen));
    if (ok && e.writes_seen != 0) e.fail("a row joined before its fill was written around", "");

    // Joined during the write-around, by a predict or by a training
    unsigned installed[2] = {0, 0};
    unsigned set = 20;
    for (int joiner = 0; ok && joiner < 2; joiner++) {
        for (int gap = 190; ok && gap <= 270; gap += 5) {
            row = (12 << 7) | set++;
            tag = default_tag(0, row);
            // Both trainings change the row (seq mod 9 is 6 and 7)
            e.seq = 600 + 9 * (unsigned)set;
            unsigned accesses = e.pmu[PMU_DATA_ACCESS];
            unsigned writes = e.writes_seen;
            e.stim.push_back({OP_TRAIN, 0, row, tag, 1, 0, 0});
            e.stim.push_back({joiner ? OP_TRAIN : OP_PREDICT, 0, row, tag, 1, gap, 0});
            ok = e.run();
            for (int i = 0; ok && i < 20; i++) e.step();
            accesses = e.pmu[PMU_DATA_ACCESS] - accesses;
            writes = e.writes_seen - writes;
            // The install write, and for a training the write of its result. A
            // join before the fill costs one more access, a read behind the
            // installing training, and a join after the row was written around
            // leaves a row write.
            if (writes == 0 && accesses == 1u + (unsigned)joiner) installed[joiner]++;
        }
    }
    printf("  rows installed after a write-around: joined by a predict %u, by a training %u\n", installed[0],
           installed[1]);
    if (ok && (installed[0] == 0 || installed[1] == 0)) e.fail("no join during a write-around was seen", "");
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

// =============================================================================
// Write-around decided at fill entry
// =============================================================================
// A sampled training miss whose fill enters S1 with every writeback entry
// taken and a changed result on the array port. The fill must be installed,
// although an entry frees in the next cycle while it still waits for the port.
// Writes are held by the test, a hit training's result is released in the
// entry cycle, and one write response in the same cycle.
static unsigned changed_seq(unsigned s) {
    while (train_outcome(s) != CHANGED) s++;
    return s;
}

static void hold_writes(Env &e) {
    for (WbPend &w : e.wbs) w.due = UINT64_MAX;
}

static void test_sampled_around_at_entry(Result &res) {
    Knobs k;
    k.mem_lat_min = 200;
    k.mem_lat_max = 200;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.fill_req_ready_pct = 100;
    k.wb_req_ready_pct = 100;
    Env e("sampled_around_decided_at_entry", 65, k);
    bool ok = true;

    // A cached row, installed in full mode
    const unsigned hit_row = (3u << 7) | 70;
    const unsigned hit_tag = default_tag(0, hit_row);
    e.seq = changed_seq(1000);
    e.stim.push_back({OP_TRAIN, 0, hit_row, hit_tag, 1, 0, 0});
    ok = e.run();

    // Every writeback entry taken by a written-around row
    e.k.sampled = true;
    for (unsigned i = 0; ok && i < NUM_WB_ENTRIES; i++) {
        unsigned row = (4u << 7) | (80 + i);
        e.seq = changed_seq(e.seq + 1);
        e.stim.push_back({OP_TRAIN, 0, row, default_tag(0, row), 1, 0, 0});
        ok = e.run();
        hold_writes(e);
    }
    if (ok && e.wbs.size() != NUM_WB_ENTRIES) e.fail("writeback entries not all taken", std::to_string(e.wbs.size()));

    // A hit training held in the engine, then the training miss. Both change
    // their rows.
    const unsigned set = 100;
    const unsigned row = (5u << 7) | set;
    e.probe_set = set % NUM_SETS;
    e.k.upd_lat = 1000000;
    e.seq = changed_seq(e.seq + 1);
    while (train_outcome(e.seq + 1) != CHANGED) e.seq = changed_seq(e.seq + 1);
    e.stim.push_back({OP_TRAIN, 0, hit_row, hit_tag, 1, 0, 0});
    e.stim.push_back({OP_TRAIN, 0, row, default_tag(0, row), 1, 0, 0});
    uint64_t start = e.cycle;
    while (ok && !e.dut->fill_first_o) {
        e.step();
        if (e.cycle - start > 2000) {
            e.fail("fill did not reach the lookup stage", "");
            ok = false;
        }
    }
    if (ok && (e.upd_pipe.size() != 1 || e.wbs.size() != NUM_WB_ENTRIES))
        e.fail("entry cycle not as planned", std::to_string(e.upd_pipe.size()) + " results, " + std::to_string(e.wbs.size()) + " writes");

    // Entry cycle: the held result takes the port, and a write response
    // frees an entry from the next cycle
    unsigned accesses = 0;
    unsigned writes = e.writes_seen;
    if (ok) {
        e.upd_hist[e.upd_pipe.front()].out_cycle = e.cycle;
        e.k.upd_lat = 5;
        e.wbs.front().due = e.cycle;
        accesses = e.pmu[PMU_DATA_ACCESS];
        ok = e.run();
        accesses = e.pmu[PMU_DATA_ACCESS] - accesses;
        writes = e.writes_seen - writes;
    }
    unsigned valid = count_ways(e.dut->probe_valid_o);
    printf("  from the entry: data-array accesses %u, row writes %u, valid ways of the set %u\n", accesses, writes,
           valid);

    // The hit training's result write and the install
    if (ok && accesses != 2) e.fail("data-array accesses from the fill entry", std::to_string(accesses));
    if (ok && writes != 0) e.fail("row written to memory instead of installed", std::to_string(writes));
    if (ok && valid != 1) e.fail("fill not installed in its set", std::to_string(valid));

    for (WbPend &w : e.wbs) w.due = e.cycle;
    if (ok) ok = e.flush_and_compare(1);
    report(res, e, ok);
}

static std::string g_filter;

// =============================================================================
// Fill register hold under a stream of requests of its row
// =============================================================================
// Row A misses and its read returns first, then row B misses and its read
// returns while A holds the fill register. Requests of A then keep arriving,
// and B's returned fill must be taken within the bound of the design notes:
// three cycles to install A, REPLAY_DEPTH plus two to drain its closed list
// and one to load B. A training among the waiters adds up to one row update
// turn per replay.
#ifdef WRY_SIZE_LAYOUT
static constexpr uint64_t REPLAY_SLOTS = 8;
#else
static constexpr uint64_t REPLAY_SLOTS = 32;
#endif
static constexpr uint64_t FILL_WAIT_BOUND = REPLAY_SLOTS + 6;
static constexpr int UPDATE_TURN = 5;

struct HotRowRun {
    uint64_t wait = 0;
    uint64_t answer = 0;
    unsigned hot_taken = 0;
};

static HotRowRun hot_row_run(Env &e, unsigned hot, unsigned cold, int count, int gap, int train_every) {
    HotRowRun r;
    e.stim.push_back({OP_PREDICT, 0, hot, default_tag(0, hot), 0, 0, 0});
    e.stim.push_back({OP_PREDICT, 0, cold, default_tag(0, cold), 0, 0, 0});
    for (int i = 0; i < count; i++) {
        bool train = train_every > 0 && i % train_every == train_every - 1;
        e.stim.push_back({train ? OP_TRAIN : OP_PREDICT, 0, hot, default_tag(0, hot), 0, gap, 0});
    }
    unsigned first_seq = e.seq;
    unsigned cold_seq = e.seq + 1;
    uint64_t due = 0;
    uint64_t start = e.cycle;
    uint64_t limit = (uint64_t)count * (gap + 4) + 20000;
    while (!e.idle() && e.cycle - start < limit) {
        e.step();
        bool cold_queued = false;
        for (const FillPend &f : e.fills) {
            if (f.row == cold) {
                cold_queued = true;
                due = f.due;
            }
        }
        bool cold_shown = e.fill_rsp_active && e.fill_rsp_cur.row == cold;
        if (due && !cold_queued && !cold_shown && r.wait == 0) r.wait = e.cycle - due;
        if (r.answer == 0 && e.accept_cycle.count(cold_seq) && !e.pred_exp.count(cold_seq))
            r.answer = e.cycle - e.accept_cycle[cold_seq];
    }
    if (!e.idle()) e.fail("hot row run did not finish", std::to_string(e.cycle - start));
    r.hot_taken = e.seq - first_seq - 1;
    for (int i = 0; i < 50; i++) e.step();
    return r;
}

static void test_hot_row_fill_wait(Result &res) {
    Knobs k;
    k.mem_lat_min = 100;
    k.mem_lat_max = 100;
    k.pred_ready_pct = 100;
    k.upd_ready_pct = 100;
    k.fill_req_ready_pct = 100;
    k.wb_req_ready_pct = 100;
    Env e("hot_row_fill_wait", 71, k);
    struct Case {
        const char *what;
        int count;
        int gap;
        int train_every;
    };
    const Case cases[] = {{"back-to-back predicts", 2000, 0, 0},
                          {"one predict every 4 cycles", 1000, 3, 0},
                          {"predicts and trainings", 2000, 0, 3}};
    unsigned set = 30;
    for (const Case &c : cases) {
        unsigned hot = (5u << 7) | set;
        unsigned cold = (9u << 7) | (set + 40);
        set++;
        HotRowRun r = hot_row_run(e, hot, cold, c.count, c.gap, c.train_every);
        uint64_t bound = FILL_WAIT_BOUND + (c.train_every ? REPLAY_SLOTS * (uint64_t)(k.upd_lat + UPDATE_TURN) : 0);
        printf("  %s: hot requests taken %u, fill of the other row waited %llu cycles (bound %llu), "
               "its predict answered after %llu cycles\n",
               c.what, r.hot_taken, (unsigned long long)r.wait, (unsigned long long)bound,
               (unsigned long long)r.answer);
        if (r.wait > bound) e.fail("returned fill held past its bound", c.what);
        if ((int)r.hot_taken != c.count + 1) e.fail("hot row requests taken", std::to_string(r.hot_taken));
    }
    e.flush_and_compare(1);
    report(res, e, true);
}

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    if (argc > 1 && argv[1][0] != '+') g_filter = argv[1];
    Result res;
    auto want = [](const char *n) { return g_filter.empty() || std::string(n).find(g_filter) != std::string::npos; };
    Knobs k;
    if (want("random_conflicts")) test_random(res, "random_conflicts", 1, 40, 3, k);
    Knobs tight = k;
    tight.pred_ready_pct = 60;
    tight.upd_ready_pct = 50;
    tight.wb_req_ready_pct = 30;
    tight.fill_req_ready_pct = 40;
    if (want("random_backpressure")) test_random(res, "random_backpressure", 2, 60, 2, tight);
    Knobs fast = k;
    fast.mem_lat_min = 40;
    fast.mem_lat_max = 60;
    fast.upd_lat = 2;
    if (want("random_fast_memory")) test_random(res, "random_fast_memory", 3, 24, 1, fast);
    if (want("replay_full")) test_replay_full(res);
    if (want("forwarding")) test_forwarding(res);
    if (want("training_during_fill")) test_train_during_fill(res);
    if (want("training_behind_fill")) test_train_behind_fill(res);
    if (want("one_install")) test_train_burst_fill(res);
    if (want("tag_behind_fill")) test_new_tag_behind_fill(res);
    if (want("writeback_buffer")) test_wb_forward(res);
    if (want("clean_victim")) test_clean_victim(res);
    if (want("mdpf_drop")) test_mdpf_drop(res);
    if (want("mdpf_drop")) test_mdpf_drop_waiting(res);
    if (want("fence")) test_fence(res);
    if (want("hit_latency")) test_hit_latency(res);
    if (want("fill_error")) test_fill_error(res);
    if (want("flush_under_traffic")) test_flush_under_traffic(res);
    if (want("invalidate_drop")) test_invalidate_drop(res);
    if (want("false_member")) test_false_member(res);
    if (want("wb_discard_once")) test_wb_discard_once(res);
    if (want("fence_before_install")) test_fenced_install(res);
    if (want("wb_discard_overlap")) test_wb_discard_overlap(res);
    if (want("xlat_admission")) test_xlat_admission(res);
    if (want("xlat_same_row")) test_xlat_same_row(res);
    if (want("xlat_write_yield")) test_xlat_write_yield(res);
    if (want("xlat_done")) test_xlat_done(res);
    if (want("xlat_bus_error")) test_xlat_bus_error(res);
    if (want("random_both_classes")) test_xlat_random(res);
    if (want("xlat_order_one_row")) test_xlat_order_one_row(res);
    if (want("random_order_both_classes")) test_xlat_order_random(res);
    if (want("xlat_aged_busy_data")) test_xlat_aged_busy_data(res);
    if (want("xlat_aged_held")) test_xlat_aged_held(res);
    if (want("xlat_aged_busy_row_data_flows")) test_xlat_aged_busy_row_flow(res);
    if (want("xlat_aged_busy_row_first_free")) test_xlat_aged_busy_row_first(res);
    if (want("xlat_aged_busy_row_order")) test_xlat_aged_busy_row_order(res);
    if (want("sampled_training_written_around")) test_sampled_write_around(res);
    if (want("sampled_training_joined")) test_sampled_join(res);
    if (want("sampled_around_decided_at_entry")) test_sampled_around_at_entry(res);
    Knobs sampled = k;
    sampled.sampled = true;
    if (want("random_sampled")) test_random(res, "random_sampled", 63, 40, 3, sampled);
    Knobs sampled_tight = tight;
    sampled_tight.sampled = true;
    if (want("random_sampled_backpressure")) test_random(res, "random_sampled_backpressure", 64, 60, 2, sampled_tight);
    if (want("hot_row_fill_wait")) test_hot_row_fill_wait(res);
    printf("%d passed, %d failed\n", res.passed, res.failed);
    return res.failed ? 1 : 0;
}
