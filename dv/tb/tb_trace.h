// =============================================================================
// tb_trace.h : demand access trace generators
// =============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>

#include "tb_util.h"

struct Access {
  uint64_t line;
  uint16_t pc;
  uint8_t  part;
  uint8_t  ns;
};

// Generator options as name:key=value:key=value
struct TraceSpec {
  std::string                        name;
  std::map<std::string, std::string> options;

  bool     parse(const std::string& text, std::string& error);
  uint64_t get(const std::string& key, uint64_t fallback) const;
};

class TraceGen {
public:
  virtual ~TraceGen() = default;

  // Next demand access, false once the trace is exhausted
  virtual bool next(Access& access) = 0;

  // Pass of the access last returned, and the number of passes
  virtual unsigned pass() const { return 0; }
  virtual unsigned passes() const { return 1; }

  // Phase of the access last returned (0 uncorrelated, 1 correlated)
  virtual unsigned phase() const { return 1; }

  // Accesses in the whole trace
  virtual uint64_t length() const = 0;
};

std::unique_ptr<TraceGen> make_trace(const std::string& text, uint64_t seed,
                                     std::string& error);

// PC hash of stream i, spread over the PC table sets unless same_set is given
uint16_t trace_pc(unsigned index, uint64_t seed, bool same_set);
