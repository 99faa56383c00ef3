#include <algorithm>

#include "Vmxl_tb.h"
#include "tb_env.h"

Agent::Agent(Env &env, int port, uint64_t seed) : env_(env), port_(port), rng_(seed) {}

void Agent::push(const TxnPtr &txn) {
  txn->port = port_;
  if (!txn->seq) txn->seq = env_.next_seq();
  if (txn->write) {
    if (txn->wdata.size() != size_t(txn->beats()) || txn->wstrb.size() != size_t(txn->beats()))
      Log::error("testbench: write %s has %zu data beats", txn->str().c_str(), txn->wdata.size());
    wq_.push_back(txn);
  } else {
    rq_.push_back(txn);
  }
}

bool Agent::ready_to_issue(const TxnPtr &txn) const {
  return outstanding_ < size_t(cfg.max_outstanding) && env_.done(txn->after) && txn->delay <= 0;
}

bool Agent::idle() const {
  return rq_.empty() && wq_.empty() && !ar_cur_ && staged_.empty() && w_order_.empty() && outstanding_ == 0;
}

uint64_t Agent::oldest_read_start() const {
  uint64_t oldest = kNever;
  for (auto &[id, queue] : r_out_)
    for (auto &state : queue) oldest = std::min(oldest, state.txn->t_addr);
  return oldest;
}

void Agent::flush() {
  rq_.clear();
  wq_.clear();
  ar_cur_.reset();
  aw_cur_.reset();
  staged_.clear();
  w_order_.clear();
  r_out_.clear();
  b_out_.clear();
  excl_.clear();
  r_mid_piece_id_ = -1;
  outstanding_ = 0;
  w_bubble_ = 0;
}

void Agent::drive() {
  Vmxl_tb *top = env_.top;
  int p = port_;

  if (env_.in_reset() && !env_.offer_in_reset) {
    top->s_ar_valid[p] = 0;
    top->s_aw_valid[p] = 0;
    top->s_w_valid[p] = 0;
    top->s_r_ready[p] = 0;
    top->s_b_ready[p] = 0;
    return;
  }

  // AR
  if (!rq_.empty() && rq_.front()->delay > 0) rq_.front()->delay--;
  if (!ar_cur_ && !rq_.empty() && ready_to_issue(rq_.front())) {
    ar_cur_ = rq_.front();
    rq_.pop_front();
    outstanding_++;
  }
  top->s_ar_valid[p] = ar_cur_ != nullptr;
  if (ar_cur_) {
    top->s_ar_id[p] = ar_cur_->id;
    top->s_ar_addr[p] = ar_cur_->addr;
    top->s_ar_len[p] = ar_cur_->len;
    top->s_ar_size[p] = ar_cur_->size;
    top->s_ar_burst[p] = ar_cur_->burst;
    top->s_ar_lock[p] = ar_cur_->lock;
    top->s_ar_cache[p] = ar_cur_->cache;
    top->s_ar_prot[p] = ar_cur_->prot;
    top->s_ar_user[p] = ar_cur_->user;
  }

  // AW staging; W order follows staging order
  if (!wq_.empty() && wq_.front()->delay > 0) wq_.front()->delay--;
  if (staged_.empty() && !wq_.empty() && ready_to_issue(wq_.front())) {
    TxnPtr txn = wq_.front();
    wq_.pop_front();
    txn->t_staged = env_.now();
    auto state = std::make_shared<WriteState>();
    state->txn = txn;
    state->ops = env_.model.write_begin(*txn);
    state->piece_of = burst_pieces(txn->addr, txn->len, txn->size, txn->burst);
    staged_.push_back(state);
    w_order_.push_back(state);
    outstanding_++;
  }
  aw_cur_.reset();
  if (!staged_.empty() && env_.now() >= staged_.front()->txn->t_staged + staged_.front()->txn->aw_delay)
    aw_cur_ = staged_.front()->txn;
  top->s_aw_valid[p] = aw_cur_ != nullptr;
  if (aw_cur_) {
    top->s_aw_id[p] = aw_cur_->id;
    top->s_aw_addr[p] = aw_cur_->addr;
    top->s_aw_len[p] = aw_cur_->len;
    top->s_aw_size[p] = aw_cur_->size;
    top->s_aw_burst[p] = aw_cur_->burst;
    top->s_aw_lock[p] = aw_cur_->lock;
    top->s_aw_cache[p] = aw_cur_->cache;
    top->s_aw_prot[p] = aw_cur_->prot;
    top->s_aw_user[p] = aw_cur_->user;
  }

  // W, with bubbles decided only while no beat is offered
  bool w_valid = false;
  if (!w_order_.empty()) {
    Txn &txn = *w_order_.front()->txn;
    bool offered = top->s_w_valid[p];
    if (env_.now() >= txn.t_staged + txn.w_delay) {
      if (offered || !rng_.pct(txn.w_gap)) w_valid = true;
    }
    if (w_valid) {
      int n = txn.w_beats;
      auto &wide = top->s_w_data[p];
      for (int word = 0; word < kBusBytes / 4; word++) {
        uint32_t value = 0;
        for (int b = 0; b < 4; b++) value |= uint32_t(txn.wdata[n][word * 4 + b]) << (8 * b);
        wide[word] = value;
      }
      top->s_w_strb[p] = txn.wstrb[n];
      top->s_w_last[p] = n == txn.len;
    }
  }
  top->s_w_valid[p] = w_valid;

  r_ready_ = !rng_.pct(cfg.r_stall);
  b_ready_ = !rng_.pct(cfg.b_stall);
  top->s_r_ready[p] = r_ready_;
  top->s_b_ready[p] = b_ready_;
}

void Agent::sample(uint64_t now) {
  Vmxl_tb *top = env_.top;
  int p = port_;

  // AR
  if (ar_cur_ && top->s_ar_ready[p]) {
    ar_cur_->t_addr = now;
    ReadState state;
    state.txn = ar_cur_;
    state.beats = burst_beats(ar_cur_->addr, ar_cur_->len, ar_cur_->size, ar_cur_->burst);
    state.piece_of = burst_pieces(ar_cur_->addr, ar_cur_->len, ar_cur_->size, ar_cur_->burst);
    r_out_[ar_cur_->id].push_back(state);
    ar_cur_.reset();
    env_.handshakes++;
    if (env_.first_accept == kNever) env_.first_accept = now;
  }

  // AW
  if (aw_cur_ && top->s_aw_ready[p]) {
    aw_cur_->t_addr = now;
    auto state = staged_.front();
    b_out_[aw_cur_->id].push_back(state);
    for (auto &op : state->ops)
      if (op->start != kNever) op->start = now;
    staged_.pop_front();
    env_.handshakes++;
    if (env_.first_accept == kNever) env_.first_accept = now;
  }

  // W
  if (top->s_w_valid[p] && top->s_w_ready[p]) {
    auto state = w_order_.front();
    Txn &txn = *state->txn;
    int n = txn.w_beats++;
    if (txn.t_first_w == kNever) txn.t_first_w = now;
    write_beats++;
    env_.handshakes++;
    if (txn.t_addr == kNever && env_.check_memory_side)
      Log::error("port %d: W beat accepted before its AW (%s)", p, txn.str().c_str());
    if (n == txn.len || state->piece_of[n + 1] != state->piece_of[n])
      env_.model.piece_written(state->ops[state->piece_of[n]], now);
    if (n == txn.len) {
      txn.t_last_w = now;
      w_order_.pop_front();
    }
  }

  // B
  if (b_ready_ && top->s_b_valid[p]) {
    env_.handshakes++;
    uint32_t id = top->s_b_id[p];
    auto &queue = b_out_[id];
    if (queue.empty()) {
      Log::error("port %d: B with ID %u and no write outstanding", p, id);
    } else {
      auto state = queue.front();
      queue.pop_front();
      if (state->txn->t_last_w == kNever || state->txn->t_last_w >= now)
        Log::error("port %d: B before the last W beat of %s", p, state->txn->str().c_str());
      check_write_resp(*state, top->s_b_resp[p], now);
      finish(state->txn);
    }
  }

  // R
  if (r_ready_ && top->s_r_valid[p]) {
    env_.handshakes++;
    uint32_t id = top->s_r_id[p];
    if (env_.check_memory_side && r_mid_piece_id_ >= 0 && uint32_t(r_mid_piece_id_) != id)
      Log::error("port %d: R beat of ID %u inside a line piece of ID %d", p, id, r_mid_piece_id_);
    auto &queue = r_out_[id];
    if (queue.empty()) {
      Log::error("port %d: R with ID %u and no read outstanding", p, id);
    } else {
      ReadState &state = queue.front();
      BusData data;
      auto &wide = top->s_r_data[p];
      for (int word = 0; word < kBusBytes / 4; word++)
        for (int b = 0; b < 4; b++) data[word * 4 + b] = uint8_t(wide[word] >> (8 * b));
      bool last = top->s_r_last[p];
      check_read_beat(state, data, top->s_r_resp[p], last, now);
      int done = state.txn->beats_done;
      bool piece_open = done < state.txn->beats() && state.piece_of[done] == state.piece_of[done - 1];
      r_mid_piece_id_ = piece_open ? int(id) : -1;
      if (state.txn->beats_done == state.txn->beats()) {
        TxnPtr txn = state.txn;
        queue.pop_front();
        finish(txn);
      }
    }
  }
}

void Agent::check_read_beat(ReadState &state, const BusData &data, int resp, bool last, uint64_t now) {
  Txn &txn = *state.txn;
  int n = txn.beats_done++;
  if (n == 0) {
    txn.t_first_r = now;
    first_beat_latency.push_back(now - txn.t_addr);
  }
  if (n == 0 || state.piece_of[n] != state.piece_of[n - 1]) state.piece_start = now;
  read_beats++;
  read_bytes += state.beats[n].hi - state.beats[n].lo + 1;
  txn.rdata.push_back(data);
  txn.rresp.push_back(uint8_t(resp));

  if (last != (n == txn.len))
    Log::error("port %d: RLAST %d on beat %d of %s", port_, last, n + 1, txn.str().c_str());

  // Exclusive reads of one line piece get EXOKAY on every beat, wider ones OKAY
  bool one_piece = state.piece_of.back() == 0;
  uint64_t line = line_of(state.beats[n].addr);
  if (resp == kExokay) {
    if (!txn.lock || !one_piece)
      Log::error("port %d: EXOKAY on beat %d of %s", port_, n + 1, txn.str().c_str());
    else if (last)
      excl_[txn.id].push_back({line, state.piece_start});
  } else if (resp != kOkay) {
    // A fill error reaches only the beats of its own half
    if (!env_.error_allowed(line, false, resp, txn.t_addr, now, int((state.beats[n].addr >> 5) & 1)))
      Log::error("port %d: %s on beat %d of %s with no error injected on line 0x%llx", port_, resp_name(resp), n + 1,
                 txn.str().c_str(), (unsigned long long)line);
    // The monitor acts when the piece reaches its slice, before its data is
    // known, so an exclusive read that fails still holds its reservation
    if (txn.lock && one_piece && last) excl_[txn.id].push_back({line, state.piece_start});
    return;
  } else if (txn.lock && one_piece) {
    Log::error("port %d: OKAY on beat %d of %s, an exclusive read of one line piece gets EXOKAY", port_, n + 1,
               txn.str().c_str());
  }
  if (!txn.check_data) return;

  const Beat &beat = state.beats[n];
  uint64_t base = beat.addr & ~uint64_t(kBusBytes - 1);
  int bad = 0;
  for (int lane = beat.lo; lane <= beat.hi; lane++) {
    uint64_t addr = base + lane;
    if (env_.model.read_legal(addr, data[lane], txn.t_addr, state.piece_start)) continue;
    if (bad++ < 4)
      Log::error("port %d: %s beat %d byte 0x%llx read %02x, legal {%s}", port_, txn.str().c_str(), n + 1,
                 (unsigned long long)addr, data[lane],
                 env_.model.legal_values(addr, txn.t_addr, state.piece_start).c_str());
  }
  if (bad) txn.mismatch = true;

  // At the last beat of a piece whose beats all read good data, the bytes
  // must come from one instant
  bool piece_ends = n == txn.len || state.piece_of[n + 1] != state.piece_of[n];
  if (!piece_ends || txn.mismatch) return;
  std::vector<std::pair<int, uint8_t>> bytes;
  for (int k = n; k >= 0 && state.piece_of[k] == state.piece_of[n]; k--) {
    if (txn.rresp[k] != kOkay && txn.rresp[k] != kExokay) return;
    uint64_t lanes_base = state.beats[k].addr & ~uint64_t(kBusBytes - 1);
    for (int lane = state.beats[k].lo; lane <= state.beats[k].hi; lane++)
      bytes.push_back({int((lanes_base + lane) % kLineBytes), txn.rdata[k][lane]});
  }
  std::string why;
  if (!env_.model.piece_atomic(line, bytes, txn.t_addr, state.piece_start, &why))
    Log::error("port %d: %s line piece ending at beat %d is not atomic: %s", port_, txn.str().c_str(), n + 1,
               why.c_str());
}

void Agent::check_write_resp(WriteState &state, int resp, uint64_t now) {
  Txn &txn = *state.txn;
  txn.bresp = uint8_t(resp);
  bool maybe = false;
  bool one_piece = state.piece_of.back() == 0;
  uint64_t line = line_of(txn.addr);

  if (resp == kExokay) {
    // Some reservation on the line must not be replaced before the write
    // and must see no other write to the line completed since it was set
    auto &held = excl_[txn.id];
    bool reserved = false, clean = false;
    for (size_t k = 0; k < held.size(); k++) {
      if (held[k].line != line || held[k].set_after >= now) continue;
      if (k + 1 < held.size() && held[k + 1].set_after < txn.t_last_w) continue;
      reserved = true;
      clean |= !env_.model.write_between(line, held[k].set_after, txn.t_last_w, state.ops);
    }
    if (!txn.lock || !one_piece)
      Log::error("port %d: EXOKAY on %s", port_, txn.str().c_str());
    else if (!reserved)
      Log::error("port %d: EXOKAY on %s without a reservation from an exclusive read", port_, txn.str().c_str());
    else if (!clean)
      Log::error("port %d: EXOKAY on %s after another write to the line completed", port_, txn.str().c_str());
    retire_reservations(txn.id, txn.t_addr);
  } else if (resp == kOkay) {
    // A failed exclusive write changes nothing and clears its own reservation
    if (txn.lock && one_piece) {
      retire_reservations(txn.id, txn.t_addr);
      txn.excl_failed = true;
      env_.model.write_cancel(state.ops);
      return;
    }
  } else {
    bool allowed = false;
    for (auto &beat : burst_beats(txn.addr, txn.len, txn.size, txn.burst))
      allowed |= env_.error_allowed(line_of(beat.addr), true, resp, txn.t_addr, now);
    if (!allowed)
      Log::error("port %d: %s on %s with no error injected", port_, resp_name(resp), txn.str().c_str());
    maybe = true;
  }
  env_.model.write_end(state.ops, now, maybe);
}

// Reservations set before the write's AW were used or replaced by the time
// the write reached its slice
void Agent::retire_reservations(uint32_t id, uint64_t before) {
  auto &held = excl_[id];
  held.erase(std::remove_if(held.begin(), held.end(), [&](const Reservation &r) { return r.set_after < before; }),
             held.end());
}

void Agent::finish(const TxnPtr &txn) {
  txn->t_done = env_.now();
  if (Log::verbose)
    Log::info("done %s addr@%llu lastw@%llu end@%llu resp %s", txn->str().c_str(), (unsigned long long)txn->t_addr,
              (unsigned long long)txn->t_last_w, (unsigned long long)txn->t_done,
              resp_name(txn->write ? txn->bresp : (txn->rresp.empty() ? 0 : txn->rresp[0])));
  completed++;
  outstanding_--;
  env_.mark_done(txn->seq);
  if (txn->on_done) txn->on_done(*txn);
}

void Agent::describe() const {
  if (ar_cur_) Log::info("  port %d AR offered, not accepted: %s", port_, ar_cur_->str().c_str());
  for (auto &state : staged_) Log::info("  port %d AW offered, not accepted: %s", port_, state->txn->str().c_str());
  for (auto &state : w_order_)
    if (state->txn->t_addr != kNever)
      Log::info("  port %d W beats %d of %d sent after AW at %llu: %s", port_, state->txn->w_beats,
                state->txn->beats(), (unsigned long long)state->txn->t_addr, state->txn->str().c_str());
  for (auto &[id, queue] : r_out_)
    for (auto &state : queue)
      Log::info("  port %d R %d of %d beats after AR at %llu: %s", port_, state.txn->beats_done, state.txn->beats(),
                (unsigned long long)state.txn->t_addr, state.txn->str().c_str());
  for (auto &[id, queue] : b_out_)
    for (auto &state : queue)
      if (state->txn->t_last_w != kNever)
        Log::info("  port %d B awaited, AW at %llu, last W at %llu: %s", port_, (unsigned long long)state->txn->t_addr,
                  (unsigned long long)state->txn->t_last_w, state->txn->str().c_str());
}
