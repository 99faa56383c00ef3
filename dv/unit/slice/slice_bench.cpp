#include "slice_bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

// ADDRESS MAP
uint64_t fold_bits(uint64_t line) {
  uint64_t fold = 0;
  for (int bit = kSliceBits; bit < kLineBits; bit++) {
    fold ^= ((line >> bit) & 1) << ((bit - kSliceBits) % kSliceBits);
  }
  return fold;
}

int slice_of(uint64_t line, bool hash_plain) {
  uint64_t low = line & ((1u << kSliceBits) - 1);
  return static_cast<int>(hash_plain ? low : (low ^ fold_bits(line)));
}

int set_of(uint64_t line) { return static_cast<int>((line >> kSliceBits) & (kSets - 1)); }

uint64_t tag_of(uint64_t line) { return line >> (kSliceBits + kSetBits); }

uint64_t line_of(uint64_t tag, int set, int slice, bool hash_plain) {
  uint64_t line = (tag << (kSliceBits + kSetBits)) | (static_cast<uint64_t>(set) << kSliceBits) |
                  static_cast<uint64_t>(slice);
  uint64_t slice_mask = (uint64_t{1} << kSliceBits) - 1;
  if (!hash_plain) line = (line & ~slice_mask) | (static_cast<uint64_t>(slice) ^ fold_bits(line));
  return line;
}

static uint64_t mix64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

static const char* op_name(Op op) {
  return op == OpRead ? "read" : op == OpWrite ? "write" : "prefetch";
}

static std::string describe(const Request& req) {
  std::ostringstream text;
  text << op_name(req.op) << " #" << req.serial << " line " << hex(req.line) << " set "
       << set_of(req.line) << " port " << req.port << " tag " << req.tag << " mask "
       << hex(req.mask) << " part " << req.part << (req.alloc ? " alloc" : " noalloc")
       << (req.excl ? (req.op == OpWrite && !req.excl_pass ? " excl-fail" : " excl") : "")
       << (req.op == OpWrite ? (req.data_first ? " data-first" : " request-first") : "");
  if (req.accepted) text << " accepted@" << req.accept_cycle;
  return text.str();
}

// SETUP
Bench::Bench(VerilatedContext* context_in, uint64_t seed) : rng(seed), context(context_in) {
  context->fatalOnError(false);
  top = new Vmxl_slice_tb{context};
  for (auto& port_tags : tag_busy) {
    port_tags[0].assign(kTags, false);
    port_tags[1].assign(kTags, false);
  }
  top->clk_i = 0;
  top->rst_ni = 1;
  apply_cfg();
  top->eval();
  slice_idx = top->slice_idx_o;
  num_mshrs = top->num_mshrs_o;
  num_wbb = top->num_wbb_o;
  num_wpt = top->num_wpt_o;
  rsp_depth = top->rsp_depth_o;
  if (top->num_ports_o != kPorts || top->num_sets_o != kSets || top->num_ways_o != kWays ||
      (1 << top->rsp_tag_bits_o) != kTags) {
    std::printf("ERROR bench compiled for %d ports, %d sets, %d ways and %d tags, design has %d, %d, %d and %d\n",
                kPorts, kSets, kWays, kTags, top->num_ports_o, top->num_sets_o, top->num_ways_o,
                1 << top->rsp_tag_bits_o);
    std::exit(1);
  }
}

Bench::~Bench() {
  top->final();
  delete top;
}

int Bench::rand_range(int low, int high) {
  if (high <= low) return low;
  return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
}

bool Bench::chance(int percent) { return static_cast<int>(rng() % 100) < percent; }

void Bench::fail(const std::string& message) {
  std::string text = "cycle " + std::to_string(cycle) + ": " + message;
  if (errors.size() < 40) std::printf("ERROR %s\n", text.c_str());
  errors.push_back(text);
}

void Bench::apply_cfg() {
  top->cfg_hash_plain_i = hash_plain;
  top->cfg_way_disable_i = way_disable;
  for (int word = 0; word < 8; word++) {
    top->cfg_way_mask_i[word] = parts[2 * word].way_mask | (parts[2 * word + 1].way_mask << 16);
    top->cfg_quota_i[word] = parts[2 * word].quota | (parts[2 * word + 1].quota << 16);
  }
  uint32_t insert = 0;
  for (int part = 0; part < kParts; part++) insert |= (parts[part].insert & 3u) << (2 * part);
  top->cfg_insert_i = insert;
  top->cfg_mshr_threshold_i = mshr_threshold;
  top->cfg_pf_enable_i = pf_enable;
  top->cfg_scrub_enable_i = scrub_enable;
  top->cfg_scrub_interval_i = scrub_interval;
}

void Bench::reset(int cycles) {
  in_reset = true;
  top->rst_ni = 0;
  top->clk_i = 0;
  top->eval();
  for (int count = 0; count < cycles; count++) tick();
  top->rst_ni = 1;
  in_reset = false;
}

void Bench::wait_init() {
  run_until([&] { return top->init_done_o != 0; }, kSets + 76, "init_done after reset");
}

// A reset in mid-traffic drops every request in flight. The reference restarts
// from the memory image, because dirty lines that were not written back are lost.
void Bench::mid_reset(int cycles) {
  in_reset = true;
  top->rst_ni = 0;
  top->eval();
  for (int port = 0; port < kPorts; port++) {
    req_queue[port].clear();
    flit_queue[port].clear();
    tag_busy[port][0].assign(kTags, false);
    tag_busy[port][1].assign(kTags, false);
    tags_used[port][0] = tags_used[port][1] = 0;
    credits_used[port] = 0;
    credit_due[port].clear();
  }
  presented.reset();
  flit_presented = false;
  tracked.clear();
  before_s0.clear();
  mem_txns.clear();
  pull_queue.clear();
  beat_queue.clear();
  return_queue.clear();
  second_beats.clear();
  errors_injected.clear();
  errors_logged.clear();
  for (int& count : kind_logged) count = 0;
  had_mid_reset = true;
  mem_mshr_reads = mem_wbb_unwritten = mem_wbb_in_flight = 0;
  verdicts.clear();
  for (auto& [line, entry] : lines) {
    Line image = memory_line(line);
    entry.versions.assign(1, image);
    entry.completed_version = entry.mem_version = 0;
    entry.pending.clear();
    entry.mem_busy = false;
    entry.thru_error_owed = false;
    entry.bad_half[0] = entry.bad_half[1] = false;
    entry.poisoned[0] = entry.poisoned[1] = false;
  }
  poison_lines.clear();
  for (int count = 0; count < cycles; count++) tick();
  top->rst_ni = 1;
  in_reset = false;
  last_progress = cycle;
}

// RUN
void Bench::tick() {
  drive();
  top->clk_i = 0;
  top->eval();
  sample();
  top->clk_i = 1;
  top->eval();
  top->clk_i = 0;
  cycle++;
  if (context->gotError()) {
    context->gotError(false);
    fail("assertion in the design fired");
    throw TestAbort("assertion");
  }
  if (cycle > knobs.max_cycles) {
    fail("watchdog: test ran past " + std::to_string(knobs.max_cycles) + " cycles");
    dump_outstanding();
    throw TestAbort("watchdog");
  }
  if (!idle() && cycle - last_progress > knobs.hang_cycles) {
    fail("hang: no request completed for " + std::to_string(knobs.hang_cycles) + " cycles");
    dump_outstanding();
    throw TestAbort("hang");
  }
  if (idle()) last_progress = cycle;
}

void Bench::run(uint64_t count) {
  for (uint64_t step = 0; step < count; step++) tick();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle;
  while (!done()) {
    if (cycle - start > limit) {
      fail(std::string("timed out waiting for ") + what);
      dump_outstanding();
      throw TestAbort(what);
    }
    tick();
  }
}

bool Bench::idle() const {
  if (!tracked.empty() || presented || flit_presented || !verdicts.empty()) return false;
  for (int port = 0; port < kPorts; port++) {
    if (!req_queue[port].empty() || !flit_queue[port].empty()) return false;
  }
  return true;
}

void Bench::drain(uint64_t limit) {
  run_until([&] { return idle(); }, limit, "outstanding requests to drain");
}

void Bench::dump_outstanding() {
  std::vector<ReqPtr> list;
  for (auto& [key, req] : tracked) list.push_back(req);
  std::sort(list.begin(), list.end(),
            [](const ReqPtr& a, const ReqPtr& b) { return a->serial < b->serial; });
  std::printf("  %zu requests outstanding, %zu memory transactions\n", list.size(),
              mem_txns.size());
  for (size_t index = 0; index < list.size() && index < 8; index++) {
    std::printf("  %s beats %zu\n", describe(*list[index]).c_str(), list[index]->beats_seen);
  }
  if (presented) std::printf("  presented, not accepted: %s\n", describe(*presented).c_str());
  if (flit_presented) {
    std::printf("  flit presented, not accepted: half %d of %s\n", flit.half, describe(*flit.req).c_str());
  }
  for (int port = 0; port < kPorts; port++) {
    if (!req_queue[port].empty() || !flit_queue[port].empty()) {
      std::printf("  port %d: %zu requests and %zu flits not yet accepted\n", port,
                  req_queue[port].size(), flit_queue[port].size());
    }
  }
}

// STIMULUS
uint64_t Bench::make_line(int set, uint64_t tag) const {
  return line_of(tag, set % kSets, slice_idx, hash_plain);
}

Line Bench::memory_line(uint64_t line) {
  auto found = memory.find(line);
  if (found != memory.end()) return found->second;
  Line image;
  for (int byte = 0; byte < kLineBytes; byte += 8) {
    uint64_t word = mix64(line * 8 + byte / 8);
    for (int index = 0; index < 8; index++) image[byte + index] = (word >> (8 * index)) & 0xff;
  }
  memory[line] = image;
  return image;
}

LineState& Bench::state(uint64_t line) {
  auto found = lines.find(line);
  if (found != lines.end()) return found->second;
  LineState& entry = lines[line];
  entry.versions.push_back(memory_line(line));
  return entry;
}

ReqPtr Bench::read_mask(uint64_t line, int port, uint64_t mask, int crit, int part, bool alloc) {
  auto req = std::make_shared<Request>();
  req->op = OpRead;
  req->line = line;
  req->port = port % kPorts;
  req->mask = mask;
  req->crit = crit;
  req->part = part;
  req->alloc = alloc;
  req->axi_id = rand_range(0, 15);
  return req;
}

ReqPtr Bench::read(uint64_t line, int port, int part, bool alloc) {
  return read_mask(line, port, ~uint64_t{0}, rand_range(0, 1), part, alloc);
}

ReqPtr Bench::write(uint64_t line, int port, uint64_t mask, int part, bool alloc) {
  auto req = std::make_shared<Request>();
  req->op = OpWrite;
  req->line = line;
  req->port = port % kPorts;
  req->mask = mask;
  req->part = part;
  req->alloc = alloc;
  req->axi_id = rand_range(0, 15);
  req->data_first = chance(50);
  for (auto& byte : req->data) byte = static_cast<uint8_t>(rng());
  return req;
}

ReqPtr Bench::prefetch(uint64_t line, int port, int part) {
  auto req = std::make_shared<Request>();
  req->op = OpPrefetch;
  req->line = line;
  req->port = port % kPorts;
  req->part = part;
  req->mask = ~uint64_t{0};
  return req;
}

bool Bench::tag_free(int port, Op op, int limit) const {
  if (op == OpPrefetch) return true;
  return tags_used[port][op == OpWrite] < limit;
}

bool Bench::issue(const ReqPtr& req) {
  if (slice_of(req->line, hash_plain) != slice_idx) {
    fail("bench bug: line " + hex(req->line) + " does not belong to this slice");
    throw TestAbort("bench");
  }
  req->serial = ++serial;
  state(req->line);

  // Tags
  if (req->op != OpPrefetch) {
    int kind = req->op == OpWrite;
    int start = rand_range(0, kTags - 1);
    int tag = -1;
    for (int step = 0; step < kTags; step++) {
      int candidate = (start + step) % kTags;
      if (!tag_busy[req->port][kind][candidate]) {
        tag = candidate;
        break;
      }
    }
    if (tag < 0) return false;
    tag_busy[req->port][kind][tag] = true;
    tags_used[req->port][kind]++;
    req->tag = tag;
  }

  // Beat order of a read
  if (req->op == OpRead) {
    bool touches[2] = {(req->mask & half_mask(0)) != 0, (req->mask & half_mask(1)) != 0};
    if (!touches[req->crit]) req->crit ^= 1;
    req->halves.push_back(req->crit);
    if (touches[req->crit ^ 1]) req->halves.push_back(req->crit ^ 1);
  }

  // Write flits
  // The request and write-data networks are independent, so neither channel
  // waits for a handshake on the other. A random lag decides which comes first.
  if (req->op == OpWrite) {
    int lag = rand_range(0, knobs.write_lag_max);
    (req->data_first ? req->req_release : req->flit_release) = cycle + static_cast<uint64_t>(lag);
    std::vector<int> halves;
    for (int half = 0; half < 2; half++) {
      if (req->mask & half_mask(half)) halves.push_back(half);
    }
    req->flits_left = static_cast<int>(halves.size());
    for (size_t index = 0; index < halves.size(); index++) {
      Flit item;
      item.req = req;
      item.half = halves[index];
      item.last = index + 1 == halves.size();
      item.strb = static_cast<uint32_t>(req->mask >> (32 * item.half));
      flit_queue[req->port].push_back(item);
    }
  }
  req_queue[req->port].push_back(req);
  return true;
}

void Bench::release_tag(const ReqPtr& req) {
  int kind = req->op == OpWrite;
  tag_busy[req->port][kind][req->tag] = false;
  tags_used[req->port][kind]--;
}

static uint64_t random_mask(std::mt19937_64& rng) {
  switch (rng() % 6) {
    case 0: return half_mask(0);
    case 1: return half_mask(1);
    case 2: return rng() & half_mask(0);
    case 3: return rng() & half_mask(1);
    case 4: return uint64_t{0xff} << (8 * (rng() % 8));
    default: return rng();
  }
}

void Bench::random_request(const Traffic& traffic) {
  int port = rand_range(0, kPorts - 1);
  if (static_cast<int>(req_queue[port].size()) >= traffic.queue_limit) return;
  uint64_t line = traffic.lines[rng() % traffic.lines.size()];
  int part = traffic.parts[rng() % traffic.parts.size()];
  bool alloc = chance(traffic.pct_alloc);
  int roll = rand_range(0, 99);
  ReqPtr req;
  if (roll < traffic.pct_read) {
    if (!tag_free(port, OpRead, traffic.tag_limit)) return;
    uint64_t mask = chance(traffic.pct_full) ? ~uint64_t{0} : random_mask(rng);
    if (mask == 0) mask = 1;
    req = read_mask(line, port, mask, rand_range(0, 1), part, alloc);
    req->excl = chance(traffic.pct_excl);
  } else if (roll < traffic.pct_read + traffic.pct_write) {
    if (!tag_free(port, OpWrite, traffic.tag_limit)) return;
    uint64_t mask = chance(traffic.pct_full) ? ~uint64_t{0} : random_mask(rng);
    if (mask == 0) mask = uint64_t{1} << 63;
    if (traffic.pct_half_full != 0 && chance(traffic.pct_half_full)) {
      int full_half = rand_range(0, 1);
      mask = half_mask(full_half) | (rng() & half_mask(1 - full_half)) |
             (uint64_t{1} << (32 * (1 - full_half)));
    }
    req = write(line, port, mask, part, alloc);
    req->data_first = chance(traffic.pct_data_first);
    if (chance(traffic.pct_excl)) {
      req->excl = true;
      req->excl_pass = chance(60);
    }
  } else {
    req = prefetch(line, port, part);
  }
  issue(req);
}

void Bench::run_traffic(const Traffic& traffic) {
  int generated = 0;
  while (generated < traffic.count) {
    if (chance(traffic.rate)) {
      uint64_t before = serial;
      random_request(traffic);
      if (serial != before) generated++;
    }
    tick();
  }
}

// DRIVE
void Bench::drive() {
  apply_cfg();
  // Request channel
  bool ready = !in_reset && top->init_done_o;
  if (!presented && ready && chance(knobs.req_rate)) {
    int start = rand_range(0, kPorts - 1);
    for (int step = 0; step < kPorts && !presented; step++) {
      int port = (start + step) % kPorts;
      if (req_queue[port].empty()) continue;
      const ReqPtr& head = req_queue[port].front();
      if (head->req_release > cycle) continue;
      presented = head;
      req_queue[port].pop_front();
    }
  }
  top->req_valid_i = presented != nullptr;
  if (presented) {
    top->req_op_i = presented->op;
    top->req_line_i = presented->line;
    top->req_port_i = presented->port;
    top->req_tag_i = presented->tag;
    top->req_crit_half_i = presented->crit;
    top->req_mask_i = presented->mask;
    top->req_part_i = presented->part;
    top->req_alloc_i = presented->alloc;
    top->req_excl_i = presented->excl;
    top->req_axi_id_i = presented->axi_id;
  }

  // Write-data channel
  if (!flit_presented && ready && chance(knobs.wdata_rate)) {
    int start = rand_range(0, kPorts - 1);
    for (int step = 0; step < kPorts && !flit_presented; step++) {
      int port = (start + step) % kPorts;
      if (flit_queue[port].empty()) continue;
      const Flit& head = flit_queue[port].front();
      if (head.req->flit_release > cycle) continue;
      flit = head;
      flit_presented = true;
      flit_queue[port].pop_front();
    }
  }
  top->wdata_valid_i = flit_presented;
  if (flit_presented) {
    top->wdata_port_i = flit.req->port;
    top->wdata_half_i = flit.half;
    top->wdata_last_i = flit.last;
    top->wdata_strb_i = flit.strb;
    for (int word = 0; word < 8; word++) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; byte++) {
        value |= static_cast<uint32_t>(flit.req->data[flit.half * 32 + word * 4 + byte])
                 << (8 * byte);
      }
      top->wdata_data_i[word] = value;
    }
  }

  // Response credits
  drive_credits = 0;
  for (int port = 0; port < kPorts && !in_reset; port++) {
    if (!credit_due[port].empty() && credit_due[port].front() <= cycle) drive_credits |= 1u << port;
  }
  top->rsp_credit_i = drive_credits;

  // Exclusive verdicts
  drive_verdict = !in_reset && !verdicts.empty() && verdicts.front().first <= cycle;
  top->excl_verdict_valid_i = drive_verdict;
  top->excl_verdict_pass_i = drive_verdict && verdicts.front().second;

  // Memory request and write beats
  top->mem_rd_req_ready_i = !in_reset && chance(knobs.mem_req_ready);
  top->mem_wr_req_ready_i =
      !in_reset && chance(knobs.mem_wr_req_ready < 0 ? knobs.mem_req_ready : knobs.mem_wr_req_ready);
  if (knobs.wbeat_ready_every > 0) {
    top->mem_wbeat_ready_i = !in_reset && cycle % static_cast<uint64_t>(knobs.wbeat_ready_every) <
                                              static_cast<uint64_t>(knobs.wbeat_ready_run);
  } else {
    top->mem_wbeat_ready_i = !in_reset && chance(knobs.wbeat_ready);
  }
  drive_pull = !in_reset && !pull_queue.empty() &&
               static_cast<int>(beat_queue.size()) < knobs.max_pulls && chance(knobs.wpull_rate);
  top->mem_wpull_i = drive_pull;

  // Memory return
  // Second beats come first unless the model interleaves reads.
  drive_rsp = -1;
  drive_rsp_second = false;
  if (!in_reset && chance(knobs.rsp_rate)) {
    std::vector<int> options;
    for (size_t index = 0; index < second_beats.size(); index++) {
      options.push_back(-1 - static_cast<int>(index));
    }
    bool new_read = knobs.interleave || second_beats.empty();
    if (knobs.reorder || options.empty()) {
      for (size_t index = 0; index < return_queue.size(); index++) {
        const MemTxn& txn = mem_txns[return_queue[index]];
        if (txn.ready <= cycle && (txn.write || new_read)) options.push_back(static_cast<int>(index));
      }
    }
    if (knobs.writes_first) {
      std::vector<int> writes;
      for (int option : options) {
        if (option >= 0 && mem_txns[return_queue[static_cast<size_t>(option)]].write) writes.push_back(option);
      }
      if (!writes.empty()) options = writes;
    }
    if (!options.empty()) {
      int pick = knobs.reorder ? options[rng() % options.size()] : options.front();
      if (pick < 0) {
        size_t index = static_cast<size_t>(-1 - pick);
        drive_rsp = second_beats[index];
        drive_rsp_second = true;
        second_beats.erase(second_beats.begin() + static_cast<long>(index));
      } else {
        drive_rsp = return_queue[static_cast<size_t>(pick)];
        return_queue.erase(return_queue.begin() + pick);
      }
    }
  }
  top->mem_rsp_valid_i = drive_rsp >= 0;
  if (drive_rsp >= 0) {
    const MemTxn& txn = mem_txns[drive_rsp];
    Line image = memory_line(txn.line);
    int half = drive_rsp_second ? txn.crit ^ 1 : txn.crit;
    top->mem_rsp_write_i = txn.write;
    top->mem_rsp_src_i = txn.src;
    top->mem_rsp_idx_i = txn.idx;
    top->mem_rsp_resp_i = txn.write ? txn.resp[0] : txn.resp[half];
    top->mem_rsp_last_i = txn.write || drive_rsp_second;
    for (int word = 0; word < 8; word++) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4 && !txn.write; byte++) {
        value |= static_cast<uint32_t>(image[half * 32 + word * 4 + byte]) << (8 * byte);
      }
      top->mem_rsp_data_i[word] = value;
    }
  }
}

// SAMPLE
void Bench::sample() {
  if (in_reset) {
    if (top->rsp_valid_o || top->mem_rd_req_valid_o || top->mem_wr_req_valid_o || top->mem_wbeat_valid_o ||
        top->err_valid_o) {
      fail("an output valid is asserted during reset");
    }
    if (top->init_done_o) fail("init_done_o is high during reset");
    return;
  }
  if (top->verdict_full_o) verdict_full_cycles++;
  if (top->ds_read_write_o) ds_read_write++;
  if (top->ds_paired_o) ds_paired++;
  if (top->ds_paired_rmw_o) ds_paired_rmw++;
  if (top->ds_paired_last_o) ds_paired_last++;

  // Credits return before this cycle's response is counted
  for (int port = 0; port < kPorts; port++) {
    if (drive_credits & (1u << port)) {
      credit_due[port].pop_front();
      credits_used[port]--;
    }
  }

  if (top->req_valid_i && top->req_ready_o) {
    if (!top->init_done_o) fail("request accepted before init_done_o");
    accept_request(presented);
    presented.reset();
  }

  // A request accepted in this cycle is younger than every waiting one
  if (top->s0_new_o) on_s0_take();

  if (top->wdata_valid_i && top->wdata_ready_o) {
    flit.req->flits_left--;
    flit_presented = false;
  }

  if (top->rsp_valid_o) on_response();

  if (drive_verdict) verdicts.pop_front();

  if (top->mem_rd_req_valid_o && top->mem_rd_req_ready_i) on_mem_request(false);
  if (top->mem_wr_req_valid_o && top->mem_wr_req_ready_i) on_mem_request(true);
  if (top->mem_wr_req_valid_o && !top->mem_wr_req_ready_i) wr_req_refused++;

  if (drive_pull) {
    beat_queue.push_back(pull_queue.front());
    pull_queue.pop_front();
  }

  if (top->mem_wbeat_valid_o && top->mem_wbeat_ready_i) on_write_beat();

  if (drive_rsp >= 0) send_mem_rsp(drive_rsp, drive_rsp_second);

  if (top->err_valid_o) on_error();
  on_event();
}

void Bench::on_error() {
  ErrRecord record;
  record.cycle = cycle;
  record.kind = top->err_kind_o;
  record.line = top->err_line_o;
  record.set = top->err_set_o;
  record.way = top->err_way_o;
  record.half = top->err_half_o;
  record.resp = top->err_resp_o;
  record.syndrome = top->err_syndrome_o;
  if (trace) {
    std::printf("%llu err kind %d line %s set %d way %d half %d resp %d syndrome 0x%x\n",
                static_cast<unsigned long long>(cycle), record.kind, hex(record.line).c_str(),
                record.set, record.way, record.half, record.resp, record.syndrome);
  }
  int kind = record.kind;
  uint64_t line = record.line;
  if (kind == ErrTagParity) tag_parity_logged = true;
  if (kind <= ErrTagParity) {
    ecc_log.push_back(record);
    return;
  }
  if (kind > ErrWriteBackResp) {
    fail("error log of unknown kind " + std::to_string(kind));
    return;
  }

  // A record sent after its queue was full carries the fields of the latest
  // error of its kind, so only its kind and a line of that kind are checked.
  if (count_by_kind) {
    kind_logged[kind]++;
    if (!errors_injected.count({kind, line})) {
      fail("error log of kind " + std::to_string(kind) + " names line " + hex(line) +
           ", which had no error of that kind");
    }
    return;
  }
  errors_logged[{kind, line}]++;
  int limit = errors_injected[{kind, line}] * (kind == ErrFillResp ? 2 : 1);
  if (errors_logged[{kind, line}] > limit) {
    fail("error log of kind " + std::to_string(kind) + " for line " + hex(line) +
         " beyond the errors injected");
  }
}

// One partition field serves the hit, miss and prefetch bits, so at most one
// of them may be set in a cycle.
void Bench::on_event() {
  int part = top->event_part_o;
  int demand_events = top->event_hit_o + top->event_miss_o + top->event_prefetch_o;
  if (demand_events > 1) fail("hit, miss and prefetch events share a cycle");
  if (top->event_hit_o) events.hit[part]++;
  if (top->event_miss_o) events.miss[part]++;
  if (top->event_prefetch_o) events.prefetch[part]++;
  if (top->event_evict_o) events.evict[top->event_evict_part_o]++;
  if (top->event_pf_hit_o) events.pf_hit[part]++;
  if (trace && (demand_events || top->event_evict_o)) {
    std::printf("%llu event%s%s%s part %d%s\n", static_cast<unsigned long long>(cycle),
                top->event_hit_o ? " hit" : "", top->event_miss_o ? " miss" : "",
                top->event_prefetch_o ? " prefetch" : "", part,
                top->event_evict_o ? (" evict part " + std::to_string(top->event_evict_part_o)).c_str() : "");
  }
}

// QUOTA COUNTS
// Each partition's count must equal its valid entries in the tag array.
int Bench::quota_count(int part) {
  return static_cast<int>((top->quota_count_o[part / 2] >> (16 * (part % 2))) & 0xffff);
}

void Bench::check_quota_counts() {
  if (tag_parity_logged) {
    std::printf("quota count check skipped: a tag parity error can hide the partition of the line it removes\n");
    return;
  }
  int held[kParts] = {};
  for (int set = 0; set < kSets; set++) {
    for (int way = 0; way < kWays; way++) {
      TagEntry entry = tag_entry(set, way);
      if (entry.valid) held[entry.part]++;
    }
  }
  for (int part = 0; part < kParts; part++) {
    if (held[part] > static_cast<int>(parts[part].quota)) {
      fail("partition " + std::to_string(part) + " holds " + std::to_string(held[part]) +
           " lines, over its quota of " + std::to_string(parts[part].quota));
    }
    if (quota_count(part) != held[part]) {
      fail("partition " + std::to_string(part) + " holds " + std::to_string(held[part]) +
           " lines in the tag array, its quota count is " + std::to_string(quota_count(part)));
    }
  }
}

// ARRAY ACCESS
// Arrays are found by name and geometry. A tag entry is taken as {valid,
// dirty, partition, tag, parity} from its top bit, with way w at bit
// w * kEntryBits, and a data word at {way, set} as the half's bytes in bits
// 255:0 with the check bits above. Every entry or word is matched against the
// reference before a bit of it is flipped.
void Bench::find_arrays() {
  if (tag_ram) return;
  for (const mxl::RamInstance& ram : mxl::ram_list()) {
    bool tags = ram.name.find("tag") != std::string::npos;
    if (tags && ram.depth == unsigned(kSets) && ram.width == unsigned(kWays * kEntryBits)) {
      tag_ram = &ram;
    }
    if (ram.name.find("nru") != std::string::npos && ram.width == unsigned(2 * kWays)) {
      nru_rams.push_back(&ram);
    }
    for (int half = 0; half < 2; half++) {
      bool named = ram.name.find("data") != std::string::npos &&
                   ram.name.find("half[" + std::to_string(half) + "]") != std::string::npos;
      if (named && ram.depth == unsigned(kSets * kWays) && ram.width == unsigned(8 * kHalfBytes + kEccBits)) {
        data_ram[half] = &ram;
      }
    }
  }
  // The NRU array is split into equal groups of sets, named in set order.
  std::sort(nru_rams.begin(), nru_rams.end(),
            [](const mxl::RamInstance* a, const mxl::RamInstance* b) { return a->name < b->name; });
  unsigned nru_sets = 0;
  for (const mxl::RamInstance* ram : nru_rams) nru_sets += ram->depth;
  if (!tag_ram || nru_sets != unsigned(kSets) || !data_ram[0] || !data_ram[1]) {
    std::string names;
    for (const mxl::RamInstance& ram : mxl::ram_list()) {
      names += " " + ram.name + " (" + std::to_string(ram.depth) + "x" + std::to_string(ram.width) + ")";
    }
    fail("cannot find the tag and NRU arrays and both data halves among:" + names);
    throw TestAbort("arrays");
  }
}

std::pair<uint32_t, uint32_t> Bench::nru_bits(int set) {
  find_arrays();
  unsigned group_sets = nru_rams.front()->depth;
  std::vector<uint32_t> row =
      mxl::ram_read(*nru_rams[unsigned(set) / group_sets], static_cast<unsigned>(set) % group_sets);
  return {row[0] >> kWays, row[0] & ((1u << kWays) - 1)};
}

TagEntry Bench::tag_entry(int set, int way) {
  find_arrays();
  std::vector<uint32_t> row = mxl::ram_read(*tag_ram, static_cast<unsigned>(set));
  TagEntry entry;
  for (int bit = 0; bit < kEntryBits; bit++) {
    int index = way * kEntryBits + bit;
    entry.raw |= static_cast<uint64_t>((row[index / 32] >> (index % 32)) & 1) << bit;
  }
  entry.valid = (entry.raw >> (kEntryBits - 1)) & 1;
  entry.dirty = (entry.raw >> (kEntryBits - 2)) & 1;
  entry.part = static_cast<int>((entry.raw >> (kEntryBits - 2 - kPartBits)) & (kParts - 1));
  entry.tag = (entry.raw >> 1) & ((uint64_t{1} << kTagBits) - 1);
  return entry;
}

int Bench::find_way(uint64_t line) {
  int found = -1;
  for (int way = 0; way < kWays; way++) {
    TagEntry entry = tag_entry(set_of(line), way);
    if (!entry.valid || entry.tag != tag_of(line)) continue;
    if (found >= 0) fail("line " + hex(line) + " is valid in ways " + std::to_string(found) + " and " + std::to_string(way));
    found = way;
  }
  return found;
}

int Bench::locate(uint64_t line) {
  int way = find_way(line);
  if (way < 0) {
    fail("line " + hex(line) + " is not valid in any way of set " + std::to_string(set_of(line)) +
         " (not resident, or the tag entry is not laid out as the bench assumes)");
    throw TestAbort("locate");
  }
  return way;
}

std::vector<uint32_t> Bench::data_word(int half, int set, int way) {
  find_arrays();
  return mxl::ram_read(*data_ram[half], static_cast<unsigned>(way * kSets + set));
}

void Bench::check_data_word(uint64_t line, int half, int way) {
  std::vector<uint32_t> word = data_word(half, set_of(line), way);
  const Line& expect = state(line).versions.back();
  for (int byte = 0; byte < kHalfBytes; byte++) {
    uint8_t seen = (word[byte / 4] >> (8 * (byte % 4))) & 0xff;
    if (seen != expect[half * kHalfBytes + byte]) {
      fail("data word {way " + std::to_string(way) + ", set " + std::to_string(set_of(line)) +
           "} of half " + std::to_string(half) + " does not hold line " + hex(line) +
           " in bits 255:0 (byte " + std::to_string(byte) + ")");
      throw TestAbort("data layout");
    }
  }
}

// A write is acknowledged before its data-store write, and an error record
// follows the response that found it, so the slice is left to settle first.
void Bench::settle() { run(kSettleCycles); }

void Bench::flip_data(uint64_t line, int half, const std::vector<int>& bits) {
  settle();
  int way = locate(line);
  check_data_word(line, half, way);
  for (int bit : bits) {
    mxl::ram_flip(*data_ram[half], static_cast<unsigned>(way * kSets + set_of(line)), static_cast<unsigned>(bit));
  }
}

void Bench::flip_tag(int set, int way, int bit) {
  settle();
  find_arrays();
  mxl::ram_flip(*tag_ram, static_cast<unsigned>(set), static_cast<unsigned>(way * kEntryBits + bit));
}

std::vector<ErrRecord> Bench::take_errors() {
  settle();
  std::vector<ErrRecord> taken;
  taken.swap(ecc_log);
  return taken;
}

int Bench::records(int kind, uint64_t line) const {
  auto found = errors_logged.find({kind, line});
  return found == errors_logged.end() ? 0 : found->second;
}

// No line valid in two ways, and no line outside its partition's way mask.
void Bench::scan_tags() {
  for (int set = 0; set < kSets; set++) {
    std::map<uint64_t, int> seen;
    for (int way = 0; way < kWays; way++) {
      TagEntry entry = tag_entry(set, way);
      if (!entry.valid) continue;
      auto [where, fresh] = seen.emplace(entry.tag, way);
      if (!fresh) {
        fail("set " + std::to_string(set) + ": tag " + hex(entry.tag) + " valid in ways " +
             std::to_string(where->second) + " and " + std::to_string(way));
      }
      if (!((parts[entry.part].way_mask >> way) & 1)) {
        fail("set " + std::to_string(set) + " way " + std::to_string(way) + ": line of partition " +
             std::to_string(entry.part) + " outside its way mask " + hex(parts[entry.part].way_mask));
      }
    }
  }
}

void Bench::accept_request(const ReqPtr& req) {
  if (trace) std::printf("%llu accept %s\n", static_cast<unsigned long long>(cycle), describe(*req).c_str());
  req->accepted = true;
  req->accept_cycle = cycle;
  accepted[req->op]++;
  before_s0.push_back(req);
  LineState& entry = state(req->line);
  if (req->op == OpPrefetch) return;

  demand[req->part]++;
  if (req->op == OpRead) {
    req->expect = entry.versions.back();
    req->bad_half[0] = entry.bad_half[0] || entry.poisoned[0];
    req->bad_half[1] = entry.bad_half[1] || entry.poisoned[1];
  } else {
    // A write covering a bad half replaces it, and a partial one is dropped
    // for that half with SLVERR. A write covering a poisoned half removes it
    // from the table, and a partial one merges into the stale data.
    for (int half = 0; half < 2; half++) {
      uint64_t touched = req->mask & half_mask(half);
      if (entry.poisoned[half] && touched == half_mask(half) && (!req->excl || req->excl_pass)) {
        entry.poisoned[half] = false;
        if (!entry.poisoned[half ^ 1]) poison_lines.erase(req->line);
      }
      if (!entry.bad_half[half] || touched == 0) continue;
      if (touched == half_mask(half)) {
        entry.bad_half[half] = false;
      } else {
        req->drop_half[half] = true;
        req->expect_resp = RespSlverr;
      }
    }
    if (req->excl) {
      uint64_t due = cycle + rand_range(knobs.verdict_lat_min, knobs.verdict_lat_max);
      if (!verdicts.empty()) due = std::max(due, verdicts.back().first);
      verdicts.emplace_back(due, req->excl_pass);
    }
    if (!req->excl || req->excl_pass) {
      Line next = entry.versions.back();
      for (int byte = 0; byte < kLineBytes; byte++) {
        if (((req->mask >> byte) & 1) && !req->drop_half[byte / kHalfBytes]) next[byte] = req->data[byte];
      }
      entry.versions.push_back(next);
      req->version = static_cast<int>(entry.versions.size()) - 1;
    }
  }
  entry.pending.push_back(req);
  tracked[track_key(req->port, req->op == OpWrite, req->tag)] = req;
  max_outstanding = std::max(max_outstanding, static_cast<int>(tracked.size()));
}

// INPUT QUEUE ORDER
// S0 takes the oldest waiting request of a port, and every older request of
// other ports that it leaves behind has been passed once more.
void Bench::on_s0_take() {
  int port = top->s0_new_port_o;
  auto taken = std::find_if(before_s0.begin(), before_s0.end(),
                            [&](const ReqPtr& req) { return req->port == port; });
  if (taken == before_s0.end() || (*taken)->line != top->s0_new_line_o) {
    fail("S0 took a request of port " + std::to_string(port) + " for line " + hex(top->s0_new_line_o) +
         " that is not that port's oldest waiting request");
    return;
  }
  if (trace) std::printf("%llu s0 takes %s\n", static_cast<unsigned long long>(cycle), describe(**taken).c_str());
  for (auto older = before_s0.begin(); older != taken; ++older) {
    (*older)->passed++;
    max_passed = std::max(max_passed, (*older)->passed);
    if ((*older)->passed == kPassLimit + 1) {
      fail("request " + describe(**older) + " was passed by more than " + std::to_string(kPassLimit) +
           " younger requests before S0");
    }
  }
  before_s0.erase(taken);
}

// RESPONSES
void Bench::on_response() {
  if (trace) {
    std::printf("%llu rsp port %d kind %d tag %d half %d last %d resp %d\n",
                static_cast<unsigned long long>(cycle), top->rsp_port_o, top->rsp_kind_o,
                top->rsp_tag_o, top->rsp_half_o, top->rsp_last_o, top->rsp_resp_o);
  }
  int port = top->rsp_port_o;
  int kind = top->rsp_kind_o;
  int tag = top->rsp_tag_o;
  int half = top->rsp_half_o;
  bool last = top->rsp_last_o;
  int resp = top->rsp_resp_o;

  if (credits_used[port] >= rsp_depth) {
    fail("response to port " + std::to_string(port) + " sent without a credit");
  }
  credits_used[port]++;
  uint64_t due = cycle + rand_range(knobs.credit_lat_min, knobs.credit_lat_max);
  if (port == knobs.slow_port) due += static_cast<uint64_t>(knobs.slow_credit_lat);
  if (!credit_due[port].empty()) due = std::max(due, credit_due[port].back());
  credit_due[port].push_back(due);

  auto found = tracked.find(track_key(port, kind, tag));
  if (found == tracked.end()) {
    fail(std::string("response ") + (kind ? "write" : "read") + " port " + std::to_string(port) +
         " tag " + std::to_string(tag) + " matches no outstanding request");
    return;
  }
  ReqPtr req = found->second;
  LineState& entry = state(req->line);
  if (req->expect_resp >= 0 && resp != req->expect_resp) {
    fail(describe(*req) + ": response " + std::to_string(resp) + ", test expects " +
         std::to_string(req->expect_resp));
  }

  if (kind == 1) {
    if (!last) fail(describe(*req) + ": write response without last");
    bool ok = resp == RespOkay || (resp == RespExokay && req->excl && req->excl_pass);
    bool dropped = req->drop_half[0] || req->drop_half[1];
    if (!ok && dropped) {
      if (resp != RespSlverr) fail(describe(*req) + ": partial write to a bad half got " + std::to_string(resp));
    } else if (!ok) {
      bool justified = false;
      for (auto& [when, error] : entry.thru_errors) {
        if (when >= req->accept_cycle && error == resp) justified = true;
      }
      if (!justified) {
        fail(describe(*req) + ": write response " + std::to_string(resp) +
             " with no write-through error on its line");
      }
      entry.thru_error_owed = false;
    }
    req->resp_seen = resp;
    complete(req);
    return;
  }

  // Read beat
  size_t beat = req->beats_seen++;
  if (beat >= req->halves.size()) {
    fail(describe(*req) + ": extra read beat");
    return;
  }
  if (half != req->halves[beat]) {
    fail(describe(*req) + ": beat " + std::to_string(beat) + " carries half " +
         std::to_string(half) + ", expected half " + std::to_string(req->halves[beat]));
  }
  bool final_beat = beat + 1 == req->halves.size();
  if (last != final_beat) fail(describe(*req) + ": last flag wrong on beat " + std::to_string(beat));

  if (req->bad_half[half] && resp != RespSlverr) {
    fail(describe(*req) + ": half " + std::to_string(half) +
         " holds an uncorrectable error on a dirty line, response " + std::to_string(resp) +
         " where SLVERR is expected");
  } else if (req->bad_half[half]) {
    // SLVERR as expected, no data to check
  } else if (resp == RespOkay || resp == RespExokay) {
    int expected = req->excl ? RespExokay : RespOkay;
    if (resp != expected) {
      fail(describe(*req) + ": read response " + std::to_string(resp) + ", expected " +
           std::to_string(expected));
    }
    int wrong_needed = 0;
    int wrong_other = 0;
    int first_wrong = -1;
    for (int byte = 0; byte < kHalfBytes; byte++) {
      uint8_t seen = (top->rsp_data_o[byte / 4] >> (8 * (byte % 4))) & 0xff;
      int index = half * 32 + byte;
      if (seen != req->expect[index]) {
        if (first_wrong < 0) first_wrong = index;
        if ((req->mask >> index) & 1) {
          wrong_needed++;
        } else {
          wrong_other++;
        }
      }
    }
    if (wrong_needed + wrong_other > 0) {
      std::string which;
      LineState& line_state = entry;
      for (size_t version = 0; version < line_state.versions.size(); version++) {
        bool match = true;
        for (int byte = 0; byte < kHalfBytes; byte++) {
          uint8_t seen = (top->rsp_data_o[byte / 4] >> (8 * (byte % 4))) & 0xff;
          if (seen != line_state.versions[version][half * 32 + byte]) match = false;
        }
        if (match) which = ", data equals reference version " + std::to_string(version);
      }
      fail(describe(*req) + ": half " + std::to_string(half) + " data wrong in " +
           std::to_string(wrong_needed) + " needed and " + std::to_string(wrong_other) +
           " other bytes (first byte " + std::to_string(first_wrong) + ")" + which +
           " of " + std::to_string(line_state.versions.size() - 1));
    }
  } else {
    bool justified = false;
    for (auto& error : entry.read_errors) {
      if (error.cycle >= req->accept_cycle && error.resp == resp && error.half == half) {
        justified = true;
        entry.fills_reported.insert(error.fill);
      }
    }
    if (!justified) {
      fail(describe(*req) + ": read response " + std::to_string(resp) +
           " with no fill error on its line since it was accepted");
    }
  }
  if (req->resp_seen < 0) req->resp_seen = resp;
  if (final_beat) complete(req);
}

void Bench::complete(const ReqPtr& req) {
  // Reads of one line may finish out of order among themselves, because a
  // fill serves every waiting read by halves. Nothing may pass a write bound
  // for the same port. Responses to different ports leave from queues of
  // their own, so their order is free, and the data checks cover the order in
  // which the pieces took effect.
  LineState& entry = state(req->line);
  for (const ReqPtr& older : entry.pending) {
    if (older == req) break;
    if (older->port == req->port && (older->op == OpWrite || req->op == OpWrite)) {
      fail(describe(*req) + ": completed ahead of older " + describe(*older));
      break;
    }
  }
  entry.pending.erase(std::find(entry.pending.begin(), entry.pending.end(), req));
  if (req->version > entry.completed_version) entry.completed_version = req->version;
  req->done = true;
  req->done_cycle = cycle;
  tracked.erase(track_key(req->port, req->op == OpWrite, req->tag));
  release_tag(req);
  completed++;
  last_progress = cycle;
}

// MEMORY MODEL
void Bench::on_mem_request(bool write) {
  MemTxn txn;
  txn.write = write;
  if (write) {
    if (!top->mem_wr_req_write_o) fail("read presented on the write request channel");
    txn.line = top->mem_wr_req_line_o;
    txn.src = top->mem_wr_req_src_o;
    txn.idx = top->mem_wr_req_idx_o;
  } else {
    if (top->mem_rd_req_write_o) fail("write presented on the read request channel");
    txn.line = top->mem_rd_req_line_o;
    txn.crit = top->mem_rd_req_crit_half_o;
    txn.src = top->mem_rd_req_src_o;
    txn.idx = top->mem_rd_req_idx_o;
  }
  txn.accept_cycle = cycle;
  int key = txn.src * 256 + txn.idx;
  txn.serial = ++mem_serial;
  if (trace) {
    std::printf("%llu mem %s line %s crit %d src %d idx %d\n", static_cast<unsigned long long>(cycle),
                txn.write ? "write" : "read", hex(txn.line).c_str(), txn.crit, txn.src, txn.idx);
  }
  const char* what = txn.write ? "memory write" : "memory read";

  if (slice_of(txn.line, hash_plain) != slice_idx) {
    fail(std::string(what) + " of line " + hex(txn.line) + " that belongs to slice " +
         std::to_string(slice_of(txn.line, hash_plain)));
  }
  if (lines.find(txn.line) == lines.end()) {
    fail(std::string(what) + " of line " + hex(txn.line) + " that no request touched");
  }
  if (mem_txns.count(key)) {
    fail(std::string(what) + " reuses source " + std::to_string(txn.src) + " index " +
         std::to_string(txn.idx) + " while it is outstanding");
    return;
  }
  LineState& entry = state(txn.line);
  if (entry.mem_busy) {
    fail(std::string(what) + " of line " + hex(txn.line) +
         " while another memory transaction to it is outstanding");
  }
  entry.mem_busy = true;

  if (!txn.write) {
    if (txn.src != SrcMshr) fail("memory read from the write-back buffer");
    auto once = read_error_once.find(txn.line);
    auto fixed = read_error_lines.find(txn.line);
    if (once != read_error_once.end()) {
      txn.resp[0] = txn.resp[1] = once->second;
      read_error_once.erase(once);
    } else if (fixed != read_error_lines.end()) {
      txn.resp[0] = txn.resp[1] = fixed->second;
    } else if (read_error_half_lines.count(txn.line)) {
      txn.resp[read_error_half_lines[txn.line]] = RespSlverr;
    } else if (rand_range(0, 999) < knobs.rd_err_permille) {
      int error = chance(50) ? RespSlverr : RespDecerr;
      int halves = rand_range(0, 2);
      if (halves != 1) txn.resp[0] = error;
      if (halves != 0) txn.resp[1] = error;
    }
    txn.ready = cycle + rand_range(knobs.rd_lat_min, knobs.rd_lat_max);
    entry.mem_reads++;
    entry.last_read_req_cycle = cycle;
    mem_reads++;
    mem_mshr_reads++;
    max_mshr_reads = std::max(max_mshr_reads, mem_mshr_reads);
    if (mem_mshr_reads > num_mshrs) fail("more memory reads outstanding than MSHRs");
    return_queue.push_back(key);
  } else {
    auto fixed = write_error_lines.find(txn.line);
    if (fixed != write_error_lines.end()) {
      txn.resp[0] = fixed->second;
    } else if (rand_range(0, 999) < knobs.wr_err_permille) {
      txn.resp[0] = chance(50) ? RespSlverr : RespDecerr;
    }
    txn.lower_bound = std::max(entry.mem_version, entry.completed_version);
    entry.mem_writes++;
    entry.last_write_req_cycle = cycle;
    mem_writes++;
    if (txn.src == SrcWbb) {
      mem_wbb_unwritten++;
      mem_wbb_in_flight++;
      max_wbb_unwritten = std::max(max_wbb_unwritten, mem_wbb_unwritten);
      max_wbb_in_flight = std::max(max_wbb_in_flight, mem_wbb_in_flight);
      if (mem_wbb_unwritten > num_wbb) fail("more write-backs waiting for W than WBB entries");
      if (mem_wbb_in_flight > num_wbb + num_wpt) {
        fail("more write-backs waiting for B than WBB and write-pending entries");
      }
    }
    pull_queue.push_back(key);
  }
  mem_txns[key] = txn;
}

void Bench::on_write_beat() {
  if (beat_queue.empty()) {
    fail("write beat presented with no pulled write");
    return;
  }
  MemTxn& txn = mem_txns[beat_queue.front()];
  int beat = txn.beats++;
  write_beat_cycles.push_back(cycle);
  bool last = top->mem_wbeat_last_o;
  if (last != (beat == 1)) fail("write beat " + std::to_string(beat) + " has a wrong last flag");
  uint64_t strb = top->mem_wbeat_strb_o;
  for (int byte = 0; byte < kHalfBytes; byte++) {
    txn.data[beat * 32 + byte] = (top->mem_wbeat_data_o[byte / 4] >> (8 * (byte % 4))) & 0xff;
  }
  txn.strb |= (strb & 0xffffffffu) << (32 * beat);
  if (beat == 1) {
    check_mem_write(txn);
    txn.ready = cycle + rand_range(knobs.b_lat_min, knobs.b_lat_max);
    state(txn.line).last_wlast_cycle = cycle;
    return_queue.push_back(beat_queue.front());
    beat_queue.pop_front();
    if (txn.src == SrcWbb) mem_wbb_unwritten--;
  }
}

// A memory write must carry a state of the line that the reference has held,
// no older than the last write completed before it was requested.
void Bench::check_mem_write(MemTxn& txn) {
  // Take the oldest allowed version that matches, because a write-through
  // covers only its own bytes and later writes may leave them unchanged.
  LineState& entry = state(txn.line);
  auto matches = [&](int version) {
    for (int byte = 0; byte < kLineBytes; byte++) {
      if (((txn.strb >> byte) & 1) && txn.data[byte] != entry.versions[version][byte]) return false;
    }
    return true;
  };
  int found = -1;
  int newest = static_cast<int>(entry.versions.size()) - 1;
  for (int version = txn.lower_bound; version <= newest && found < 0; version++) {
    if (matches(version)) found = version;
  }
  for (int version = txn.lower_bound - 1; version >= 0 && found < 0; version--) {
    if (matches(version)) found = version;
  }
  std::string where = std::string(txn.src == SrcWbb ? "write-back" : "write-through") +
                      " of line " + hex(txn.line) + " set " + std::to_string(set_of(txn.line)) +
                      " strobes " + hex(txn.strb);
  uint64_t bad = (entry.bad_half[0] ? half_mask(0) : 0) | (entry.bad_half[1] ? half_mask(1) : 0);
  if (txn.src == SrcWbb && txn.strb != ~bad) {
    fail(where + (bad ? " should clear exactly the strobes of its uncorrectable half"
                      : " does not set every strobe"));
  }
  if (txn.src == SrcMshr) {
    uint64_t covered = 0;
    for (const ReqPtr& req : entry.pending) {
      if (req->op == OpWrite && (req->mask & ~txn.strb) == 0) covered |= req->mask;
    }
    if (covered != txn.strb) fail(where + " strobes are not those of pending write pieces");
  }
  if (found < 0) {
    fail(where + " carries data the line never held");
  } else if (found < txn.lower_bound) {
    fail(where + " carries reference version " + std::to_string(found) +
         ", older than version " + std::to_string(txn.lower_bound) + " already completed");
  } else {
    entry.mem_version = found;
  }
  Line image = memory_line(txn.line);
  for (int byte = 0; byte < kLineBytes; byte++) {
    if ((txn.strb >> byte) & 1) image[byte] = txn.data[byte];
  }
  memory[txn.line] = image;

  // A bad half written back with its strobes clear enters the poison table,
  // and reads of it get SLVERR until a write covers it. With the table full,
  // it reads as the older memory data from then on.
  if (txn.src == SrcWbb && bad) {
    for (int half = 0; half < 2; half++) {
      if (!entry.bad_half[half]) continue;
      if (poison_lines.count(txn.line) || static_cast<int>(poison_lines.size()) < kPoison) {
        poison_lines.insert(txn.line);
        entry.poisoned[half] = true;
      } else {
        poison_full++;
      }
    }
    entry.bad_half[0] = entry.bad_half[1] = false;
    rebase(txn.line, bad);
  }
}

void Bench::rebase(uint64_t line, uint64_t mask) {
  LineState& entry = state(line);
  Line next = entry.versions.back();
  Line image = memory_line(line);
  for (int byte = 0; byte < kLineBytes; byte++) {
    if ((mask >> byte) & 1) next[byte] = image[byte];
  }
  entry.versions.push_back(next);
  entry.completed_version = entry.mem_version = static_cast<int>(entry.versions.size()) - 1;
}

void Bench::send_mem_rsp(int key, bool second) {
  MemTxn& txn = mem_txns[key];
  if (trace) {
    std::printf("%llu mem %s line %s beat %d resp %d\n", static_cast<unsigned long long>(cycle),
                txn.write ? "b" : "r", hex(txn.line).c_str(), second, txn.write ? txn.resp[0] : txn.resp[second ? txn.crit ^ 1 : txn.crit]);
  }
  LineState& entry = state(txn.line);
  if (txn.write) {
    entry.last_b_cycle = cycle;
    if (txn.resp[0] != RespOkay) {
      int kind = txn.src == SrcWbb ? ErrWriteBackResp : ErrWriteThruResp;
      errors_injected[{kind, txn.line}]++;
      if (txn.src == SrcMshr) {
        entry.thru_errors.emplace_back(cycle, txn.resp[0]);
        entry.thru_error_owed = true;
      }
    }
    if (txn.src == SrcWbb) mem_wbb_in_flight--;
  } else {
    int half = second ? txn.crit ^ 1 : txn.crit;
    if (txn.resp[half] != RespOkay) {
      if (!second || txn.resp[txn.crit] == RespOkay) errors_injected[{ErrFillResp, txn.line}]++;
      FillError error;
      error.cycle = cycle;
      error.resp = txn.resp[half];
      error.half = half;
      error.fill = txn.serial;
      entry.read_errors.push_back(error);
    }
    if (!second) {
      entry.last_fill_cycle = cycle;
      second_beats.push_back(key);
      return;
    }
    mem_mshr_reads--;
  }
  entry.mem_busy = false;
  mem_txns.erase(key);
}

// END OF TEST
void Bench::readback() {
  knobs.rd_err_permille = 0;
  knobs.wr_err_permille = 0;
  read_error_lines.clear();
  read_error_once.clear();
  read_error_half_lines.clear();
  write_error_lines.clear();
  std::vector<uint64_t> touched;
  for (auto& [line, entry] : lines) touched.push_back(line);
  for (uint64_t line : touched) {
    int port = rand_range(0, kPorts - 1);
    run_until([&] { return tag_free(port, OpRead, 16) && req_queue[port].size() < 4; }, 50000,
              "a free read tag for the read-back");
    ReqPtr req = read(line, port, 0, chance(50));
    LineState& entry = state(line);
    if (!entry.bad_half[0] && !entry.bad_half[1] && !entry.poisoned[0] && !entry.poisoned[1]) {
      req->expect_resp = RespOkay;
    }
    issue(req);
  }
  drain();
}

void Bench::finish() {
  drain();
  readback();
  run_until([&] { return mem_txns.empty(); }, 50000, "memory transactions to complete");
  run(200);
  for (auto& [line, entry] : lines) {
    if (entry.thru_error_owed) {
      fail("write-through of line " + hex(line) + " returned an error that no write response carried");
    }
  }
  // A failed fill is logged only when a demand read waited on it, and a
  // design may log each failed half, so fill records are bounded both ways.
  // Under count_by_kind, every error gives exactly one record of its kind.
  if (count_by_kind) {
    int injected[ErrWriteBackResp + 1] = {};
    for (auto& [key, count] : errors_injected) injected[key.first] += count;
    for (int kind = ErrFillResp; kind <= ErrWriteBackResp; kind++) {
      if (kind_logged[kind] != injected[kind]) {
        fail(std::to_string(injected[kind]) + " errors of kind " + std::to_string(kind) + " injected, " +
             std::to_string(kind_logged[kind]) + " records logged");
      }
    }
  } else {
    for (auto& [key, count] : errors_injected) {
      int logged = errors_logged.count(key) ? errors_logged[key] : 0;
      if (key.first == ErrFillResp) {
        int reported = static_cast<int>(state(key.second).fills_reported.size());
        if (logged < reported || logged > 2 * count) {
          fail("line " + hex(key.second) + ": " + std::to_string(count) + " failed fills, " +
               std::to_string(reported) + " of them seen by reads, " + std::to_string(logged) +
               " logged");
        }
      } else if (logged != count) {
        fail("line " + hex(key.second) + ": " + std::to_string(count) + " errors of kind " +
             std::to_string(key.first) + " injected, " + std::to_string(logged) + " logged");
      }
    }
  }
  if (!mem_txns.empty()) fail(std::to_string(mem_txns.size()) + " memory transactions never completed");
  for (const ErrRecord& record : ecc_log) {
    // The read-back of every line reads each poisoned half once more.
    if (record.kind == ErrPoisonRead && state(record.line).poisoned[record.half]) continue;
    fail("error log of kind " + std::to_string(record.kind) + " for line " + hex(record.line) + " set " +
         std::to_string(record.set) + " way " + std::to_string(record.way) + " at cycle " +
         std::to_string(record.cycle) + " with no error injected");
  }
  ecc_log.clear();
  if (check_events && !had_mid_reset) {
    for (int part = 0; part < kParts; part++) {
      uint64_t counted = static_cast<uint64_t>(events.hit[part]) + static_cast<uint64_t>(events.miss[part]);
      if (counted != demand[part]) {
        fail("partition " + std::to_string(part) + ": " + std::to_string(demand[part]) +
             " demand pieces but " + std::to_string(events.hit[part]) + " hit and " +
             std::to_string(events.miss[part]) + " miss events");
      }
    }
  }
  if (check_tags) scan_tags();
  check_quota_counts();
  std::printf(
      "cycles %llu, accepted %llu reads %llu writes %llu prefetches, memory %llu reads %llu "
      "writes, peak %d MSHR reads %d write-backs before W %d before B, %zu lines\n",
      static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(accepted[OpRead]),
      static_cast<unsigned long long>(accepted[OpWrite]),
      static_cast<unsigned long long>(accepted[OpPrefetch]),
      static_cast<unsigned long long>(mem_reads), static_cast<unsigned long long>(mem_writes),
      max_mshr_reads, max_wbb_unwritten, max_wbb_in_flight, lines.size());
}
