#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

namespace pf {

// Stream table of one ingress port as the specification states it. The
// hardware applies training a few cycles late, so the model keeps lines that
// demand overtook and streams it replaced for a short window, and accepts a
// prefetch of either while the window lasts.
class Model {
 public:
  struct Stream {
    bool valid = false;
    bool confirmed = false;
    bool down = false;
    uint64_t last = 0;
    uint64_t next = 0;  // next line to prefetch
    bool past_end = false;  // next lies outside the address space
    uint32_t part = 0;
  };

  Model(int streams, int line_bits) : table_(streams), line_max_((uint64_t{1} << line_bits) - 1) {
    for (int e = 0; e < streams; ++e) recency_.push_back(e);
  }

  void reset() {
    for (auto& stream : table_) stream = Stream();
    recency_.clear();
    for (int e = 0; e < static_cast<int>(table_.size()); ++e) recency_.push_back(e);
    overtaken_.clear();
    replaced_.clear();
  }

  // Disable drops every stream but keeps the recency order.
  void disable() {
    for (auto& stream : table_) stream = Stream();
    overtaken_.clear();
    replaced_.clear();
  }

  void train(uint64_t line, uint32_t part, uint64_t now) {
    int entry = -1;
    bool up = false;
    bool down = false;
    for (int e = 0; e < static_cast<int>(table_.size()) && entry < 0; ++e) {
      const Stream& s = table_[e];
      if (!s.valid) continue;
      const bool is_up = line > 0 && s.last == line - 1;
      const bool is_down = line < line_max_ && s.last == line + 1;
      if (s.last == line || is_up || is_down) {
        entry = e;
        up = is_up;
        down = is_down;
      }
    }
    if (entry < 0) {
      entry = victim();
      if (table_[entry].valid && table_[entry].confirmed) replaced_.push_back({table_[entry], now});
      table_[entry] = Stream();
      table_[entry].valid = true;
      table_[entry].last = line;
      table_[entry].part = part;
      ++allocated_;
    } else {
      Stream& s = table_[entry];
      s.part = part;
      if (!s.confirmed && (up || down)) {
        s.confirmed = true;
        s.down = down;
        s.last = line;
        set_next(s, line);
        ++confirmed_;
      } else if (s.confirmed && (s.down ? down : up)) {
        s.last = line;
        if (!s.past_end && s.next == line) {
          overtaken_.push_back({line, now});
          set_next(s, line);
        }
      }
    }
    touch(entry);
  }

  // Checks one prefetch against the streams; returns an empty string or the fault.
  std::string issue(uint64_t line, uint32_t part, uint64_t now, uint32_t distance, uint64_t window) {
    expire(now, window);
    // Streams can overlap, so any stream that the prefetch fits will do.
    std::string fault;
    for (auto& s : table_) {
      if (!s.valid || !s.confirmed || s.past_end || s.next != line) continue;
      const uint64_t gap = s.down ? s.last - line : line - s.last;
      if (gap == 0 || gap > distance) {
        fault = "prefetch " + hex(line) + " is " + std::to_string(gap) + " lines from demand line " + hex(s.last);
      } else if (s.part != part) {
        fault = "prefetch " + hex(line) + " carries partition " + std::to_string(part) + " instead of " +
                std::to_string(s.part);
      } else {
        advance(s);
        ++issued_;
        return "";
      }
    }
    for (auto it = overtaken_.begin(); it != overtaken_.end(); ++it) {
      if (it->line == line) {
        overtaken_.erase(it);
        ++late_;
        return "";
      }
    }
    // A stream that was just replaced may still send lines within its
    // distance, and the new stream that follows the same demand may send
    // them again.
    for (const auto& old : replaced_) {
      const Stream& s = old.stream;
      const bool ahead = s.down ? (s.last > line && s.last - line <= distance)
                                : (line > s.last && line - s.last <= distance);
      if (ahead) {
        ++late_;
        return "";
      }
    }
    if (!fault.empty()) return fault;
    std::string text = "prefetch " + hex(line) + " belongs to no stream (streams";
    for (const auto& s : table_) {
      if (s.valid) text += " " + hex(s.last) + (s.confirmed ? (s.down ? "-" : "+") : "") + ">" + hex(s.next);
    }
    return text + ")";
  }

  // After a quiet period every confirmed stream has reached its distance.
  std::string settled(uint32_t distance) const {
    for (size_t e = 0; e < table_.size(); ++e) {
      const Stream& s = table_[e];
      if (!s.valid || !s.confirmed) continue;
      const uint64_t wanted = s.down ? (s.last >= distance + 1 ? s.last - distance - 1 : 0)
                                     : (line_max_ - s.last >= distance + 1 ? s.last + distance + 1 : line_max_);
      const bool at_end = s.down ? (s.last < distance + 1) : (line_max_ - s.last < distance + 1);
      if (at_end ? !s.past_end : (s.past_end || s.next != wanted))
        return "stream at " + hex(s.last) + " stopped at " + hex(s.next) + ", wanted " +
               (at_end ? std::string("the end of the address space") : hex(wanted));
    }
    return "";
  }

  const Stream& stream(int e) const { return table_[e]; }
  int streams() const { return static_cast<int>(table_.size()); }
  uint64_t issued() const { return issued_; }
  uint64_t late() const { return late_; }
  uint64_t allocated() const { return allocated_; }
  uint64_t confirmed() const { return confirmed_; }
  uint64_t line_max() const { return line_max_; }

 private:
  struct Overtaken {
    uint64_t line;
    uint64_t at;
  };
  struct Replaced {
    Stream stream;
    uint64_t at;
  };

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

  // The first empty entry, or else the least recently used
  int victim() const {
    for (int e = 0; e < static_cast<int>(table_.size()); ++e) {
      if (!table_[e].valid) return e;
    }
    return recency_.back();
  }

  void touch(int entry) {
    for (auto it = recency_.begin(); it != recency_.end(); ++it) {
      if (*it == entry) {
        recency_.erase(it);
        break;
      }
    }
    recency_.push_front(entry);
  }

  void set_next(Stream& s, uint64_t from) {
    s.past_end = s.down ? from == 0 : from == line_max_;
    s.next = s.past_end ? 0 : (s.down ? from - 1 : from + 1);
  }

  void advance(Stream& s) { set_next(s, s.next); }

  void expire(uint64_t now, uint64_t window) {
    while (!overtaken_.empty() && overtaken_.front().at + window < now) overtaken_.pop_front();
    while (!replaced_.empty() && replaced_.front().at + window < now) replaced_.pop_front();
  }

  std::vector<Stream> table_;
  std::deque<int> recency_;  // most recent first
  std::deque<Overtaken> overtaken_;
  std::deque<Replaced> replaced_;
  uint64_t line_max_;
  uint64_t issued_ = 0;
  uint64_t late_ = 0;
  uint64_t allocated_ = 0;
  uint64_t confirmed_ = 0;
};

}  // namespace pf
