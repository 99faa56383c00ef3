#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "svdpi.h"

namespace mxl {

struct RamInstance {
  std::string name;  // hierarchical name of the array, as %m gives it
  unsigned depth;
  unsigned width;
  svScope scope;
};

// Every array model that has registered itself, in registration order. The
// list fills during the first eval() of the model.
const std::vector<RamInstance>& ram_list();

// Looks up an array by its full name or by a suffix that matches exactly one
// array at a hierarchy boundary. Throws std::runtime_error otherwise.
const RamInstance& ram_find(const std::string& name);

// Word access as 32-bit chunks, least significant first. Bits above the width
// read as zero and are ignored on a write.
std::vector<uint32_t> ram_read(const RamInstance& ram, unsigned addr);
void ram_write(const RamInstance& ram, unsigned addr, const std::vector<uint32_t>& word);
void ram_flip(const RamInstance& ram, unsigned addr, unsigned bit);

}  // namespace mxl
