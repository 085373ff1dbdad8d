#pragma once

#include <cstddef>
#include <cstdint>

#include "verilated.h"

namespace rb {

// Packed vector of up to 2048 bits, bit 0 in the low bit of word 0 (the simulator's port order)
struct Bits {
  static constexpr int WORDS = 64;
  uint32_t word[WORDS] = {};

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t mask = 1u << (bit & 31);
      if ((value >> i) & 1) {
        word[bit >> 5] |= mask;
      } else {
        word[bit >> 5] &= ~mask;
      }
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= uint64_t((word[bit >> 5] >> (bit & 31)) & 1) << i;
    }
    return value;
  }

  // Whole 64-bit words at a 32-bit aligned position
  void set_words(int lsb, const uint64_t* data, int count) {
    for (int i = 0; i < count; i++) {
      if ((lsb & 31) == 0) {
        word[(lsb >> 5) + 2 * i] = uint32_t(data[i]);
        word[(lsb >> 5) + 2 * i + 1] = uint32_t(data[i] >> 32);
      } else {
        set(lsb + 64 * i, 64, data[i]);
      }
    }
  }

  void get_words(int lsb, uint64_t* data, int count) const {
    for (int i = 0; i < count; i++) data[i] = get(lsb + 64 * i, 64);
  }
};

// Fields are written and read in declaration order, so the first field lands at the top
class Packer {
 public:
  Packer(Bits& bits, int width) : bits_(bits), position_(width) {}
  Packer& put(uint64_t value, int width) {
    position_ -= width;
    bits_.set(position_, width, value);
    return *this;
  }
  Packer& put_words(const uint64_t* data, int count) {
    position_ -= 64 * count;
    bits_.set_words(position_, data, count);
    return *this;
  }
  int remaining() const { return position_; }

 private:
  Bits& bits_;
  int position_;
};

class Unpacker {
 public:
  Unpacker(const Bits& bits, int width) : bits_(bits), position_(width) {}
  uint64_t take(int width) {
    position_ -= width;
    return bits_.get(position_, width);
  }
  void take_words(uint64_t* data, int count) {
    position_ -= 64 * count;
    bits_.get_words(position_, data, count);
  }
  int remaining() const { return position_; }

 private:
  const Bits& bits_;
  int position_;
};

// PORT ACCESS
inline void to_port(CData& port, const Bits& bits, int width) { port = CData(bits.get(0, width)); }
inline void to_port(SData& port, const Bits& bits, int width) { port = SData(bits.get(0, width)); }
inline void to_port(IData& port, const Bits& bits, int width) { port = IData(bits.get(0, width)); }
inline void to_port(QData& port, const Bits& bits, int width) { port = QData(bits.get(0, width)); }
template <std::size_t N>
void to_port(VlWide<N>& port, const Bits& bits, int width) {
  static_assert(N <= Bits::WORDS, "port wider than Bits");
  for (std::size_t i = 0; i < N; i++) port[i] = bits.word[i];
  (void)width;
}

inline Bits from_port(CData port) { Bits bits; bits.word[0] = port; return bits; }
inline Bits from_port(SData port) { Bits bits; bits.word[0] = port; return bits; }
inline Bits from_port(IData port) { Bits bits; bits.word[0] = port; return bits; }
inline Bits from_port(QData port) {
  Bits bits;
  bits.word[0] = uint32_t(port);
  bits.word[1] = uint32_t(port >> 32);
  return bits;
}
template <std::size_t N>
Bits from_port(const VlWide<N>& port) {
  Bits bits;
  for (std::size_t i = 0; i < N; i++) bits.word[i] = port[i];
  return bits;
}

// Number of bits the simulator gives a port of this C++ type, for width checks
template <class T>
constexpr int port_capacity(const T&) { return 8 * int(sizeof(T)); }
template <std::size_t N>
constexpr int port_capacity(const VlWide<N>&) { return 32 * int(N); }

}  // namespace rb
