// Checker error sink

#include "zf_errors.h"

#include <cstdarg>
#include <cstdio>

namespace zf::harness {

std::string strf(const char* format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

void Errors::fail(const std::string& key, const std::string& message) {
  ++total_;
  if (by_key_[key]++ == 0) first_[key] = message;
  if (printed_ < print_limit_) {
    ++printed_;
    std::printf("  error [cycle %llu] %s: %s\n",
                static_cast<unsigned long long>(cycle_ ? *cycle_ : 0), key.c_str(),
                message.c_str());
  } else if (printed_ == print_limit_) {
    ++printed_;
    std::printf("  further errors not printed\n");
  }
}

unsigned Errors::count(const std::string& key) const {
  auto it = by_key_.find(key);
  return it == by_key_.end() ? 0 : it->second;
}

const std::string& Errors::first_message(const std::string& key) const {
  static const std::string none;
  auto it = first_.find(key);
  return it == first_.end() ? none : it->second;
}

void Errors::clear() {
  total_ = 0;
  printed_ = 0;
  by_key_.clear();
  first_.clear();
}

}  // namespace zf::harness
