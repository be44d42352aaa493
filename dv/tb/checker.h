// =============================================================================
// checker.h : pass and fail bookkeeping of the testbench checks
// =============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>

namespace bdz {

class Checker {
 public:
  explicit Checker(const int64_t* cycle) : cycle_(cycle) {}

  bool check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (ok) {
      ++passed_;
      return true;
    }
    ++failed_;
    if (failed_ <= PRINT_LIMIT) {
      std::printf("[%8lld] FAIL ", static_cast<long long>(*cycle_));
      va_list args;
      va_start(args, format);
      std::vprintf(format, args);
      va_end(args);
      std::printf("\n");
    } else if (failed_ == PRINT_LIMIT + 1) {
      std::printf("[%8lld] further failures are counted but not printed\n",
                  static_cast<long long>(*cycle_));
    }
    return false;
  }

  void note(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    std::printf("[%8lld] ", static_cast<long long>(*cycle_));
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf("\n");
  }

  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }

 private:
  static constexpr uint64_t PRINT_LIMIT = 40;

  const int64_t* cycle_;
  uint64_t       passed_ = 0;
  uint64_t       failed_ = 0;
};

}  // namespace bdz
