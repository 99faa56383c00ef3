#include "tb_mem.h"

#include "Vmxl_tb.h"

namespace {

struct MemRead {
  uint32_t id;
  uint64_t addr;
  int len, size, burst;
  uint64_t ready_at;
  Resp resp;                   // worst of the beats
  std::vector<Resp> beat_resp;
  int beat = 0;
  std::vector<Beat> beats;
  std::vector<BusData> snapshot;
};

struct MemWrite {
  uint32_t id;
  uint64_t addr;
  int len, size, burst;
  Resp resp = kOkay;
  int beats_in = 0;
  uint64_t ready_at = kNever;
  std::vector<BusData> data;
  std::vector<uint32_t> strb;
};

}  // namespace

class MemPort {
 public:
  MemPort(MemSystem &sys, Vmxl_tb *top, int index, uint64_t seed) : sys_(sys), top_(top), index_(index), rng_(seed) {}

  void drive();
  void sample(uint64_t now, bool in_reset);
  void flush();
  bool idle() const { return reads_.empty() && writes_.empty() && w_only_.empty() && bq_.empty(); }
  size_t reads_waiting() const { return reads_.size(); }
  size_t responses_waiting() const { return bq_.size(); }
  void describe() const {
    if (idle()) return;
    Log::info("  memory model %d: %zu reads to answer, %zu writes short of data, %zu W bursts ahead of AW, %zu B to send",
              index_, reads_.size(), writes_.size(), w_only_.size(), bq_.size());
  }

  uint64_t busy = 0, rbeats = 0, wbeats = 0, rbursts = 0, wbursts = 0, w_open = 0;

 private:
  Resp pick_resp(uint64_t addr, int bytes, bool write);
  void commit(MemWrite &write, uint64_t now);

  MemSystem &sys_;
  Vmxl_tb *top_;
  int index_;
  Rng rng_;
  std::list<MemRead> reads_;
  std::deque<MemWrite> writes_;   // AW seen, in AW order
  std::deque<MemWrite> w_only_;   // W beats ahead of their AW
  std::list<MemWrite> bq_;        // awaiting B
  MemRead *r_cur_ = nullptr;
  bool r_valid_ = false;
  uint32_t r_id_ = 0;
  MemWrite *b_cur_ = nullptr;
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
};

Resp MemPort::pick_resp(uint64_t addr, int bytes, bool write) {
  for (auto &region : sys_.regions) {
    if ((write ? region.writes : region.reads) && addr < region.hi && addr + bytes > region.lo) return region.resp;
  }
  int rate = write ? sys_.cfg.write_err_per_10k : sys_.cfg.read_err_per_10k;
  if (rate && int(rng_.below(10000)) < rate) return sys_.cfg.rate_err;
  return kOkay;
}

void MemPort::drive() {
  auto &cfg = sys_.cfg;
  int outstanding = int(reads_.size() + writes_.size() + bq_.size());
  ar_ready_ = !rng_.pct(cfg.ar_stall) && outstanding < cfg.max_outstanding && !((cfg.ar_hold >> index_) & 1);
  if (cfg.ar_period > 0 && ((cfg.ar_paced >> index_) & 1) && Log::now % uint64_t(cfg.ar_period) != 0)
    ar_ready_ = false;
  aw_ready_ = !rng_.pct(cfg.aw_stall) && outstanding < cfg.max_outstanding;
  if ((cfg.aw_hold >> index_) & 1) aw_ready_ = false;

  // R channel, held stable until accepted
  // A hold is tested after the gap draw, so that the random stream of every
  // other test stays as it was
  if (!r_valid_ && !rng_.pct(cfg.r_gap) && !((cfg.r_hold >> index_) & 1)) {
    MemRead *pick = nullptr;
    if (r_cur_ && !cfg.interleave) {
      pick = r_cur_;
    } else {
      std::vector<MemRead *> eligible;
      std::vector<uint32_t> seen;
      for (auto &read : reads_) {
        bool older_same_id = std::find(seen.begin(), seen.end(), read.id) != seen.end();
        seen.push_back(read.id);
        if (older_same_id || read.ready_at > Log::now) continue;
        if (!cfg.interleave && r_cur_ && &read != r_cur_) continue;
        eligible.push_back(&read);
        if (!cfg.out_of_order) break;
      }
      if (!cfg.out_of_order && !eligible.empty() && eligible[0] != &reads_.front()) eligible.clear();
      if (!eligible.empty()) pick = eligible[rng_.below(eligible.size())];
    }
    if (pick) {
      r_cur_ = pick;
      r_valid_ = true;
      // The whole burst is read at its first beat, which keeps every line
      // piece atomic when the harness runs against the pass-through double
      if (pick->snapshot.empty()) {
        for (auto &beat : pick->beats) {
          uint64_t base = beat.addr & ~uint64_t(kBusBytes - 1);
          BusData bytes;
          for (int b = 0; b < kBusBytes; b++) bytes[b] = sys_.image.read(base + b);
          pick->snapshot.push_back(bytes);
        }
      }
      auto &data = top_->m_r_data[index_];
      for (int word = 0; word < kBusBytes / 4; word++) {
        uint32_t value = 0;
        for (int b = 0; b < 4; b++) value |= uint32_t(pick->snapshot[pick->beat][word * 4 + b]) << (8 * b);
        if (pick->beat_resp[pick->beat] != kOkay) value = uint32_t(rng_.u64());
        data[word] = value;
      }
      top_->m_r_id[index_] = pick->id;
      top_->m_r_resp[index_] = pick->beat_resp[pick->beat];
      top_->m_r_last[index_] = pick->beat == pick->len;
    }
  }
  top_->m_r_valid[index_] = r_valid_;

  w_ready_ = !rng_.pct(cfg.w_stall) && !(cfg.shared_bus && r_valid_);
  if ((cfg.w_hold >> index_) & 1) w_ready_ = false;
  if (cfg.w_period > 0 && int(Log::now % uint64_t(cfg.w_period)) < cfg.w_low) w_ready_ = false;

  // B channel, per-ID order
  if (!b_cur_ && !rng_.pct(cfg.b_gap) && !((cfg.b_hold >> index_) & 1)) {
    std::vector<MemWrite *> eligible;
    std::vector<uint32_t> seen;
    for (auto &write : bq_) {
      bool older_same_id = std::find(seen.begin(), seen.end(), write.id) != seen.end();
      seen.push_back(write.id);
      if (older_same_id || write.ready_at > Log::now) continue;
      eligible.push_back(&write);
      if (!cfg.out_of_order) break;
    }
    if (!cfg.out_of_order && !eligible.empty() && eligible[0] != &bq_.front()) eligible.clear();
    if (!eligible.empty()) {
      b_cur_ = eligible[rng_.below(eligible.size())];
      top_->m_b_id[index_] = b_cur_->id;
      top_->m_b_resp[index_] = b_cur_->resp;
    }
  }
  top_->m_b_valid[index_] = b_cur_ != nullptr;

  top_->m_ar_ready[index_] = ar_ready_;
  top_->m_aw_ready[index_] = aw_ready_;
  top_->m_w_ready[index_] = w_ready_;
}

void MemPort::commit(MemWrite &write, uint64_t now) {
  auto beats = burst_beats(write.addr, write.len, write.size, write.burst);
  std::map<uint64_t, std::pair<uint64_t, std::array<uint8_t, kLineBytes>>> lost;
  for (int n = 0; n <= write.len; n++) {
    uint64_t base = beats[n].addr & ~uint64_t(kBusBytes - 1);
    for (int lane = beats[n].lo; lane <= beats[n].hi; lane++) {
      if (!((write.strb[n] >> lane) & 1)) continue;
      uint64_t addr = base + lane;
      if (write.resp == kOkay) {
        sys_.image.write(addr, write.data[n][lane]);
      } else {
        auto &entry = lost[line_of(addr)];
        entry.first |= 1ULL << (addr % kLineBytes);
        entry.second[addr % kLineBytes] = sys_.image.read(addr);
      }
    }
  }

  // A failed write leaves memory as it was, which a later refill may expose
  for (auto &[line, entry] : lost) sys_.model.add_maybe(line, entry.first, entry.second, now, now);
}

void MemPort::sample(uint64_t now, bool in_reset) {
  auto *top = top_;
  int i = index_;

  if (in_reset) {
    if (now > 0 && (top->m_ar_valid[i] || top->m_aw_valid[i] || top->m_w_valid[i]))
      Log::error("memory port %d: request valid while the block is in reset", i);
    return;
  }

  // AR
  if (top->m_ar_valid[i] && ar_ready_) {
    MemRead read;
    read.id = top->m_ar_id[i];
    read.addr = top->m_ar_addr[i];
    read.len = top->m_ar_len[i];
    read.size = top->m_ar_size[i];
    read.burst = top->m_ar_burst[i];
    read.ready_at = now + sys_.cfg.latency + rng_.below(sys_.cfg.latency_jitter + 1);
    read.beats = burst_beats(read.addr, read.len, read.size, read.burst);
    // A region fails only the beats it overlaps. A random error fails the
    // whole burst.
    read.resp = kOkay;
    for (auto &beat : read.beats) {
      uint64_t base = beat.addr & ~uint64_t(kBusBytes - 1);
      Resp resp = kOkay;
      for (auto &region : sys_.regions) {
        if (region.reads && base < region.hi && base + kBusBytes > region.lo) {
          resp = region.resp;
          break;
        }
      }
      if (read.resp == kOkay) read.resp = resp;
      read.beat_resp.push_back(resp);
    }
    if (read.resp == kOkay) {
      read.resp = pick_resp(read.addr, (read.len + 1) << read.size, false);
      read.beat_resp.assign(read.beats.size(), read.resp);
    }
    std::set<uint64_t> lines;
    for (size_t n = 0; n < read.beats.size(); n++) {
      uint64_t addr = read.beats[n].addr;
      lines.insert(line_of(addr));
      if (read.beat_resp[n] != kOkay)
        sys_.errors.push_back({line_of(addr), false, read.beat_resp[n], now, int((addr >> 5) & 1)});
    }
    for (uint64_t line : lines)
      if (sys_.on_read) sys_.on_read(i, line, now);
    if (sys_.on_read_addr) sys_.on_read_addr(i, read.addr, now);
    if (Log::verbose)
      Log::info("mem%d AR id 0x%02x addr 0x%llx len %d size %d burst %d @%llu", i, read.id,
                (unsigned long long)read.addr, read.len + 1, read.size, read.burst, (unsigned long long)now);
    reads_.push_back(read);
    rbursts++;
  }

  // R
  bool data_moved = false;
  if (r_valid_ && top->m_r_ready[i]) {
    data_moved = true;
    rbeats++;
    MemRead *read = r_cur_;
    if (Log::verbose)
      Log::info("mem%d R id 0x%02x beat %d resp %d @%llu", i, read->id, read->beat, read->resp, (unsigned long long)now);
    Resp beat_resp = read->beat_resp[read->beat];
    uint64_t beat_addr = read->beats[read->beat].addr;
    if (beat_resp != kOkay)
      sys_.errors.push_back({line_of(beat_addr), false, beat_resp, now, int((beat_addr >> 5) & 1)});
    r_valid_ = false;
    if (read->beat == read->len) {
      for (auto it = reads_.begin(); it != reads_.end(); ++it) {
        if (&*it == read) {
          reads_.erase(it);
          break;
        }
      }
      r_cur_ = nullptr;
    } else {
      read->beat++;
      if (sys_.cfg.interleave) r_cur_ = nullptr;
    }
  }

  // AW
  if (top->m_aw_valid[i] && aw_ready_) {
    MemWrite write;
    write.id = top->m_aw_id[i];
    write.addr = top->m_aw_addr[i];
    write.len = top->m_aw_len[i];
    write.size = top->m_aw_size[i];
    write.burst = top->m_aw_burst[i];
    write.resp = pick_resp(write.addr, (write.len + 1) << write.size, true);
    if (!w_only_.empty()) {
      write.data = std::move(w_only_.front().data);
      write.strb = std::move(w_only_.front().strb);
      write.beats_in = w_only_.front().beats_in;
      bool closed = w_only_.front().ready_at != kNever;
      w_only_.pop_front();
      if (write.beats_in != write.len + 1 && closed)
        Log::error("memory port %d: WLAST after %d beats, AW len %d", i, write.beats_in, write.len + 1);
    }
    writes_.push_back(std::move(write));
    wbursts++;
  }

  if (w_ready_) w_open++;

  // W, matched to AWs in order
  if (top->m_w_valid[i] && w_ready_) {
    data_moved = true;
    wbeats++;
    BusData data;
    auto &wide = top->m_w_data[i];
    for (int word = 0; word < kBusBytes / 4; word++)
      for (int b = 0; b < 4; b++) data[word * 4 + b] = uint8_t(wide[word] >> (8 * b));
    bool last = top->m_w_last[i];

    MemWrite *target = nullptr;
    for (auto &write : writes_) {
      if (write.beats_in <= write.len) {
        target = &write;
        break;
      }
    }
    if (!target || !w_only_.empty()) {
      if (w_only_.empty() || w_only_.back().ready_at != kNever) w_only_.emplace_back();
      target = &w_only_.back();
      target->data.push_back(data);
      target->strb.push_back(top->m_w_strb[i]);
      target->beats_in++;
      if (last) target->ready_at = 0;
    } else {
      target->data.push_back(data);
      target->strb.push_back(top->m_w_strb[i]);
      target->beats_in++;
      bool expect_last = target->beats_in == target->len + 1;
      if (last != expect_last)
        Log::error("memory port %d: WLAST %d on beat %d of a %d-beat write", i, last, target->beats_in,
                   target->len + 1);
    }
  }

  // Complete writes with all data
  while (!writes_.empty() && writes_.front().beats_in == writes_.front().len + 1) {
    MemWrite write = std::move(writes_.front());
    writes_.pop_front();
    write.ready_at = now + sys_.cfg.latency + rng_.below(sys_.cfg.latency_jitter + 1);
    if (sys_.on_write) sys_.on_write(i, write.id, write.addr, write.strb, now);
    if (sys_.on_write_data) sys_.on_write_data(i, write.id, write.addr, write.data, write.strb, now);

    // A write-through (source bit clear) carries only bytes that write
    // pieces of agents wrote, so a strobed byte with any other value is stale
    if (sys_.cfg.check_write_through && !((write.id >> 6) & 1)) {
      auto beats = burst_beats(write.addr, write.len, write.size, write.burst);
      int stale = 0;
      uint64_t first = 0;
      for (int n = 0; n <= write.len && n < int(write.data.size()); n++) {
        uint64_t base = beats[n].addr & ~uint64_t(kBusBytes - 1);
        for (int lane = beats[n].lo; lane <= beats[n].hi; lane++) {
          if (!((write.strb[n] >> lane) & 1) || sys_.model.pending_write_value(base + lane, write.data[n][lane]))
            continue;
          if (!stale++) first = base + lane;
        }
      }
      if (stale)
        Log::error("memory port %d: write-through ID 0x%02x of line 0x%llx strobes %d bytes that no pending write "
                   "holds, first 0x%llx",
                   i, write.id, (unsigned long long)line_of(write.addr), stale, (unsigned long long)first);
    }
    if (write.resp != kOkay) {
      auto beats = burst_beats(write.addr, write.len, write.size, write.burst);
      std::set<uint64_t> lines;
      for (auto &beat : beats) lines.insert(line_of(beat.addr));
      for (uint64_t line : lines) sys_.errors.push_back({line, true, write.resp, now});
    }
    bq_.push_back(std::move(write));
  }

  // B; memory takes the write when it answers
  if (b_cur_ && top->m_b_ready[i]) {
    if (Log::verbose)
      Log::info("mem%d B id 0x%02x addr 0x%llx resp %d @%llu", i, b_cur_->id, (unsigned long long)b_cur_->addr,
                b_cur_->resp, (unsigned long long)now);
    commit(*b_cur_, now);
    if (b_cur_->resp != kOkay) {
      auto beats = burst_beats(b_cur_->addr, b_cur_->len, b_cur_->size, b_cur_->burst);
      for (auto &beat : beats) sys_.errors.push_back({line_of(beat.addr), true, b_cur_->resp, now});
    }
    for (auto it = bq_.begin(); it != bq_.end(); ++it) {
      if (&*it == b_cur_) {
        bq_.erase(it);
        break;
      }
    }
    b_cur_ = nullptr;
  }

  if (data_moved) busy++;
}

void MemPort::flush() {
  reads_.clear();
  writes_.clear();
  w_only_.clear();
  bq_.clear();
  r_cur_ = nullptr;
  r_valid_ = false;
  b_cur_ = nullptr;
  top_->m_r_valid[index_] = 0;
  top_->m_b_valid[index_] = 0;
}

// MEMORY SYSTEM
MemSystem::MemSystem(Vmxl_tb *top, int ports, MemImage &image_in, RefModel &model_in, uint64_t seed)
    : image(image_in), model(model_in) {
  for (int i = 0; i < ports; i++) ports_.push_back(new MemPort(*this, top, i, mix64(seed + 101 * i)));
}

MemSystem::~MemSystem() {
  for (auto *port : ports_) delete port;
}

void MemSystem::drive() {
  for (auto *port : ports_) port->drive();
}

void MemSystem::sample(uint64_t now, bool in_reset) {
  for (auto *port : ports_) port->sample(now, in_reset);
  while (errors.size() > 100000) errors.pop_front();
}

void MemSystem::flush() {
  for (auto *port : ports_) port->flush();
}

void MemSystem::describe() const {
  for (auto *port : ports_) port->describe();
}

bool MemSystem::idle() const {
  for (auto *port : ports_)
    if (!port->idle()) return false;
  return true;
}

bool MemSystem::error_seen(uint64_t line, bool write, Resp resp, uint64_t from, uint64_t to, int half) const {
  for (auto &event : errors) {
    if (event.line == line && event.write == write && event.resp == resp && event.time >= from &&
        event.time <= to && (half < 0 || event.half < 0 || event.half == half))
      return true;
  }
  return false;
}

uint64_t MemSystem::busy_cycles(int port) const { return ports_[port]->busy; }
uint64_t MemSystem::read_beats(int port) const { return ports_[port]->rbeats; }
uint64_t MemSystem::write_beats(int port) const { return ports_[port]->wbeats; }
uint64_t MemSystem::w_open_cycles(int port) const { return ports_[port]->w_open; }

size_t MemSystem::reads_waiting(int port) const { return ports_[port]->reads_waiting(); }
size_t MemSystem::responses_waiting(int port) const { return ports_[port]->responses_waiting(); }

uint64_t MemSystem::read_bursts() const {
  uint64_t total = 0;
  for (auto *port : ports_) total += port->rbursts;
  return total;
}

uint64_t MemSystem::write_bursts() const {
  uint64_t total = 0;
  for (auto *port : ports_) total += port->wbursts;
  return total;
}

void MemSystem::clear_stats() {
  for (auto *port : ports_) port->busy = port->rbeats = port->wbeats = port->rbursts = port->wbursts = port->w_open = 0;
}
