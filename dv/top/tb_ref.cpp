#include "tb_ref.h"

#include <algorithm>

// MEMORY IMAGE
uint8_t MemImage::read(uint64_t addr) const {
  auto it = lines_.find(line_of(addr));
  if (it == lines_.end()) return initial(addr);
  return it->second[addr % kLineBytes];
}

void MemImage::write(uint64_t addr, uint8_t value) {
  uint64_t line = line_of(addr);
  auto it = lines_.find(line);
  if (it == lines_.end()) {
    std::array<uint8_t, kLineBytes> fresh;
    for (int b = 0; b < kLineBytes; b++) fresh[b] = initial(line * kLineBytes + b);
    it = lines_.emplace(line, fresh).first;
  }
  it->second[addr % kLineBytes] = value;
}

// REFERENCE MODEL
RefModel::LineState &RefModel::line_state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState state;
  for (int b = 0; b < kLineBytes; b++) state.value[b] = image_.initial(line * kLineBytes + b);
  return lines_.emplace(line, std::move(state)).first->second;
}

bool RefModel::before(const WriteOp &a, const WriteOp &b) const {
  if (a.end != kNever && a.end < b.start) return true;
  return same_id_order && a.port == b.port && a.id == b.id && a.seq < b.seq;
}

std::vector<RefModel::WriteOpPtr> RefModel::write_begin(const Txn &txn) {
  auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  auto piece_of = burst_pieces(txn.addr, txn.len, txn.size, txn.burst);
  int count = piece_of.back() + 1;
  std::vector<WriteOpPtr> ops;
  std::vector<Rec> recs(count);
  for (int k = 0; k < count; k++) {
    auto op = std::make_shared<WriteOp>();
    op->port = txn.port;
    op->id = txn.id;
    op->seq = ++seq_;
    ops.push_back(op);
    recs[k].op = op;
    recs[k].mask = 0;
  }

  // Later beats of one piece win
  std::vector<uint64_t> lines(count);
  for (int n = 0; n <= txn.len; n++) {
    Rec &rec = recs[piece_of[n]];
    uint64_t base = beats[n].addr & ~uint64_t(kBusBytes - 1);
    lines[piece_of[n]] = line_of(beats[n].addr);
    ops[piece_of[n]]->line = lines[piece_of[n]];
    for (int lane = beats[n].lo; lane <= beats[n].hi; lane++) {
      if (!((txn.wstrb[n] >> lane) & 1)) continue;
      int offset = int((base + lane) % kLineBytes);
      rec.mask |= 1ULL << offset;
      rec.data[offset] = txn.wdata[n][lane];
    }
  }
  for (int k = 0; k < count; k++)
    if (recs[k].mask) line_state(lines[k]).recs.push_back(recs[k]);
  return ops;
}

void RefModel::write_end(const std::vector<WriteOpPtr> &ops, uint64_t now, bool maybe) {
  for (auto &op : ops) {
    op->end = now;
    op->maybe = maybe;
    if (op->start == kNever) op->start = now;
  }
}

void RefModel::write_cancel(const std::vector<WriteOpPtr> &ops) {
  for (auto &op : ops) {
    auto it = lines_.find(op->line);
    if (it == lines_.end()) continue;
    auto &recs = it->second.recs;
    recs.erase(std::remove_if(recs.begin(), recs.end(), [&](const Rec &rec) { return rec.op == op; }), recs.end());
  }
}

bool RefModel::pending_write_value(uint64_t addr, uint8_t value) {
  auto it = lines_.find(line_of(addr));
  if (it == lines_.end()) return false;
  uint64_t bit = 1ULL << (addr % kLineBytes);
  for (auto &rec : it->second.recs)
    if (rec.op->port >= 0 && (rec.mask & bit) && rec.data[addr % kLineBytes] == value) return true;
  return false;
}

void RefModel::add_maybe(uint64_t line, uint64_t mask, const std::array<uint8_t, kLineBytes> &data, uint64_t start,
                         uint64_t end) {
  auto op = std::make_shared<WriteOp>();
  op->start = start;
  op->end = end;
  op->port = -1;
  op->seq = ++seq_;
  op->maybe = true;
  Rec rec{op, mask, data};
  line_state(line).recs.push_back(rec);
}

std::bitset<256> RefModel::legal_set(uint64_t addr, uint64_t read_start, uint64_t read_end, const WriteOp *skip) {
  uint64_t line = line_of(addr);
  int offset = int(addr % kLineBytes);
  uint64_t bit = 1ULL << offset;
  LineState &state = line_state(line);
  std::bitset<256> legal;

  auto overwritten = [&](const WriteOp *earlier) {
    for (auto &other : state.recs) {
      if (!(other.mask & bit) || other.op->maybe || other.op->end == kNever || other.op.get() == skip) continue;
      if (other.op->end >= read_start) continue;
      if (!earlier || before(*earlier, *other.op)) return true;
    }
    return false;
  };

  if (!overwritten(nullptr)) {
    if (state.multi & bit) legal |= multi_[addr];
    else legal.set(state.value[offset]);
  }
  for (auto &rec : state.recs) {
    if (!(rec.mask & bit) || rec.op->start >= read_end || rec.op.get() == skip) continue;
    if (!overwritten(rec.op.get())) legal.set(rec.data[offset]);
  }
  return legal;
}

bool RefModel::piece_atomic(uint64_t line, const std::vector<std::pair<int, uint8_t>> &bytes, uint64_t read_start,
                            uint64_t read_end, std::string *why) {
  LineState &state = line_state(line);
  for (auto &rec : state.recs) {
    const WriteOp &op = *rec.op;
    if (op.maybe || op.start >= read_end) continue;
    int seen_at = -1, missed_at = -1;
    for (auto &[offset, value] : bytes) {
      uint64_t bit = 1ULL << offset;
      if (!(rec.mask & bit)) continue;
      uint64_t addr = line * kLineBytes + uint64_t(offset);
      if (!legal_set(addr, read_start, read_end).test(value)) continue;

      // Seen: only this write explains the value
      if (seen_at < 0 && value == rec.data[offset] && !legal_set(addr, read_start, read_end, &op).test(value))
        seen_at = offset;

      // Missed: the value is older than this write, because no write that
      // may follow it holds the value
      bool after = value == rec.data[offset];
      for (auto &other : state.recs) {
        if (after) break;
        if (&other == &rec || !(other.mask & bit) || other.op->start >= read_end || before(*other.op, op)) continue;
        after = value == other.data[offset];
      }
      if (missed_at < 0 && !after) missed_at = offset;
    }
    if (seen_at >= 0 && missed_at >= 0) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "write p%d id%u seq %llu (%llu..%llu) seen at line byte %d and missed at line byte %d", op.port,
                    op.id, (unsigned long long)op.seq, (unsigned long long)op.start, (unsigned long long)op.end,
                    seen_at, missed_at);
      *why = text;
      return false;
    }
  }
  return true;
}

bool RefModel::read_legal(uint64_t addr, uint8_t value, uint64_t read_start, uint64_t read_end) {
  return legal_set(addr, read_start, read_end).test(value);
}

std::string RefModel::legal_values(uint64_t addr, uint64_t read_start, uint64_t read_end) {
  auto legal = legal_set(addr, read_start, read_end);
  if (Log::verbose) {
    LineState &state = line_state(line_of(addr));
    int offset = int(addr % kLineBytes);
    Log::info("  byte 0x%llx read window %llu..%llu settled %02x%s", (unsigned long long)addr,
              (unsigned long long)read_start, (unsigned long long)read_end, state.value[offset],
              (state.multi >> offset) & 1 ? " (several)" : "");
    for (auto &rec : state.recs)
      if ((rec.mask >> offset) & 1)
        Log::info("  write p%d id%u seq %llu %llu..%llu%s value %02x", rec.op->port, rec.op->id,
                  (unsigned long long)rec.op->seq, (unsigned long long)rec.op->start, (unsigned long long)rec.op->end,
                  rec.op->maybe ? " maybe" : "", rec.data[offset]);
  }
  if (legal.all()) return "any";
  std::string text;
  int shown = 0;
  for (int v = 0; v < 256 && shown < 8; v++) {
    if (!legal.test(v)) continue;
    char item[8];
    std::snprintf(item, sizeof item, "%s%02x", shown ? "," : "", v);
    text += item;
    shown++;
  }
  return text.empty() ? "none" : text;
}

void RefModel::collapse_line(uint64_t line, LineState &state, uint64_t watermark) {
  if (state.recs.empty()) return;

  // Lower the watermark until no remaining write overlaps a collapsed one
  uint64_t limit = watermark;
  bool moved = true;
  while (moved) {
    moved = false;
    for (auto &rec : state.recs) {
      if ((rec.op->end == kNever || rec.op->end >= limit) && rec.op->start < limit) {
        limit = rec.op->start;
        moved = true;
      }
    }
  }

  std::vector<Rec> group, rest;
  for (auto &rec : state.recs) {
    if (rec.op->end != kNever && rec.op->end < limit) group.push_back(rec);
    else rest.push_back(rec);
  }
  if (group.empty()) return;

  for (int b = 0; b < kLineBytes; b++) {
    uint64_t bit = 1ULL << b;
    uint64_t addr = line * kLineBytes + b;
    std::bitset<256> values;
    bool definite = false;
    for (auto &rec : group) {
      if (!(rec.mask & bit)) continue;
      bool covered = false;
      for (auto &other : group) {
        if ((other.mask & bit) && !other.op->maybe && &other != &rec && before(*rec.op, *other.op)) {
          covered = true;
          break;
        }
      }
      if (!covered) values.set(rec.data[b]);
      if (!rec.op->maybe) definite = true;
    }
    if (values.none()) continue;
    if (!definite) {
      if (state.multi & bit) values |= multi_[addr];
      else values.set(state.value[b]);
    }
    if (values.count() == 1) {
      for (int v = 0; v < 256; v++)
        if (values.test(v)) state.value[b] = uint8_t(v);
      if (state.multi & bit) multi_.erase(addr);
      state.multi &= ~bit;
    } else {
      multi_[addr] = values;
      state.multi |= bit;
    }
  }

  for (auto &rec : group) {
    if (rec.op->port < 0 || rec.op->maybe) continue;
    state.history.push_back(rec.op);
    if (state.history.size() > 16) state.history.pop_front();
  }
  state.recs = std::move(rest);
}

void RefModel::collapse(uint64_t watermark) {
  for (auto &[line, state] : lines_) collapse_line(line, state, watermark);
}

bool RefModel::write_between(uint64_t line, uint64_t t_from, uint64_t t_to,
                             const std::vector<WriteOpPtr> &exclude) {
  LineState &state = line_state(line);
  auto hit = [&](const WriteOp &op) {
    if (op.maybe || op.end == kNever || op.port < 0) return false;
    for (auto &own : exclude)
      if (own.get() == &op) return false;
    return op.start > t_from && op.end < t_to;
  };
  for (auto &op : state.history)
    if (hit(*op)) return true;
  for (auto &rec : state.recs)
    if (hit(*rec.op)) return true;
  return false;
}

void RefModel::forget_all_from_image() {
  lines_.clear();
  multi_.clear();
  for (auto &[line, data] : image_.lines()) {
    LineState &state = line_state(line);
    state.value = data;
  }
}

bool RefModel::settled_value(uint64_t addr, uint8_t *value, std::bitset<256> *set) {
  LineState &state = line_state(line_of(addr));
  int offset = int(addr % kLineBytes);
  if (state.multi & (1ULL << offset)) {
    if (set) *set = multi_[addr];
    return false;
  }
  *value = state.value[offset];
  return true;
}

std::vector<uint64_t> RefModel::touched_lines() const {
  std::vector<uint64_t> lines;
  for (auto &[line, state] : lines_) lines.push_back(line);
  std::sort(lines.begin(), lines.end());
  return lines;
}
