// Reference model of the exclusive monitor, one tap at a time.
#pragma once

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace excl {

struct Tap {
  bool write = false;
  bool excl = false;
  uint32_t port = 0;
  uint32_t id = 0;
  uint64_t line = 0;
};

class Model {
 public:
  explicit Model(size_t capacity) : capacity_(capacity) {}

  void reset() { held_.clear(); }

  // Returns the verdict of an exclusive write, and false for any other tap.
  bool apply(const Tap& tap) {
    if (tap.excl && !tap.write) {
      drop_pair(tap.port, tap.id);
      held_.push_back({tap.port, tap.id, tap.line});
      return false;
    }
    if (tap.excl) {
      const auto own = find_pair(tap.port, tap.id);
      const bool pass = own != held_.end() && own->line == tap.line;
      if (pass) {
        drop_line(tap.line);
      } else {
        drop_pair(tap.port, tap.id);
      }
      return pass;
    }
    drop_line(tap.line);
    return false;
  }

  // Replacement is settled once per cycle, after every tap of that cycle.
  void end_cycle() {
    while (held_.size() > capacity_) {
      held_.erase(held_.begin());
      ++replaced_;
    }
  }

  size_t size() const { return held_.size(); }
  uint64_t replaced() const { return replaced_; }

 private:
  struct Reservation {
    uint32_t port;
    uint32_t id;
    uint64_t line;
  };

  std::vector<Reservation>::iterator find_pair(uint32_t port, uint32_t id) {
    return std::find_if(held_.begin(), held_.end(),
                        [&](const Reservation& r) { return r.port == port && r.id == id; });
  }

  void drop_pair(uint32_t port, uint32_t id) {
    const auto own = find_pair(port, id);
    if (own != held_.end()) held_.erase(own);
  }

  void drop_line(uint64_t line) {
    held_.erase(std::remove_if(held_.begin(), held_.end(), [&](const Reservation& r) { return r.line == line; }),
                held_.end());
  }

  size_t capacity_;
  std::vector<Reservation> held_;  // oldest first
  uint64_t replaced_ = 0;
};

}  // namespace excl
