#include "tb_env.h"

#include <regex>
#include <stdexcept>

#include "Vmxl_tb.h"
#include "tb_tests.h"
#include "mxl_ram_dpi.h"
#include "verilated.h"

uint64_t hash_wide(const uint32_t *words, int count) {
  uint64_t hash = 0;
  for (int i = 0; i < count; i++) hash = mix64(hash ^ words[i]);
  return hash;
}

int slice_of(uint64_t addr, bool plain) {
  int slice = int((addr >> 6) & 7);
  if (plain) return slice;
  for (int j = 0; j < 3; j++)
    for (int bit = 9 + j; bit <= 39; bit += 3) slice ^= int((addr >> bit) & 1) << j;
  return slice;
}

Env::Env(int argc, char **argv, uint64_t seed) : rng(seed), image(mix64(seed * 7 + 3)), model(image) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  top = new Vmxl_tb(context, "tb");
  num_ports = int(top->s_aw_valid.size());
  num_mem_ports = int(top->m_aw_valid.size());
  mem = new MemSystem(top, num_mem_ports, image, model, mix64(seed + 11));
  for (int p = 0; p < num_ports; p++) agents.push_back(new Agent(*this, p, mix64(seed * 31 + p)));
  mem_out_.resize(num_mem_ports * 2);
  slice_read_beats_.resize(num_mem_ports * 2);
  mem_w_order_.resize(num_mem_ports);
  mem_w_beats_.resize(num_mem_ports);
  // Reset starts from a falling edge, so that the asynchronous reset acts on
  // the random initial state
  top->clk_i = 1;
  top->rst_ni = 1;
  top->eval();
}

Env::~Env() {
  for (auto *agent : agents) delete agent;
  delete mem;
  top->final();
  delete top;
  delete context;
}

// SIMULATION
void Env::step() {
  if (cycle_ >= deadline) throw std::runtime_error("watchdog: cycle limit reached");

  for (auto *agent : agents) agent->drive();
  if (in_reset()) {
    for (int k = 0; k < num_mem_ports; k++) {
      top->m_ar_ready[k] = 0;
      top->m_aw_ready[k] = 0;
      top->m_w_ready[k] = 0;
      top->m_r_valid[k] = 0;
      top->m_b_valid[k] = 0;
    }
  } else {
    mem->drive();
  }

  top->clk_i = 0;
  top->eval();
  context->timeInc(1);

  Log::now = cycle_;
  uint64_t before = handshakes;
  check_ports();
  if (!in_reset())
    for (auto *agent : agents) agent->sample(cycle_);
  mem->sample(cycle_, in_reset());

  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  cycle_++;

  // Progress watchdog
  bool busy = false;
  for (auto *agent : agents) busy |= agent->outstanding() > 0;
  if (handshakes != before || !busy) last_progress_ = cycle_;
  if (cycle_ - last_progress_ > hang_limit) {
    Log::info("no handshake since cycle %llu, outstanding:", (unsigned long long)last_progress_);
    describe_outstanding();
    throw std::runtime_error("watchdog: no handshake on any port");
  }

  if ((cycle_ & 511) == 0) {
    uint64_t watermark = cycle_;
    for (auto *agent : agents) watermark = std::min(watermark, agent->oldest_read_start());
    model.collapse(watermark);
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Env::describe_outstanding() const {
  for (auto *agent : agents) agent->describe();
  mem->describe();
  for (int k = 0; k < num_mem_ports; k++) {
    Log::info("  memory port %d: %zu reads and %zu writes of the block outstanding, %zu W beats ahead of their AW", k,
              mem_out_[2 * k].size(), mem_out_[2 * k + 1].size(), mem_w_beats_[k].size());
    for (int dir = 0; dir < 2; dir++)
      for (auto &[id, txn] : mem_out_[2 * k + dir])
        Log::info("    %s ID 0x%02x line 0x%llx, %d beats", dir ? "write" : "read", id,
                  (unsigned long long)txn.line, txn.beats);
  }
}

bool Env::run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  Log::error("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
  describe_outstanding();
  return false;
}

void Env::reset(int cycles) {
  begin_reset();
  run(cycles);
  end_reset();
}

void Env::begin_reset() {
  rst_n_ = false;
  top->rst_ni = 0;
  top->apb_psel = 0;
  top->apb_penable = 0;
  for (auto *agent : agents) agent->flush();
  mem->flush();
  held_.clear();
  for (auto &port : mem_out_) port.clear();
  for (auto &order : mem_w_order_) order.clear();
  for (auto &beats : mem_w_beats_) beats.clear();
  lines_in_flight_.clear();
  part_ways_.fill(0xFFFF);
  part_quota_.fill(16384);
  trim_needed_.fill(false);

  // Dirty data in the cache is lost, so memory is the whole truth again
  model.forget_all_from_image();
}

void Env::end_reset() {
  rst_n_ = true;
  top->rst_ni = 1;
  release_ = cycle_;
  first_accept = kNever;
  first_offer_ = kNever;
}

bool Env::wait_init() {
  bool ok = run_until([&] { return (apb_read(0x01C) & 1) != 0; }, init_limit + 200, "STATUS.INIT_DONE");
  if (ok && cycle_ - release_ > init_limit + 16)
    Log::error("STATUS.INIT_DONE rose %llu cycles after reset, limit %llu", (unsigned long long)(cycle_ - release_),
               (unsigned long long)init_limit);
  return ok;
}

bool Env::quiet() const {
  for (auto *agent : agents)
    if (!agent->idle()) return false;
  return true;
}

bool Env::drain(uint64_t limit) {
  if (!run_until([&] { return quiet(); }, limit, "agents to finish")) return false;
  return run_until([&] { return mem->idle(); }, limit, "memory to go idle");
}

ApbResult Env::apb(bool write, uint32_t addr, uint32_t data) {
  ApbResult result{0, false, 0};
  top->apb_psel = 1;
  top->apb_penable = 0;
  top->apb_pwrite = write;
  top->apb_paddr = addr;
  top->apb_pwdata = data;
  top->apb_pstrb = 0xF;
  step();
  top->apb_penable = 1;
  for (int wait = 0;; wait++) {
    top->clk_i = 0;
    top->eval();
    bool ready = top->apb_pready;
    result.data = top->apb_prdata;
    result.slverr = top->apb_pslverr;
    step();
    if (ready) {
      result.wait_states = wait;
      break;
    }
    if (wait > 4000) throw std::runtime_error("APB access never completed");
  }
  if (result.wait_states > 2 && !in_reset() && cycle_ > release_ + 8)
    Log::error("APB %s 0x%03x took %d wait states, at most 2 allowed", write ? "write" : "read", addr,
               result.wait_states);
  top->apb_psel = 0;
  top->apb_penable = 0;
  uint32_t reg = addr & 0xFFC;
  if (write && !result.slverr && reg >= kPartTable && reg < kPartTable + 0x80) note_partition_write(reg, data);
  return result;
}

// CHECKS
void Env::stable(const std::string &name, bool valid, bool ready, uint64_t hash) {
  Held &held = held_[name];
  if (held.valid && !held.ready) {
    if (!valid) Log::error("%s: valid dropped before its handshake", name.c_str());
    else if (hash != held.hash) Log::error("%s: payload changed while waiting for ready", name.c_str());
  }
  held.valid = valid;
  held.ready = ready;
  held.hash = hash;
}

bool Env::error_allowed(uint64_t line, bool write, int resp, uint64_t from, uint64_t to, int half) const {
  if (mem->error_seen(line, write, Resp(resp), from, to, half)) return true;
  if (resp != kSlverr || !ecc_lines.count(line)) return false;

  // An uncorrectable half answers SLVERR on its own read beats only
  if (half < 0) return true;
  auto flipped = flips.find({line, half});
  return flipped != flips.end() && flipped->second.size() >= 2;
}

void Env::check_ports() {
  auto *t = top;
  bool ready_period = !in_reset() && cycle_ > release_ + 4;

  // At power-up the internal reset may start low without an edge, so flops
  // keep their random state until the first clock edge in reset
  bool reset = in_reset() && cycle_ > 0;
  if (in_reset() && !reset) return;

  if (reset) {
    if (t->apb_pready) Log::error("APB pready high in reset");
    if (t->irq_o) Log::error("irq_o high in reset");
    if (t->pwr_down_o) Log::error("pwr_down_o 0x%x in reset", unsigned(t->pwr_down_o));
  }

  // SUBORDINATE PORTS
  for (int p = 0; p < num_ports; p++) {
    char name[32];
    if (reset && (t->s_aw_ready[p] || t->s_w_ready[p] || t->s_ar_ready[p] || t->s_b_valid[p] || t->s_r_valid[p]))
      Log::error("port %d: ready or response valid in reset", p);
    // Only an address offered before the end of initialisation is due then
    bool offered = t->s_ar_valid[p] || t->s_aw_valid[p];
    if (!reset && offered && first_offer_ == kNever) first_offer_ = cycle_;
    if (!reset && offered && first_accept == kNever && first_offer_ <= release_ + init_limit &&
        cycle_ > release_ + init_limit)
      Log::error("port %d: address not accepted %llu cycles after reset", p, (unsigned long long)init_limit);

    uint32_t ar[4] = {t->s_ar_id[p], uint32_t(t->s_ar_addr[p]), uint32_t(t->s_ar_addr[p] >> 32),
                      uint32_t(t->s_ar_len[p] | t->s_ar_size[p] << 8 | t->s_ar_burst[p] << 11 |
                               t->s_ar_lock[p] << 13 | t->s_ar_cache[p] << 14 | t->s_ar_user[p] << 18)};
    std::snprintf(name, sizeof name, "port %d AR", p);
    stable(name, t->s_ar_valid[p], t->s_ar_ready[p], hash_wide(ar, 4));
    uint32_t aw[4] = {t->s_aw_id[p], uint32_t(t->s_aw_addr[p]), uint32_t(t->s_aw_addr[p] >> 32),
                      uint32_t(t->s_aw_len[p] | t->s_aw_size[p] << 8 | t->s_aw_burst[p] << 11 |
                               t->s_aw_lock[p] << 13 | t->s_aw_cache[p] << 14 | t->s_aw_user[p] << 18)};
    std::snprintf(name, sizeof name, "port %d AW", p);
    stable(name, t->s_aw_valid[p], t->s_aw_ready[p], hash_wide(aw, 4));
    std::snprintf(name, sizeof name, "port %d W", p);
    stable(name, t->s_w_valid[p], t->s_w_ready[p],
           hash_wide(t->s_w_data[p].data(), 8) ^ mix64(t->s_w_strb[p] + (uint64_t(t->s_w_last[p]) << 32)));
    uint32_t b[2] = {t->s_b_id[p], t->s_b_resp[p]};
    std::snprintf(name, sizeof name, "port %d B", p);
    stable(name, t->s_b_valid[p], t->s_b_ready[p], hash_wide(b, 2));
    std::snprintf(name, sizeof name, "port %d R", p);
    stable(name, t->s_r_valid[p], t->s_r_ready[p],
           hash_wide(t->s_r_data[p].data(), 8) ^
               mix64(t->s_r_id[p] | t->s_r_resp[p] << 8 | uint64_t(t->s_r_last[p]) << 16));
  }

  // MANAGER PORTS
  for (int k = 0; k < num_mem_ports; k++) {
    char name[32];
    if (reset && (t->m_aw_valid[k] || t->m_w_valid[k] || t->m_ar_valid[k] || t->m_r_ready[k] || t->m_b_ready[k]))
      Log::error("memory port %d: valid or ready high in reset", k);
    if (ready_period && check_memory_side && (!t->m_r_ready[k] || !t->m_b_ready[k]))
      Log::error("memory port %d: r_ready or b_ready low out of reset", k);

    uint32_t ar[4] = {t->m_ar_id[k], uint32_t(t->m_ar_addr[k]), uint32_t(t->m_ar_addr[k] >> 32),
                      uint32_t(t->m_ar_len[k] | t->m_ar_size[k] << 8 | t->m_ar_burst[k] << 11 |
                               t->m_ar_lock[k] << 13 | t->m_ar_cache[k] << 14 | t->m_ar_misc[k] << 18)};
    std::snprintf(name, sizeof name, "memory port %d AR", k);
    stable(name, t->m_ar_valid[k], t->m_ar_ready[k], hash_wide(ar, 4));
    uint32_t aw[4] = {t->m_aw_id[k], uint32_t(t->m_aw_addr[k]), uint32_t(t->m_aw_addr[k] >> 32),
                      uint32_t(t->m_aw_len[k] | t->m_aw_size[k] << 8 | t->m_aw_burst[k] << 11 |
                               t->m_aw_lock[k] << 13 | t->m_aw_cache[k] << 14 | t->m_aw_misc[k] << 18)};
    std::snprintf(name, sizeof name, "memory port %d AW", k);
    stable(name, t->m_aw_valid[k], t->m_aw_ready[k], hash_wide(aw, 4));
    std::snprintf(name, sizeof name, "memory port %d W", k);
    stable(name, t->m_w_valid[k], t->m_w_ready[k],
           hash_wide(t->m_w_data[k].data(), 8) ^ mix64(t->m_w_strb[k] + (uint64_t(t->m_w_last[k]) << 32)));
    uint32_t b[2] = {t->m_b_id[k], t->m_b_resp[k]};
    std::snprintf(name, sizeof name, "memory port %d B", k);
    stable(name, t->m_b_valid[k], t->m_b_ready[k], hash_wide(b, 2));
    std::snprintf(name, sizeof name, "memory port %d R", k);
    stable(name, t->m_r_valid[k], t->m_r_ready[k],
           hash_wide(t->m_r_data[k].data(), 8) ^
               mix64(t->m_r_id[k] | t->m_r_resp[k] << 8 | uint64_t(t->m_r_last[k]) << 16));

    if (reset || !check_memory_side) continue;
    if (t->m_ar_valid[k] && t->m_ar_ready[k]) check_memory_request(k, false);
    if (t->m_aw_valid[k] && t->m_aw_ready[k]) check_memory_request(k, true);

    // W beats against AWs in order; W may lead its AW, so beats wait here
    // until their AW is seen
    if (t->m_w_valid[k] && t->m_w_ready[k]) mem_w_beats_[k].push_back({bool(t->m_w_last[k]), t->m_w_strb[k]});
    auto &order = mem_w_order_[k];
    auto &beats = mem_w_beats_[k];
    while (!order.empty() && !beats.empty()) {
      auto it = mem_out_[2 * k + 1].find(order.front());
      if (it == mem_out_[2 * k + 1].end()) {
        order.pop_front();
        continue;
      }
      auto [last, strb] = beats.front();
      beats.pop_front();
      // A write-back clears the strobes of a half only where the test made
      // that half uncorrectable
      bool write_back = (order.front() >> 6) & 1;
      auto flipped = flips.find({it->second.line, it->second.beats});
      bool poisoned = flipped != flips.end() && flipped->second.size() >= 2;
      if (write_back && strb != 0xFFFFFFFFu && !allow_ecc_errors && !(poisoned && strb == 0))
        Log::error("memory port %d: write-back beat %d of line 0x%llx with strobes 0x%08x", k, it->second.beats,
                   (unsigned long long)it->second.line, strb);
      int beat = ++it->second.beats;
      if (last != (beat == 2)) Log::error("memory port %d: WLAST %d on write beat %d", k, last, beat);
      if (beat == 2) order.pop_front();
    }
    // Failed write-backs and R beats by slice
    if (t->m_b_valid[k] && t->m_b_ready[k] && ((t->m_b_id[k] >> 6) & 1) && t->m_b_resp[k] >= kSlverr) {
      auto it = mem_out_[2 * k + 1].find(t->m_b_id[k]);
      int slice = 2 * k + int((t->m_b_id[k] >> 7) & 1);
      write_back_errors.push_back({it == mem_out_[2 * k + 1].end() ? kNever : it->second.line, slice,
                                   int(t->m_b_resp[k]), cycle_, slice_read_beats_[slice]});
    }
    if (t->m_r_valid[k] && t->m_r_ready[k]) slice_read_beats_[2 * k + int((t->m_r_id[k] >> 7) & 1)]++;

    if (t->m_r_valid[k] && t->m_r_ready[k]) {
      auto &reads = mem_out_[2 * k];
      auto it = reads.find(t->m_r_id[k]);
      if (it != reads.end() && ++it->second.beats == 2) {
        if (--lines_in_flight_[it->second.line] == 0) lines_in_flight_.erase(it->second.line);
        reads.erase(it);
      }
    }
    if (t->m_b_valid[k] && t->m_b_ready[k]) {
      auto &writes = mem_out_[2 * k + 1];
      auto it = writes.find(t->m_b_id[k]);
      if (it != writes.end()) {
        if (--lines_in_flight_[it->second.line] == 0) lines_in_flight_.erase(it->second.line);
        writes.erase(it);
      }
    }
  }
}

void Env::check_memory_request(int k, bool write) {
  auto *t = top;
  uint32_t id = write ? t->m_aw_id[k] : t->m_ar_id[k];
  uint64_t addr = write ? t->m_aw_addr[k] : t->m_ar_addr[k];
  int len = write ? t->m_aw_len[k] : t->m_ar_len[k];
  int size = write ? t->m_aw_size[k] : t->m_ar_size[k];
  int burst = write ? t->m_aw_burst[k] : t->m_ar_burst[k];
  int lock = write ? t->m_aw_lock[k] : t->m_ar_lock[k];
  int cache = write ? t->m_aw_cache[k] : t->m_ar_cache[k];
  int misc = write ? t->m_aw_misc[k] : t->m_ar_misc[k];
  const char *kind = write ? "AW" : "AR";

  if (len != 1 || size != 5 || burst != (write ? kIncr : kWrap))
    Log::error("memory port %d: %s len %d size %d %s, expected two 32-byte beats %s", k, kind, len + 1, 1 << size,
               burst_name(burst), write ? "INCR" : "WRAP");
  if (addr % (write ? 64 : 32))
    Log::error("memory port %d: %s address 0x%llx misaligned", k, kind, (unsigned long long)addr);
  // Reported once per port and channel, then only counted
  if (lock || cache != 2 || misc) {
    if (attr_reported_.insert(2 * k + write).second)
      Log::error("memory port %d: %s lock %d cache 0x%x prot/qos/region/user 0x%x, expected 0, 0x2, 0", k, kind, lock,
                 cache, misc);
    else
      Log::errors++;
  }

  int slice = slice_of(addr, hash_plain);
  if (slice / 2 != k || int((id >> 7) & 1) != slice % 2)
    Log::error("memory port %d: %s 0x%llx ID 0x%02x belongs to slice %d", k, kind, (unsigned long long)addr, id,
               slice);
  if (!write && ((id >> 6) & 1)) Log::error("memory port %d: read with the write-back source bit", k);

  if (mem_out_[2 * k].count(id) || mem_out_[2 * k + 1].count(id))
    Log::error("memory port %d: %s ID 0x%02x already outstanding", k, kind, id);
  uint64_t line = line_of(addr);
  if (lines_in_flight_.count(line))
    Log::error("memory port %d: %s to line 0x%llx while another transaction of that line is outstanding", k, kind,
               (unsigned long long)line);
  lines_in_flight_[line]++;
  mem_out_[2 * k + (write ? 1 : 0)][id] = {line, write, 0};
  if (write) mem_w_order_[k].push_back(id);
}

