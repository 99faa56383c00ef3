// Exclusive monitor against the reference model: directed cases, then random taps on every slice.
#include <array>
#include <deque>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_excl.h"
#include "excl_model.h"
#include "tb_util.h"

namespace {

constexpr uint64_t kLatency = 3;  // tap to verdict, in cycles
constexpr int kLinesPerSlice = 8;

using Taps = std::vector<std::optional<excl::Tap>>;  // one entry per slice

excl::Tap excl_read(uint32_t port, uint32_t id, uint64_t line) { return {false, true, port, id, line}; }
excl::Tap excl_write(uint32_t port, uint32_t id, uint64_t line) { return {true, true, port, id, line}; }
excl::Tap plain_write(uint32_t port, uint32_t id, uint64_t line) { return {true, false, port, id, line}; }

int width_of(uint32_t count) {
  int width = 0;
  while ((1u << width) < count) ++width;
  return width;
}

struct Mix {
  double tap;         // chance that a slice taps in a cycle
  double read;        // exclusive reads among taps
  double write;       // exclusive writes among taps, the rest are plain writes
  double follow;      // chance that an exclusive write reuses the slice's last exclusive read
  uint32_t ids;       // AXI IDs in use
  uint32_t lines;     // lines in use per slice
};

struct Counts {
  uint64_t taps = 0;
  uint64_t passes = 0;
  uint64_t fails = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : h_(argc, argv, "excl", 2000000), dut_(new Vtb_excl(h_.context())), model_(0) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
    slices_ = dut_->num_slices_o;
    num_excl_ = dut_->num_excl_o;
    ports_ = dut_->num_ports_o;
    ids_ = dut_->num_ids_o;
    port_w_ = std::max(1, width_of(ports_));
    id_w_ = width_of(ids_);
    model_ = excl::Model(num_excl_);
    pending_.resize(slices_);
    log_.resize(slices_);

    // Distinct lines, each owned by one slice, spread over the full width
    const uint64_t line_mask = (uint64_t{1} << dut_->line_width_o) - 1;
    std::set<uint64_t> used;
    lines_.assign(slices_, std::vector<uint64_t>(kLinesPerSlice));
    last_read_.resize(slices_);
    for (auto& slice_lines : lines_) {
      for (auto& line : slice_lines) {
        do {
          line = h_.rng()() & line_mask;
        } while (!used.insert(line).second);
      }
    }
  }

  tb::Harness& harness() { return h_; }
  int slices() const { return slices_; }
  int num_excl() const { return num_excl_; }
  uint32_t ports() const { return ports_; }
  uint32_t ids() const { return ids_; }
  uint64_t line(int slice, int index) const { return lines_[slice][index]; }
  const excl::Model& model() const { return model_; }

  // Verdicts in flight are dropped, as the slices are reset too.
  void reset() {
    dut_->rst_ni = 0;
    drive(Taps(slices_));
    for (int i = 0; i < 2; ++i) {
      clock();
      h_.check(dut_->verdict_valid_o == 0, "verdict during reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    for (auto& queue : pending_) queue.clear();
    for (auto& read : last_read_) read.reset();
  }

  // One cycle of taps, checked against the model as the verdicts come out
  void step(const Taps& taps, Counts* counts = nullptr) {
    drive(taps);
    for (int s = 0; s < slices_; ++s) {
      if (!taps[s]) continue;
      const bool pass = model_.apply(*taps[s]);
      if (taps[s]->excl && taps[s]->write) pending_[s].push_back({pass, h_.cycle()});
      if (counts != nullptr) {
        ++counts->taps;
        if (taps[s]->excl && taps[s]->write) ++(pass ? counts->passes : counts->fails);
      }
    }
    model_.end_cycle();
    clock();
    check_verdicts();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(Taps(slices_));
  }

  void drain() {
    idle(static_cast<int>(kLatency) + 1);
    for (int s = 0; s < slices_; ++s) {
      h_.check(pending_[s].empty(), "slice " + std::to_string(s) + " is still owed verdicts");
    }
  }

  // Verdicts seen on a slice since the last call
  std::vector<bool> take_log(int slice) { return std::exchange(log_[slice], {}); }

  Taps random_taps(const Mix& mix, bool every_slice) {
    Taps taps(slices_);
    for (int s = 0; s < slices_; ++s) {
      if (!every_slice && !h_.chance(mix.tap)) continue;
      const double kind = std::uniform_real_distribution<double>(0.0, 1.0)(h_.rng());
      const uint32_t port = static_cast<uint32_t>(h_.below(ports_));
      const uint32_t id = static_cast<uint32_t>(h_.below(mix.ids));
      const uint64_t line = lines_[s][h_.below(mix.lines)];
      if (kind < mix.read) {
        taps[s] = excl_read(port, id, line);
        last_read_[s] = taps[s];
      } else if (kind < mix.read + mix.write) {
        if (last_read_[s] && h_.chance(mix.follow)) {
          taps[s] = excl_write(last_read_[s]->port, last_read_[s]->id, last_read_[s]->line);
        } else {
          taps[s] = excl_write(port, id, line);
        }
      } else {
        taps[s] = plain_write(port, id, line);
      }
    }
    return taps;
  }

 private:
  struct Expected {
    bool pass;
    uint64_t cycle;
  };

  // Slices without a tap carry random fields, which the monitor must ignore.
  void drive(const Taps& taps) {
    uint64_t valid = 0;
    uint64_t write = 0;
    uint64_t excl = 0;
    uint64_t port = 0;
    uint64_t id = 0;
    for (int s = 0; s < slices_; ++s) {
      excl::Tap tap;
      if (taps[s]) {
        tap = *taps[s];
        valid |= uint64_t{1} << s;
      } else {
        tap = {h_.chance(0.5), h_.chance(0.5), static_cast<uint32_t>(h_.below(ports_)),
               static_cast<uint32_t>(h_.below(ids_)), lines_[s][h_.below(kLinesPerSlice)]};
      }
      write |= uint64_t{tap.write} << s;
      excl |= uint64_t{tap.excl} << s;
      port |= uint64_t{tap.port} << (s * port_w_);
      id |= uint64_t{tap.id} << (s * id_w_);
      dut_->tap_line_i[s] = tap.line;
    }
    dut_->tap_valid_i = valid;
    dut_->tap_write_i = write;
    dut_->tap_excl_i = excl;
    dut_->tap_port_i = port;
    dut_->tap_id_i = id;
  }

  // Inputs settle before the rising edge, so that the assertions sample them.
  void clock() {
    dut_->eval();
    h_.context()->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    h_.context()->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
    h_.tick();
  }

  void check_verdicts() {
    for (int s = 0; s < slices_; ++s) {
      const std::string where = "slice " + std::to_string(s);
      if ((dut_->verdict_valid_o >> s) & 1) {
        if (pending_[s].empty()) {
          h_.error(where + " got a verdict it did not ask for");
          continue;
        }
        const Expected expected = pending_[s].front();
        pending_[s].pop_front();
        const bool pass = (dut_->verdict_pass_o >> s) & 1;
        log_[s].push_back(pass);
        h_.check(h_.cycle() == expected.cycle + kLatency,
                 where + " verdict of the tap in cycle " + std::to_string(expected.cycle) + " came late or early");
        h_.check(pass == expected.pass, where + " verdict of the tap in cycle " + std::to_string(expected.cycle) +
                                            (expected.pass ? " should pass" : " should fail"));
      }
      while (!pending_[s].empty() && h_.cycle() > pending_[s].front().cycle + kLatency) {
        h_.error(where + " missed the verdict of the tap in cycle " + std::to_string(pending_[s].front().cycle));
        pending_[s].pop_front();
      }
    }
  }

  tb::Harness h_;
  std::unique_ptr<Vtb_excl> dut_;
  excl::Model model_;
  int slices_ = 0;
  int num_excl_ = 0;
  uint32_t ports_ = 0;
  uint32_t ids_ = 0;
  int port_w_ = 1;
  int id_w_ = 0;
  std::vector<std::vector<uint64_t>> lines_;
  std::vector<std::optional<excl::Tap>> last_read_;
  std::vector<std::deque<Expected>> pending_;
  std::vector<std::vector<bool>> log_;
};

// Each directed case starts from an empty table and ends drained, and its
// verdicts are compared with the ones written here as well as with the model.
class Directed {
 public:
  explicit Directed(Bench& bench) : b_(bench), h_(bench.harness()) {}

  void run() {
    read_then_write();
    write_between();
    replace_oldest();
    refresh_age();
    if (b_.slices() >= 2) {
      same_cycle_read_first();
      same_cycle_write_first();
      same_cycle_two_writes();
      replace_after_cycle();
      clear_before_replace();
    }
  }

 private:
  void expect(const char* name, int slice, const std::vector<bool>& verdicts) {
    const std::vector<bool> seen = b_.take_log(slice);
    std::string text;
    for (bool pass : seen) text += pass ? 'P' : 'F';
    h_.check(seen == verdicts, std::string(name) + ": slice " + std::to_string(slice) + " saw verdicts '" + text + "'");
  }

  void one(int slice, const excl::Tap& tap) {
    Taps taps(b_.slices());
    taps[slice] = tap;
    b_.step(taps);
  }

  // Pair k takes a line on slice (k + 1) mod slices, so pair 0 sits on slice 1.
  int fill_slice(int k) const { return (k + 1) % b_.slices(); }
  uint64_t fill_line(int k) const { return b_.line(fill_slice(k), k / b_.slices() + 1); }
  uint32_t fill_port(int k) const { return static_cast<uint32_t>(k) % b_.ports(); }
  uint32_t fill_id(int k) const { return static_cast<uint32_t>(k) / b_.ports(); }

  void fill_read(int k) { one(fill_slice(k), excl_read(fill_port(k), fill_id(k), fill_line(k))); }

  void fill(int pairs) {
    for (int k = 0; k < pairs; ++k) fill_read(k);
  }

  void fill_write(int k) { one(fill_slice(k), excl_write(fill_port(k), fill_id(k), fill_line(k))); }

  void read_then_write() {
    b_.reset();
    const uint64_t line = b_.line(0, 0);
    one(0, excl_read(0, 1, line));
    b_.idle(2);
    one(0, excl_write(0, 1, line));
    one(0, excl_write(0, 1, line));
    b_.drain();
    expect("read then write", 0, {true, false});
  }

  void write_between() {
    b_.reset();
    const int s = b_.slices() - 1;
    const uint32_t other = 1 % b_.ports();
    const uint64_t line = b_.line(s, 0);
    one(s, excl_read(0, 2, line));
    one(s, plain_write(other, 2, line));
    one(s, excl_write(0, 2, line));
    one(s, excl_read(0, 2, line));
    one(s, plain_write(other, 2, b_.line(s, 1)));
    one(s, excl_write(0, 2, line));
    b_.drain();
    expect("plain write between", s, {false, true});
  }

  void replace_oldest() {
    b_.reset();
    const int pairs = b_.num_excl() + 1;
    fill(pairs);
    fill_write(0);
    fill_write(1);
    b_.drain();
    if (fill_slice(0) == fill_slice(1)) {
      expect("replace oldest", fill_slice(0), {false, true});
    } else {
      expect("replace oldest", fill_slice(0), {false});
      expect("replace oldest", fill_slice(1), {true});
    }
  }

  // Setting pair 0 again makes it the youngest, so the next new pair
  // replaces pair 1.
  void refresh_age() {
    b_.reset();
    const int pairs = b_.num_excl();
    fill(pairs);
    fill_read(0);
    fill_read(pairs);
    fill_write(0);
    fill_write(1);
    b_.drain();
    if (fill_slice(0) == fill_slice(1)) {
      expect("refresh age", fill_slice(0), {true, false});
    } else {
      expect("refresh age", fill_slice(0), {true});
      expect("refresh age", fill_slice(1), {false});
    }
  }

  void same_cycle_read_first() {
    b_.reset();
    const uint32_t port = 1 % b_.ports();
    const uint32_t id = 3 % b_.ids();
    one(1, excl_read(port, id, b_.line(1, 0)));
    Taps taps(b_.slices());
    taps[0] = excl_read(port, id, b_.line(0, 0));
    taps[1] = excl_write(port, id, b_.line(1, 0));
    b_.step(taps);
    one(0, excl_write(port, id, b_.line(0, 0)));
    b_.drain();
    expect("same cycle, read first", 1, {false});
    expect("same cycle, read first", 0, {false});
  }

  void same_cycle_write_first() {
    b_.reset();
    const uint32_t port = 1 % b_.ports();
    const uint32_t id = 3 % b_.ids();
    one(0, excl_read(port, id, b_.line(0, 0)));
    Taps taps(b_.slices());
    taps[0] = excl_write(port, id, b_.line(0, 0));
    taps[1] = excl_read(port, id, b_.line(1, 0));
    b_.step(taps);
    one(1, excl_write(port, id, b_.line(1, 0)));
    b_.drain();
    expect("same cycle, write first", 0, {true});
    expect("same cycle, write first", 1, {true});
  }

  void same_cycle_two_writes() {
    b_.reset();
    const uint32_t port = 0;
    const uint32_t id = 5 % b_.ids();
    one(1, excl_read(port, id, b_.line(1, 0)));
    Taps taps(b_.slices());
    taps[0] = excl_write(port, id, b_.line(0, 0));
    taps[1] = excl_write(port, id, b_.line(1, 0));
    b_.step(taps);
    b_.drain();
    expect("same cycle, two writes", 0, {false});
    expect("same cycle, two writes", 1, {false});
  }

  // A full table takes a new reservation and, in the same cycle, an exclusive
  // write of its oldest pair. Replacement comes after the cycle's taps.
  void replace_after_cycle() {
    b_.reset();
    const int pairs = b_.num_excl();
    fill(pairs);
    Taps taps(b_.slices());
    taps[0] = excl_read(fill_port(pairs), fill_id(pairs), b_.line(0, 0));
    taps[1] = excl_write(fill_port(0), fill_id(0), fill_line(0));
    b_.step(taps);
    fill_write(1);
    b_.drain();
    expect("replace after cycle", 1, {true});
    expect("replace after cycle", fill_slice(1), {true});
  }

  // A new reservation and a plain write that clears another pair in the same
  // cycle leave the table full, so the oldest stays.
  void clear_before_replace() {
    b_.reset();
    const int pairs = b_.num_excl();
    const int cleared = b_.slices();  // the second pair on slice 1
    fill(pairs);
    Taps taps(b_.slices());
    taps[0] = excl_read(fill_port(pairs), fill_id(pairs), b_.line(0, 0));
    taps[1] = plain_write(0, 0, fill_line(cleared));
    b_.step(taps);
    fill_write(0);
    fill_write(cleared);
    b_.drain();
    expect("clear before replace", 1, {true, false});
  }

  Bench& b_;
  tb::Harness& h_;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  tb::Harness& h = bench.harness();
  std::printf("excl: %d slices, %d reservations, %u ports, %u IDs\n", bench.slices(), bench.num_excl(),
              bench.ports(), bench.ids());

  // DIRECTED CASES
  Directed(bench).run();

  // RANDOM TAPS
  // Few lines, ports and IDs, so that reservations collide. A reset lands in
  // the middle of the second phase, and every slice taps in the first cycle
  // after it.
  const uint32_t ids = bench.ids();
  const std::array<Mix, 4> phases = {{
      {0.9, 0.40, 0.35, 0.5, std::min(2u, ids), 3},
      {0.9, 0.50, 0.30, 0.3, ids, 4},
      {1.0, 0.45, 0.35, 0.6, std::min(8u, ids), 2},
      {0.3, 0.40, 0.40, 0.7, std::min(3u, ids), 3},
  }};
  constexpr uint64_t kPhaseCycles = 20000;
  bench.reset();
  for (size_t i = 0; i < phases.size(); ++i) {
    Counts counts;
    const uint64_t replaced = bench.model().replaced();
    for (uint64_t cycle = 0; cycle < kPhaseCycles; ++cycle) {
      const bool after_reset = (i == 1 && cycle == kPhaseCycles / 2 + 1);
      if (i == 1 && cycle == kPhaseCycles / 2) bench.reset();
      bench.step(bench.random_taps(phases[i], after_reset), &counts);
    }
    std::printf("excl: phase %zu, %llu taps, %llu passes, %llu fails, %llu replaced\n", i,
                static_cast<unsigned long long>(counts.taps), static_cast<unsigned long long>(counts.passes),
                static_cast<unsigned long long>(counts.fails),
                static_cast<unsigned long long>(bench.model().replaced() - replaced));
    h.check(counts.passes > 0 && counts.fails > 0, "a random phase lacks passing or failing writes");
    if (i == 1) h.check(bench.model().replaced() > replaced, "the wide phase never replaced a reservation");
  }
  bench.drain();

  return h.finish();
}
