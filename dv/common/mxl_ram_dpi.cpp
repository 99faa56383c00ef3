#include "mxl_ram_dpi.h"

#include <stdexcept>

// Exported by every mxl_ram_array instance
extern "C" unsigned int mxl_ram_peek(unsigned int addr, unsigned int chunk);
extern "C" void mxl_ram_poke(unsigned int addr, unsigned int chunk, unsigned int value);

namespace mxl {
namespace {

constexpr unsigned kChunkBits = 32;

std::vector<RamInstance>& registry() {
  static std::vector<RamInstance> rams;
  return rams;
}

unsigned num_chunks(const RamInstance& ram) { return (ram.width + kChunkBits - 1) / kChunkBits; }

void check_addr(const RamInstance& ram, unsigned addr) {
  if (addr >= ram.depth) {
    throw std::runtime_error("address " + std::to_string(addr) + " beyond the depth of " +
                             ram.name);
  }
}

// Restores the caller's scope on the way out
class ScopeGuard {
 public:
  explicit ScopeGuard(svScope scope) : saved_(svSetScope(scope)) {}
  ~ScopeGuard() { svSetScope(saved_); }
  ScopeGuard(const ScopeGuard&) = delete;
  ScopeGuard& operator=(const ScopeGuard&) = delete;

 private:
  svScope saved_;
};

}  // namespace

const std::vector<RamInstance>& ram_list() { return registry(); }

const RamInstance& ram_find(const std::string& name) {
  const RamInstance* found = nullptr;
  for (const RamInstance& ram : registry()) {
    bool match = ram.name == name;
    if (!match && ram.name.size() > name.size()) {
      size_t start = ram.name.size() - name.size();
      match = ram.name.compare(start, name.size(), name) == 0 && ram.name[start - 1] == '.';
    }
    if (match) {
      if (found != nullptr) {
        throw std::runtime_error("RAM name " + name + " is ambiguous");
      }
      found = &ram;
    }
  }
  if (found == nullptr) {
    throw std::runtime_error("no RAM named " + name);
  }
  return *found;
}

std::vector<uint32_t> ram_read(const RamInstance& ram, unsigned addr) {
  check_addr(ram, addr);
  ScopeGuard guard(ram.scope);
  std::vector<uint32_t> word(num_chunks(ram));
  for (unsigned chunk = 0; chunk < word.size(); ++chunk) {
    word[chunk] = mxl_ram_peek(addr, chunk);
  }
  return word;
}

void ram_write(const RamInstance& ram, unsigned addr, const std::vector<uint32_t>& word) {
  check_addr(ram, addr);
  if (word.size() != num_chunks(ram)) {
    throw std::runtime_error("word of " + std::to_string(word.size()) + " chunks written to " +
                             ram.name);
  }
  ScopeGuard guard(ram.scope);
  for (unsigned chunk = 0; chunk < word.size(); ++chunk) {
    mxl_ram_poke(addr, chunk, word[chunk]);
  }
}

void ram_flip(const RamInstance& ram, unsigned addr, unsigned bit) {
  check_addr(ram, addr);
  if (bit >= ram.width) {
    throw std::runtime_error("bit " + std::to_string(bit) + " beyond the width of " + ram.name);
  }
  ScopeGuard guard(ram.scope);
  unsigned chunk = bit / kChunkBits;
  uint32_t value = mxl_ram_peek(addr, chunk);
  mxl_ram_poke(addr, chunk, value ^ (uint32_t{1} << (bit % kChunkBits)));
}

}  // namespace mxl

// Called once by every array model at start-up
extern "C" void mxl_ram_register(const char* name, unsigned int depth, unsigned int width) {
  mxl::registry().push_back({name, depth, width, svGetScope()});
}
