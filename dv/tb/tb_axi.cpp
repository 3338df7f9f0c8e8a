// =============================================================================
// tb_axi.cpp : AXI4 subordinate memory model with protocol checks
// =============================================================================
#include "tb_axi.h"

#include <algorithm>

namespace {

constexpr unsigned kOkay    = 0;
constexpr unsigned kSlvErr  = 2;
constexpr unsigned kMaxRead = 16;
constexpr unsigned kMaxWrite = 8;

}  // namespace

void AxiMem::configure(const AxiConfig& config, uint64_t seed) {
  config_ = config;
  rng_.seed(seed ^ 0xa71d0beefull);
}

void AxiMem::set_region(unsigned part, uint64_t base, unsigned size) {
  regions_[part & 3] = {true, base, size};
}

void AxiMem::violation(const std::string& text) {
  if (error_.empty()) error_ = text;
}

int AxiMem::part_of(uint64_t address) const {
  for (unsigned p = 0; p < 4; p++) {
    const Region& region = regions_[p];
    if (region.valid && address >= region.base &&
        address < region.base + (uint64_t(64) << region.size)) {
      return int(p);
    }
  }
  return -1;
}

uint64_t AxiMem::row_index(unsigned part, uint64_t address) const {
  return (address - regions_[part & 3].base) >> 6;
}

RowBytes AxiMem::read_row(uint64_t address) const {
  auto found = memory_.find(address >> 6);
  if (found == memory_.end()) return RowBytes{};
  return found->second;
}

// Burst shape, alignment and region of one request
void AxiMem::check_address(const char* channel, uint64_t address, unsigned len,
                           unsigned size, unsigned burst, unsigned cache, unsigned prot) {
  if (len != 3 || size != 4 || burst != 1) {
    violation(strf("axi: %s burst shape len %u size %u burst %u, expected 3 4 1",
                   channel, len, size, burst));
  }
  if (cache != 3 || prot != 2) {
    violation(strf("axi: %s cache %x prot %x, expected 3 and 2", channel, cache, prot));
  }
  if (address & 63) violation(strf("axi: %s address %011llx not row aligned", channel,
                                   (unsigned long long)address));
  if (address >> 44) violation(strf("axi: %s address %llx over 44 bits", channel,
                                    (unsigned long long)address));
  if (part_of(address) < 0) {
    violation(strf("axi: %s address %011llx outside every partition region", channel,
                   (unsigned long long)address));
  }
}

// =============================================================================
// Handshakes at one edge
// =============================================================================

void AxiMem::edge(const AxiPins& pins, uint64_t now) {
  // Valid held with stable payload until the handshake, judged against the
  // ready presented in the previous cycle
  if (last_pins_.arvalid && !last_ready_.arready) {
    if (!pins.arvalid) violation("axi: arvalid dropped before arready");
    else if (pins.araddr != last_pins_.araddr || pins.arid != last_pins_.arid)
      violation("axi: AR payload changed while waiting");
  }
  if (last_pins_.awvalid && !last_ready_.awready) {
    if (!pins.awvalid) violation("axi: awvalid dropped before awready");
    else if (pins.awaddr != last_pins_.awaddr || pins.awid != last_pins_.awid)
      violation("axi: AW payload changed while waiting");
  }
  if (last_pins_.wvalid && !last_ready_.wready) {
    if (!pins.wvalid) violation("axi: wvalid dropped before wready");
    else if (pins.wdata != last_pins_.wdata || pins.wlast != last_pins_.wlast)
      violation("axi: W payload changed while waiting");
  }
  last_pins_  = pins;
  last_ready_ = out_;
  if (pins.awvalid && !aw_waiting_) aw_raised_ = now;
  aw_waiting_ = pins.awvalid && !out_.awready;
  stats_.handshakes += (pins.arvalid && out_.arready) + (pins.awvalid && out_.awready) +
                       (pins.wvalid && out_.wready) + (out_.bvalid && pins.bready) +
                       (out_.rvalid && pins.rready);

  // Read address
  if (pins.arvalid && out_.arready) {
    check_address("AR", pins.araddr, pins.arlen, pins.arsize, pins.arburst, pins.arcache,
                  pins.arprot);
    uint64_t row = pins.araddr >> 6;
    for (const Write& write : writes_) {
      if (write.have_address && (write.address >> 6) == row) {
        violation(strf("axi: read of row %011llx issued while its write (AWID %u) is outstanding",
                       (unsigned long long)pins.araddr, write.id));
      }
    }
    for (const Read& read : reads_) {
      if ((read.address >> 6) == row) {
        violation(strf("axi: two reads of row %011llx outstanding",
                       (unsigned long long)pins.araddr));
      }
    }
    if (reads_.size() >= kMaxRead) violation("axi: more than 16 reads outstanding");
    if (!writes_.empty()) stats_.overlap_reads++;
    stats_.reads++;
    bool error = (config_.error_read > 0 && long(stats_.reads) == config_.error_read) ||
                 rng_.chance(config_.error_rate);
    uint64_t required = issued_version_.count(row) ? issued_version_[row] : 0;
    uint64_t version  = held_version_.count(row) ? held_version_[row] : 0;
    if (required) stats_.reads_after_write++;
    if (version < required && stats_.stale_reads++ == 0) {
      stale_read_ = strf("cycle %llu: read of row %011llx returns the data of write %llu, but write %llu "
                         "of the row was issued on AW before it", (unsigned long long)now,
                         (unsigned long long)pins.araddr, (unsigned long long)version,
                         (unsigned long long)required);
    }
    Read read{pins.arid, pins.araddr, now + rng_.range(config_.latency_min, config_.latency_max),
              0, error, read_row(pins.araddr), version, required};
    reads_.push_back(read);
    stats_.max_reads = std::max(stats_.max_reads, unsigned(reads_.size()));
    if (on_read) on_read(pins.araddr, now);
  }

  // Write address
  if (pins.awvalid && out_.awready) {
    check_address("AW", pins.awaddr, pins.awlen, pins.awsize, pins.awburst, pins.awcache,
                  pins.awprot);
    uint64_t row = pins.awaddr >> 6;
    for (const Write& write : writes_) {
      if (write.have_address && (write.address >> 6) == row) {
        violation(strf("axi: two writes of row %011llx outstanding",
                       (unsigned long long)pins.awaddr));
      }
    }
    unsigned addressed = 0;
    for (const Write& write : writes_) addressed += write.have_address;
    if (addressed >= kMaxWrite) violation("axi: more than 8 writes outstanding");
    stats_.writes++;
    bool error = (config_.error_write > 0 && long(stats_.writes) == config_.error_write) ||
                 rng_.chance(config_.error_rate);

    // Attach to the oldest write that arrived as data first, else a new one
    Write* target = nullptr;
    for (Write& write : writes_) {
      if (!write.have_address) {
        target = &write;
        break;
      }
    }
    if (!target) {
      writes_.push_back(Write());
      target = &writes_.back();
    }
    int part = part_of(pins.awaddr);
    if (part >= 0 && fence_from_[part] != kNoFence) {
      if (aw_raised_ >= fence_from_[part]) {
        if (stats_.fenced_writes++ == 0) {
          fence_error_ = strf("cycle %llu: write of row %011llx of partition %d raised on AW at cycle %llu, "
                              "fenced from cycle %llu", (unsigned long long)now,
                              (unsigned long long)pins.awaddr, part, (unsigned long long)aw_raised_,
                              (unsigned long long)fence_from_[part]);
        }
      } else if (now >= fence_from_[part]) {
        stats_.late_fenced++;
      }
    }
    target->version      = ++issued_version_[row];
    target->id           = pins.awid;
    target->address      = pins.awaddr;
    target->have_address = true;
    target->error        = error;
    stats_.max_writes = std::max(stats_.max_writes, addressed + 1);
    while (!beats_.empty() && target->beats.size() < 4) {
      auto beat = beats_.front();
      beats_.pop_front();
      target->beats.push_back(beat.first);
      if (beat.second != (target->beats.size() == 4)) violation("axi: WLAST not on beat 4");
    }
    if (target->beats.size() == 4) finish_write(*target, now);
  }

  // Write data
  if (pins.wvalid && out_.wready) {
    if (pins.wstrb != 0xffff) violation(strf("axi: WSTRB %04x, expected all ones", pins.wstrb));
    take_beat(pins.wdata, pins.wlast, now);
  }

  // Write response
  if (out_.bvalid && pins.bready && b_current_ >= 0) {
    Write write = writes_[size_t(b_current_)];
    writes_.erase(writes_.begin() + b_current_);
    b_current_ = -1;
    stats_.responses++;
    apply_write(write);
    if (write.error) {
      stats_.errors++;
      if (on_error) on_error(write.address, true, now);
    }
  }

  // Read data
  if (out_.rvalid && pins.rready && r_current_ >= 0) {
    Read& read = reads_[size_t(r_current_)];
    read.beat++;
    r_mid_burst_ = read.beat < 4;
    if (read.beat == 4) {
      if (read.error) {
        stats_.errors++;
        if (on_error) on_error(read.address, false, now);
      }
      reads_.erase(reads_.begin() + r_current_);
    }
    r_current_ = -1;
  }
}

void AxiMem::take_beat(const std::array<uint32_t, 4>& data, bool last, uint64_t now) {
  for (Write& write : writes_) {
    if (write.have_address && write.beats.size() < 4) {
      write.beats.push_back(data);
      if (last != (write.beats.size() == 4)) violation("axi: WLAST not on beat 4");
      if (write.beats.size() == 4) finish_write(write, now);
      return;
    }
  }
  beats_.push_back({data, last});
  if (beats_.size() > 4 * kMaxWrite) violation("axi: W beats far ahead of AW");
}

RowBytes AxiMem::beats_to_row(const Write& write) const {
  RowBytes row{};
  for (unsigned b = 0; b < 4 && b < write.beats.size(); b++) {
    for (unsigned w = 0; w < 4; w++) {
      for (unsigned byte = 0; byte < 4; byte++) {
        row[b * 16 + w * 4 + byte] = uint8_t(write.beats[b][w] >> (8 * byte));
      }
    }
  }
  return row;
}

// The row is compared once all beats are in, and reaches the memory only
// with its response. A read issued between the two returns the old row,
// which a memory may do, so the design must wait for B.
void AxiMem::finish_write(Write& write, uint64_t now) {
  write.complete = true;
  write.due      = now + rng_.range(config_.latency_min, config_.latency_max);
  if (on_write) on_write(write.address, beats_to_row(write), !write.error, now);
}

void AxiMem::apply_write(const Write& write) {
  uint64_t row = write.address >> 6;
  if (!write.error) memory_[row] = beats_to_row(write);
  uint64_t& held = held_version_[row];
  held = std::max(held, write.version);
}

void AxiMem::fence_writes(unsigned part, uint64_t from_edge) {
  uint64_t& from = fence_from_[part & 3];
  from = std::min(from, from_edge);
}

// =============================================================================
// Drive for the next cycle
// =============================================================================

void AxiMem::drive(uint64_t now) {
  out_.arready = rng_.chance(config_.ready);
  out_.awready = rng_.chance(config_.ready);
  out_.wready  = rng_.chance(config_.ready);

  // Read beats, interleaved across IDs, oldest read of each ID only
  if (r_current_ < 0 && rng_.chance(config_.valid)) {
    std::vector<int> eligible;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due > now) continue;
      bool older = false;
      for (size_t j = 0; j < i; j++) older |= reads_[j].id == reads_[i].id;
      if (!older) eligible.push_back(int(i));
    }
    if (!eligible.empty()) r_current_ = eligible[rng_.range(0, eligible.size() - 1)];
  }
  out_.rvalid = r_current_ >= 0;
  if (out_.rvalid) {
    const Read& read = reads_[size_t(r_current_)];
    if (r_mid_burst_ && read.id != r_last_id_) stats_.interleaved++;
    r_last_id_ = read.id;
    out_.rid   = read.id;
    out_.rresp = read.error ? kSlvErr : kOkay;
    out_.rlast = read.beat == 3;
    for (unsigned w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (unsigned byte = 0; byte < 4; byte++) {
        word |= uint32_t(read.data[read.beat * 16 + w * 4 + byte]) << (8 * byte);
      }
      out_.rdata[w] = word;
    }
  }

  // Write responses, any order across IDs
  if (b_current_ < 0 && rng_.chance(config_.valid)) {
    std::vector<int> eligible;
    for (size_t i = 0; i < writes_.size(); i++) {
      if (!writes_[i].complete || writes_[i].due > now) continue;
      bool older = false;
      for (size_t j = 0; j < i; j++) older |= writes_[j].have_address && writes_[j].id == writes_[i].id;
      if (!older) eligible.push_back(int(i));
    }
    if (!eligible.empty()) b_current_ = eligible[rng_.range(0, eligible.size() - 1)];
  }
  out_.bvalid = b_current_ >= 0;
  if (out_.bvalid) {
    out_.bid   = writes_[size_t(b_current_)].id;
    out_.bresp = writes_[size_t(b_current_)].error ? kSlvErr : kOkay;
  }
}

void AxiMem::reset() {
  for (const Write& write : writes_) {
    if (!write.have_address) continue;
    if (write.complete) apply_write(write);
    else issued_version_[write.address >> 6] = held_version_[write.address >> 6];
  }
  fence_from_ = {{kNoFence, kNoFence, kNoFence, kNoFence}};
  aw_waiting_ = false;
  reads_.clear();
  writes_.clear();
  beats_.clear();
  r_current_   = -1;
  b_current_   = -1;
  r_mid_burst_ = false;
  last_pins_   = AxiPins();
  last_ready_  = AxiDrive();
  out_         = AxiDrive();
}
