#include <array>
#include <bitset>
#include <memory>

#include "Vtb_secded.h"
#include "mxl_secded_columns.h"
#include "tb_util.h"

namespace {

constexpr unsigned kDataWords = kSecdedDataBits / 32;
constexpr unsigned kCodeBits = kSecdedDataBits + kSecdedCheckBits;
constexpr unsigned kSingleWords = 48;
constexpr unsigned kDoubleErrors = 200000;
constexpr unsigned kTripleErrors = 20000;

using Data = std::array<uint32_t, kDataWords>;

struct Codeword {
  Data data;
  unsigned check;
};

struct Decoded {
  Data data;
  unsigned syndrome;
  bool corrected;
  bool uncorrectable;
};

class Reference {
 public:
  Reference() {
    table_.fill(-1);
    for (unsigned i = 0; i < kSecdedDataBits; ++i) table_[kSecdedDataColumn[i]] = static_cast<int>(i);
    for (unsigned j = 0; j < kSecdedCheckBits; ++j) table_[1u << j] = static_cast<int>(kSecdedDataBits + j);
  }

  static unsigned encode(const Data& data) {
    unsigned check = 0;
    for (unsigned i = 0; i < kSecdedDataBits; ++i) {
      if ((data[i / 32] >> (i % 32)) & 1) check ^= kSecdedDataColumn[i];
    }
    return check;
  }

  Decoded decode(const Codeword& word) const {
    Decoded out{word.data, encode(word.data) ^ word.check, false, false};
    if (out.syndrome == 0) return out;
    const int position = table_[out.syndrome];
    if (position < 0) {
      out.uncorrectable = true;
    } else {
      out.corrected = true;
      if (position < static_cast<int>(kSecdedDataBits)) out.data[position / 32] ^= 1u << (position % 32);
    }
    return out;
  }

 private:
  std::array<int, 1u << kSecdedCheckBits> table_;
};

void flip(Codeword& word, unsigned position) {
  if (position < kSecdedDataBits) {
    word.data[position / 32] ^= 1u << (position % 32);
  } else {
    word.check ^= 1u << (position - kSecdedDataBits);
  }
}

}  // namespace

int main(int argc, char** argv) {
  tb::Harness h(argc, argv, "secded", 1000000);
  auto dut = std::make_unique<Vtb_secded>(h.context());
  const Reference reference;

  // COLUMN LIST
  // Distinct odd columns of weight 3 or 5, every weight-3 column used, and
  // every check bit covering the same number of data bits.
  std::bitset<1u << kSecdedCheckBits> seen;
  std::array<unsigned, kSecdedCheckBits> row_weight{};
  unsigned weight3 = 0;
  for (unsigned i = 0; i < kSecdedDataBits; ++i) {
    const unsigned column = kSecdedDataColumn[i];
    const int weight = __builtin_popcount(column);
    h.check(weight == 3 || weight == 5, "column " + std::to_string(i) + " has weight " + std::to_string(weight));
    h.check(!seen[column], "column " + std::to_string(i) + " repeats");
    seen[column] = true;
    weight3 += weight == 3;
    for (unsigned j = 0; j < kSecdedCheckBits; ++j) row_weight[j] += (column >> j) & 1;
  }
  h.check(weight3 == 120, "not every weight-3 column is used");
  for (unsigned j = 0; j < kSecdedCheckBits; ++j) {
    h.check(row_weight[j] == row_weight[0], "check bit " + std::to_string(j) + " is unbalanced");
  }

  auto random_data = [&] {
    Data data;
    for (auto& word : data) word = static_cast<uint32_t>(h.below(1ull << 32));
    return data;
  };

  // Drives both halves of the testbench and compares with the reference.
  uint64_t vectors = 0;
  auto run = [&](const Data& clean, const Codeword& received, const char* kind) {
    ++vectors;
    h.tick();
    for (unsigned k = 0; k < kDataWords; ++k) {
      dut->enc_data_i[k] = clean[k];
      dut->dec_data_i[k] = received.data[k];
    }
    dut->dec_check_i = received.check;
    dut->eval();

    const std::string tag = std::string(kind) + ": ";
    h.check(dut->enc_check_o == Reference::encode(clean), tag + "check bits differ from the reference");
    const Decoded expected = reference.decode(received);
    h.check(dut->syndrome_o == expected.syndrome, tag + "syndrome differs");
    h.check(dut->err_corr_o == expected.corrected, tag + "err_corr_o differs");
    h.check(dut->err_uncorr_o == expected.uncorrectable, tag + "err_uncorr_o differs");
    for (unsigned k = 0; k < kDataWords; ++k) {
      h.check(dut->dec_data_o[k] == expected.data[k], tag + "corrected data differs");
    }
  };

  // Words with no free pattern: random, all zero, all one
  std::vector<Data> words;
  words.push_back(Data{});
  Data ones;
  ones.fill(0xffffffffu);
  words.push_back(ones);
  while (words.size() < kSingleWords) words.push_back(random_data());

  // NO ERROR
  for (const Data& data : words) {
    const Codeword word{data, Reference::encode(data)};
    run(data, word, "clean");
    h.check(!dut->err_corr_o && !dut->err_uncorr_o, "clean word flagged");
  }

  // EVERY SINGLE ERROR
  for (const Data& data : words) {
    for (unsigned position = 0; position < kCodeBits; ++position) {
      Codeword word{data, Reference::encode(data)};
      flip(word, position);
      run(data, word, "single");
      h.check(dut->err_corr_o && !dut->err_uncorr_o, "single error at " + std::to_string(position) + " not corrected");
      for (unsigned k = 0; k < kDataWords; ++k) {
        h.check(dut->dec_data_o[k] == data[k], "single error at " + std::to_string(position) + " left in the data");
      }
    }
  }

  // RANDOM DOUBLE ERRORS
  for (unsigned n = 0; n < kDoubleErrors; ++n) {
    const Data data = n < 2 ? words[n] : (n % 16 == 0 ? random_data() : words[n % words.size()]);
    const unsigned first = static_cast<unsigned>(h.below(kCodeBits));
    unsigned second = static_cast<unsigned>(h.below(kCodeBits - 1));
    if (second >= first) ++second;
    Codeword word{data, Reference::encode(data)};
    flip(word, first);
    flip(word, second);
    run(data, word, "double");
    h.check(dut->err_uncorr_o && !dut->err_corr_o,
            "double error at " + std::to_string(first) + "," + std::to_string(second) + " not detected");
  }

  // RANDOM TRIPLE ERRORS, compared with the reference only
  for (unsigned n = 0; n < kTripleErrors; ++n) {
    const Data data = random_data();
    Codeword word{data, Reference::encode(data)};
    std::array<unsigned, 3> positions{};
    for (unsigned k = 0; k < 3; ++k) {
      bool repeat = true;
      while (repeat) {
        positions[k] = static_cast<unsigned>(h.below(kCodeBits));
        repeat = false;
        for (unsigned m = 0; m < k; ++m) repeat |= positions[m] == positions[k];
      }
      flip(word, positions[k]);
    }
    run(data, word, "triple");
  }

  std::printf("secded: %llu vectors\n", static_cast<unsigned long long>(vectors));
  dut->final();
  return h.finish();
}
