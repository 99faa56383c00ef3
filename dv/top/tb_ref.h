#pragma once

#include <bitset>
#include <deque>
#include <map>
#include <unordered_map>

#include "tb_axi.h"

// SHARED MEMORY IMAGE
class MemImage {
 public:
  explicit MemImage(uint64_t seed) : seed_(seed) {}
  uint8_t initial(uint64_t addr) const { return uint8_t(mix64(seed_ ^ (addr >> 3)) >> ((addr & 7) * 8)); }
  uint8_t read(uint64_t addr) const;
  void write(uint64_t addr, uint8_t value);
  const std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> &lines() const { return lines_; }

 private:
  uint64_t seed_;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> lines_;
};

// REFERENCE MODEL
// The cache is transparent memory. Every byte keeps the set of values a read
// may still return: a settled set from writes that no outstanding access can
// reorder against, and the recent writes with their time windows.
class RefModel {
 public:
  explicit RefModel(const MemImage &image) : image_(image) {}

  struct WriteOp {
    uint64_t start = kNever;
    uint64_t end = kNever;
    int port = 0;
    uint32_t id = 0;
    uint64_t seq = 0;
    uint64_t line = 0;
    bool maybe = false;  // may or may not have taken effect
  };
  using WriteOpPtr = std::shared_ptr<WriteOp>;

  bool same_id_order = true;

  // One op per line piece, in piece order; a piece becomes visible when its
  // last W beat is accepted
  std::vector<WriteOpPtr> write_begin(const Txn &txn);
  void piece_written(const WriteOpPtr &op, uint64_t now) { op->start = now; }
  void write_end(const std::vector<WriteOpPtr> &ops, uint64_t now, bool maybe);

  // A failed exclusive write changes nothing, so its pieces are withdrawn
  void write_cancel(const std::vector<WriteOpPtr> &ops);

  // Values a read byte may legally hold; empty when every value is legal
  bool read_legal(uint64_t addr, uint8_t value, uint64_t read_start, uint64_t read_end);

  // A read piece reads every byte at one instant, so no write piece may be
  // seen on one of its bytes and missed on another that it covers. Bytes are
  // given as line offset and value; false with a reason when torn.
  bool piece_atomic(uint64_t line, const std::vector<std::pair<int, uint8_t>> &bytes, uint64_t read_start,
                    uint64_t read_end, std::string *why);
  std::string legal_values(uint64_t addr, uint64_t read_start, uint64_t read_end);

  // True when a write piece not yet settled wrote value to addr, which is
  // what every strobed byte of a write-through must carry
  bool pending_write_value(uint64_t addr, uint8_t value);

  // Memory lost or restored behind the cache: the value is added as a possibility
  void add_maybe(uint64_t line, uint64_t mask, const std::array<uint8_t, kLineBytes> &data, uint64_t start,
                 uint64_t end);
  void forget_all_from_image();

  // Exclusive monitor check: any definite write from another agent to line
  // that started after t_from and ended before t_to
  bool write_between(uint64_t line, uint64_t t_from, uint64_t t_to, const std::vector<WriteOpPtr> &exclude);

  // Collapse every write that no access in flight can reorder against
  void collapse(uint64_t watermark);

  // Final value of a byte when nothing is in flight; false when ambiguous
  bool settled_value(uint64_t addr, uint8_t *value, std::bitset<256> *set);
  std::vector<uint64_t> touched_lines() const;

  uint64_t ambiguous_bytes() const { return multi_.size(); }

 private:
  struct Rec {
    WriteOpPtr op;
    uint64_t mask;
    std::array<uint8_t, kLineBytes> data;
  };
  struct LineState {
    std::array<uint8_t, kLineBytes> value;
    uint64_t multi = 0;
    std::vector<Rec> recs;
    std::deque<WriteOpPtr> history;
  };

  bool before(const WriteOp &a, const WriteOp &b) const;
  LineState &line_state(uint64_t line);
  void collapse_line(uint64_t line, LineState &state, uint64_t watermark);
  std::bitset<256> legal_set(uint64_t addr, uint64_t read_start, uint64_t read_end, const WriteOp *skip = nullptr);

  const MemImage &image_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::unordered_map<uint64_t, std::bitset<256>> multi_;
  std::vector<uint64_t> dirty_lines_;
  uint64_t seq_ = 0;
};
