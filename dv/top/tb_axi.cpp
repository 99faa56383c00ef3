#include "tb_axi.h"

#include <cstdarg>

uint64_t Log::errors = 0;
uint64_t Log::now = 0;
int Log::verbose = 0;

void Log::error(const char *fmt, ...) {
  static int printed = 0;
  errors++;
  if (++printed > 40) return;
  va_list args;
  va_start(args, fmt);
  std::fprintf(stdout, "ERROR @%llu: ", (unsigned long long)now);
  std::vfprintf(stdout, fmt, args);
  std::fprintf(stdout, "\n");
  va_end(args);
  if (printed == 40) std::fprintf(stdout, "ERROR further errors suppressed\n");
}

void Log::info(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::vfprintf(stdout, fmt, args);
  std::fprintf(stdout, "\n");
  va_end(args);
}

const char *resp_name(int resp) {
  static const char *names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

const char *burst_name(int burst) {
  static const char *names[] = {"FIXED", "INCR", "WRAP", "RSVD"};
  return names[burst & 3];
}

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

std::vector<Beat> burst_beats(uint64_t addr, int len, int size, int burst) {
  std::vector<Beat> beats;
  uint64_t nbytes = 1ULL << size;
  uint64_t aligned = addr & ~(nbytes - 1);
  uint64_t total = nbytes * uint64_t(len + 1);
  uint64_t wrap_lo = (addr / total) * total;
  uint64_t cur = addr;
  for (int n = 0; n <= len; n++) {
    Beat beat;
    beat.addr = cur;
    uint64_t beat_aligned = cur & ~(nbytes - 1);
    beat.lo = int(cur % kBusBytes);
    beat.hi = int(beat_aligned % kBusBytes + nbytes - 1);
    beats.push_back(beat);

    if (burst == kIncr) {
      cur = (n == 0 ? aligned : cur) + nbytes;
    } else if (burst == kWrap) {
      cur += nbytes;
      if (cur >= wrap_lo + total) cur = wrap_lo;
    }
  }
  return beats;
}

bool burst_legal(uint64_t addr, int len, int size, int burst, std::string *why) {
  uint64_t nbytes = 1ULL << size;
  auto fail = [&](const char *text) {
    if (why) *why = text;
    return false;
  };
  if (size > 5) return fail("size wider than the bus");
  if (burst == 3) return fail("reserved burst type");
  if (burst == kFixed && len > 15) return fail("FIXED longer than 16 beats");
  if (burst == kWrap) {
    if (len != 1 && len != 3 && len != 7 && len != 15) return fail("WRAP length not 2, 4, 8 or 16");
    if (addr & (nbytes - 1)) return fail("WRAP address not aligned to size");
  }
  if (burst == kIncr) {
    uint64_t aligned = addr & ~(nbytes - 1);
    uint64_t last = aligned + nbytes * uint64_t(len + 1) - 1;
    if ((addr >> 12) != (last >> 12)) return fail("INCR crosses a 4 KB boundary");
  }
  return true;
}

std::string Txn::str() const {
  char text[200];
  std::snprintf(text, sizeof text, "%s#%llu p%d id%u addr=0x%llx len=%d size=%d %s%s part=%u cache=0x%x",
                write ? "W" : "R", (unsigned long long)seq, port, id, (unsigned long long)addr, len + 1,
                1 << size, burst_name(burst), lock ? " excl" : "", user, cache);
  return text;
}

std::vector<int> burst_pieces(uint64_t addr, int len, int size, int burst) {
  auto beats = burst_beats(addr, len, size, burst);
  std::vector<int> piece(beats.size());
  int current = 0;
  for (size_t n = 1; n < beats.size(); n++) {
    if (burst == kFixed || line_of(beats[n].addr) != line_of(beats[n - 1].addr)) current++;
    piece[n] = current;
  }
  return piece;
}
