// ============================================================================
// tb_log.h
// Error collection and message formatting
// ============================================================================

#ifndef TB_LOG_H
#define TB_LOG_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

namespace tb {

inline std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

inline std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

// Thrown to end a test at once (watchdog, too many errors, bad input)
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& what) : std::runtime_error(what) {}
};

class ErrorLog {
 public:
  static constexpr size_t kPrintLimit = 40;
  static constexpr size_t kAbortLimit = 200;

  void add(const std::string& source, const std::string& message) {
    ++count_;
    if (count_ <= kPrintLimit) {
      std::printf("ERROR [%s] %s\n", source.c_str(), message.c_str());
      std::fflush(stdout);
    }
    if (first_.empty()) first_ = source + ": " + message;
    if (count_ == kAbortLimit && throwing_) throw TestAbort("too many errors");
  }

  void stop_throwing() { throwing_ = false; }

  size_t count() const { return count_; }
  const std::string& first() const { return first_; }

 private:
  size_t count_ = 0;
  bool throwing_ = true;
  std::string first_;
};

}  // namespace tb

#endif
