#include "tb_traffic.h"

TxnPtr make_read(uint64_t addr, int len, int size, Burst burst, uint32_t id) {
  auto txn = std::make_shared<Txn>();
  txn->write = false;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->id = id;
  return txn;
}

TxnPtr make_write(Rng &rng, uint64_t addr, int len, int size, Burst burst, uint32_t id, int strobe_pct) {
  auto txn = make_read(addr, len, size, burst, id);
  txn->write = true;
  auto beats = burst_beats(addr, len, size, burst);
  for (auto &beat : beats) {
    BusData data;
    for (auto &byte : data) byte = uint8_t(rng.u64());
    uint32_t strb = 0;
    for (int lane = beat.lo; lane <= beat.hi; lane++)
      if (rng.pct(strobe_pct)) strb |= 1u << lane;
    txn->wdata.push_back(data);
    txn->wstrb.push_back(strb);
  }
  return txn;
}

TxnPtr make_full_line_write(Rng &rng, uint64_t line, uint32_t id) {
  return make_write(rng, line * kLineBytes, 1, 5, kIncr, id);
}

TxnPtr random_burst(Rng &rng, bool write, uint64_t base, uint64_t span, int max_beats) {
  for (;;) {
    int burst = int(rng.below(3));
    int size = rng.pct(50) ? 5 : int(rng.below(6));
    int len;
    if (burst == kWrap) len = (2 << rng.below(4)) - 1;
    else if (burst == kFixed) len = int(rng.below(16));
    else len = rng.pct(60) ? int(rng.below(8)) : int(rng.below(uint64_t(max_beats)));
    if (len + 1 > max_beats) len = max_beats - 1;
    uint64_t addr = base + rng.below(span);
    if (burst == kWrap) addr &= ~((1ULL << size) - 1);
    uint64_t bytes = uint64_t(len + 1) << size;
    if (addr + bytes > base + span) continue;
    if (!burst_legal(addr, len, size, burst, nullptr)) continue;
    auto txn = write ? make_write(rng, addr, len, size, Burst(burst), 0, rng.pct(70) ? 100 : 60)
                     : make_read(addr, len, size, Burst(burst));
    txn->id = uint32_t(rng.below(16));
    txn->cache = uint8_t(rng.below(16));
    txn->user = uint8_t(rng.below(16));
    return txn;
  }
}

const char *workload_name(Workload kind) {
  switch (kind) {
    case Workload::kFriendly: return "cache-friendly";
    case Workload::kFitting: return "cache-fitting";
    case Workload::kThrashing: return "thrashing";
    case Workload::kStreaming: return "streaming";
  }
  return "?";
}

// Friendly traffic reuses a small set at random; fitting and thrashing sweep
// a set smaller or larger than the cache; streaming never returns.
TxnPtr Traffic::next() {
  bool write = rng_.pct(cfg_.write_pct);
  uint64_t burst_bytes = uint64_t(cfg_.beats) * kBusBytes;
  uint64_t addr;
  int len = cfg_.beats - 1;
  switch (cfg_.kind) {
    case Workload::kFriendly:
      len = int(rng_.below(4));
      addr = cfg_.base + (rng_.below(cfg_.span / kBusBytes) * kBusBytes);
      if ((addr & 0xFFF) + uint64_t(len + 1) * kBusBytes > 0x1000) len = 0;
      break;
    case Workload::kFitting:
    case Workload::kThrashing:
      addr = cfg_.base + cursor_;
      cursor_ = (cursor_ + burst_bytes) % cfg_.span;
      break;
    case Workload::kStreaming:
    default:
      addr = cfg_.base + cursor_;
      cursor_ += burst_bytes;
      break;
  }
  TxnPtr txn = write ? make_write(rng_, addr, len, 5, kIncr) : make_read(addr, len, 5, kIncr);
  txn->id = uint32_t(rng_.below(uint64_t(cfg_.ids)));
  txn->user = cfg_.part;
  txn->cache = uint8_t((cfg_.read_alloc && !write ? 4 : 0) | (cfg_.write_alloc && write ? 8 : 0) | 2);
  return txn;
}
