// =============================================================================
// wry_tb.cpp : command line of the top-level testbench
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_env.h"

#ifndef TB_BUILD
#define TB_BUILD "full"
#endif

namespace {

void usage() {
  printf(
    "usage: wry_tb [options] [+verilator+...]\n"
    "  --test NAME          run (default), efficiency, throughput, latency, throttle,\n"
    "                       throttle_rated,\n"
    "                       reset, reset_axi, bus_error, walk, invalidate, registers,\n"
    "                       method, part_move, relearn, burst_loop, burst_pcs,\n"
    "                       row_order, stale_lower, realloc_wrap, realloc_wrap_part,\n"
    "                       flush_error, credit_hold, credit_lower, credit_raise\n"
    "  --gen SPEC           trace, e.g. listwalk:nodes=65536:pcs=32:passes=16\n"
    "                       generators: listwalk interleave tree hash alias selfloop\n"
    "                       shared random phase conflict blend stagger\n"
    "  --seed N             seed of the trace and every port model\n"
    "  --hist N --sparsity N --batch N --degree N --order conf|context\n"
    "  --thin-frac N --prune-limit N\n"
    "  --throttle 0|1 --mdpf 0|1 --probe 0|1 --secure 0|1   CTRL bits\n"
    "  --credits N --stale N --mdpf-wait N                  ISSUE fields\n"
    "  --issue-write N      ISSUE value that the credit tests write\n"
    "  --epoch-len N --rotate N --decay-shift N --part-size N\n"
    "  --pace SPEC          dep (default), every:N, burst:N:GAP or random:P\n"
    "  --hit-lat N          L2 hit latency seen by a dependent access (default 12)\n"
    "  --axi-lat MIN:MAX    memory latency in cycles (default 40:400)\n"
    "  --axi-ready P        AR, AW and W ready probability (default 0.7)\n"
    "  --axi-valid P        R and B valid probability when due (default 0.8)\n"
    "  --axi-err KIND:N     read:N or write:N answers the Nth with SLVERR, rate:P\n"
    "  --l2-kb N            L2 size (default 2048)\n"
    "  --l2-bypass          every demand is a miss event\n"
    "  --pf-lat MIN:MAX     prefetch fill latency (default 80:200)\n"
    "  --probe-lat N        probe answer latency (default 1)\n"
    "  --credit-lat MIN:MAX credit return after a prefetch transfer (default with the fill)\n"
    "  --pf-ready P --probe-ready P\n"
    "  --window N           passes counted as steady state (default 8)\n"
    "  --full-from N        fail unless pass N (1-based) and later run in full mode and prefetch\n"
    "  --max-drops N        fail once more than N accesses are dropped\n"
    "  --min-shed N         fail unless at least N requests are shed at the PC table\n"
    "  --min-shed-batch N   fail unless at least N batch triggers are shed\n"
    "  --min-head-waits N   fail unless obs_req_o must show the request queue head waiting at\n"
    "                       admission (a head not popped) in at least N cycles\n"
    "  --min-taken N        fail unless the model judges at least N rows stale at a taken key-list slot\n"
    "  --min-pf N           fail unless the L2 takes at least N prefetches\n"
    "  --reallocs N         realloc_wrap: the owner of the Nth reallocation of the way repeats the lines (16)\n"
    "  --phase-offset N     throttle test: the uncorrelated phase starts N events into an epoch\n"
    "  --flush-check        flush every partition at the end, compare DRAM with the model\n"
    "  --key-check          flush at the end, every new key's row holds its successors\n"
    "  --watchdog N         cycles without progress that fail a run (default 5000)\n"
    "  --max-cycles N       cycle limit\n"
    "  --target NAME        make target named beside every figure\n"
    "  --xgen SPEC          demand translations of the MMU, with the generators above\n"
    "                       (line as page number, PC as context identifier)\n"
    "  --xsame              translations repeat the data trace, pages equal to lines\n"
    "  --xpace SPEC         dep (default) or every:N for the MMU demands\n"
    "  --xlat-en 0|1        CTRL.XLAT_EN, set with --xgen by default\n"
    "  --mmu-ready P        mmu_pf_ready_i probability (default 1)\n"
    "  --walk-lat MIN:MAX   page walk latency (default 20:200)\n"
    "  --tlb-bypass         every translation misses the TLB\n"
    "  --min-xpf N          fail unless the MMU takes at least N translation prefetches\n"
    "  --min-xdrops N       fail unless at least N MMU events are dropped at a full skid buffer\n"
    "  --min-xshare N       fail unless 4 translation requests are in flight in at least N cycles\n"
    "  --min-xshed N        fail unless at least N translation requests are shed\n"
    "  --no-xdrops          fail on any MMU event dropped\n"
    "  --no-data-shed       fail on any data request shed after the first pass\n"
    "  --xreserved P        share of MMU demands followed by a type 3 event\n"
    "  --keep-going         record every failure and run on\n"
    "  --verbose --model-trace\n");
}

bool parse_pair(const char* text, unsigned& low, unsigned& high) {
  return sscanf(text, "%u:%u", &low, &high) == 2 && low <= high;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  options.build = TB_BUILD;
  bool bad = false;

  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+", 0) == 0) continue;
    if (arg == "--help" || arg == "-h") {
      usage();
      return 0;
    }
    if (arg == "--verbose") { options.verbose = true; continue; }
    if (arg == "--keep-going") { options.keep_going = true; continue; }
    if (arg == "--model-trace") { options.model_trace = true; continue; }
    if (arg == "--l2-bypass") { options.l2.bypass = true; continue; }
    if (arg == "--flush-check") { options.flush_check = true; continue; }
    if (arg == "--key-check") { options.key_check = true; continue; }
    if (arg == "--xsame") { options.xsame = true; continue; }
    if (arg == "--tlb-bypass") { options.mmu.bypass = true; continue; }
    if (arg == "--no-xdrops") { options.no_xdrops = true; continue; }
    if (arg == "--no-data-shed") { options.no_data_shed = true; continue; }
    if (i + 1 >= argc) {
      fprintf(stderr, "wry_tb: %s needs a value\n", arg.c_str());
      bad = true;
      break;
    }
    const char* value = argv[++i];
    long        number = strtol(value, nullptr, 0);
    if (arg == "--test") options.test = value;
    else if (arg == "--gen") options.gen = value;
    else if (arg == "--seed") options.seed = strtoull(value, nullptr, 0);
    else if (arg == "--hist") options.hist = unsigned(number);
    else if (arg == "--sparsity") options.sparsity = unsigned(number);
    else if (arg == "--batch") options.batch = unsigned(number);
    else if (arg == "--degree") options.degree = unsigned(number);
    else if (arg == "--order") {
      if (!strcmp(value, "context")) options.order_ctx = true;
      else if (!strcmp(value, "conf") || !strcmp(value, "confidence")) options.order_ctx = false;
      else bad = true;
    }
    else if (arg == "--thin-frac") options.thin_frac = number;
    else if (arg == "--prune-limit") options.prune_limit = number;
    else if (arg == "--throttle") options.throttle = int(number);
    else if (arg == "--mdpf") options.mdpf = int(number);
    else if (arg == "--probe") options.probe = int(number);
    else if (arg == "--secure") options.secure = int(number);
    else if (arg == "--credits") options.credits = number;
    else if (arg == "--stale") options.stale = number;
    else if (arg == "--mdpf-wait") options.mdpf_wait = number;
    else if (arg == "--issue-write") options.issue_write = number;
    else if (arg == "--epoch-len") options.epoch_len = number;
    else if (arg == "--rotate") options.rotate = number;
    else if (arg == "--decay-shift") options.decay_shift = number;
    else if (arg == "--part-size") options.part_size = number;
    else if (arg == "--pace") options.pace = value;
    else if (arg == "--axi-lat") bad |= !parse_pair(value, options.axi.latency_min, options.axi.latency_max);
    else if (arg == "--axi-ready") options.axi.ready = atof(value);
    else if (arg == "--axi-valid") options.axi.valid = atof(value);
    else if (arg == "--axi-err") {
      long n = 0;
      double p = 0;
      if (sscanf(value, "read:%ld", &n) == 1) options.axi.error_read = n;
      else if (sscanf(value, "write:%ld", &n) == 1) options.axi.error_write = n;
      else if (sscanf(value, "rate:%lf", &p) == 1) options.axi.error_rate = p;
      else bad = true;
    }
    else if (arg == "--l2-kb") options.l2.kbytes = unsigned(number);
    else if (arg == "--pf-lat") bad |= !parse_pair(value, options.l2.fill_min, options.l2.fill_max);
    else if (arg == "--probe-lat") options.l2.probe_latency = unsigned(number);
    else if (arg == "--credit-lat") bad |= !parse_pair(value, options.l2.credit_min, options.l2.credit_max);
    else if (arg == "--hit-lat") options.l2.hit_latency = unsigned(number);
    else if (arg == "--pf-ready") options.l2.pf_ready = atof(value);
    else if (arg == "--probe-ready") options.l2.probe_ready = atof(value);
    else if (arg == "--window") options.window = unsigned(number);
    else if (arg == "--full-from") options.full_from = unsigned(number);
    else if (arg == "--max-drops") options.max_drops = unsigned(number);
    else if (arg == "--min-shed") options.min_shed = unsigned(number);
    else if (arg == "--min-shed-batch") options.min_shed_batch = unsigned(number);
    else if (arg == "--min-head-waits") options.min_head_waits = unsigned(number);
    else if (arg == "--min-taken") options.min_taken = unsigned(number);
    else if (arg == "--min-pf") options.min_pf = unsigned(number);
    else if (arg == "--reallocs") options.reallocs = unsigned(number);
    else if (arg == "--phase-offset") options.phase_offset = number;
    else if (arg == "--watchdog") options.watchdog = unsigned(number);
    else if (arg == "--max-cycles") options.max_cycles = uint64_t(number);
    else if (arg == "--target") options.target = value;
    else if (arg == "--xgen") options.xgen = value;
    else if (arg == "--xpace") options.xpace = value;
    else if (arg == "--xlat-en") options.xlat_en = int(number);
    else if (arg == "--mmu-ready") options.mmu.pf_ready = atof(value);
    else if (arg == "--walk-lat") bad |= !parse_pair(value, options.mmu.walk_min, options.mmu.walk_max);
    else if (arg == "--min-xpf") options.min_xpf = unsigned(number);
    else if (arg == "--min-xdrops") options.min_xdrops = unsigned(number);
    else if (arg == "--min-xshare") options.min_xshare = unsigned(number);
    else if (arg == "--min-xshed") options.min_xshed = unsigned(number);
    else if (arg == "--xreserved") options.xreserved = atof(value);
    else {
      fprintf(stderr, "wry_tb: unknown option %s\n", arg.c_str());
      bad = true;
    }
  }
  if (bad) {
    usage();
    printf("result FAIL: bad command line\n");
    return 2;
  }

  Tb tb(options, argc, argv);
  return run_test(tb, options);
}
