// Checker error sink

#ifndef ZF_ERRORS_H
#define ZF_ERRORS_H

#include <cstdint>
#include <map>
#include <string>

namespace zf::harness {

std::string strf(const char* format, ...) __attribute__((format(printf, 1, 2)));

// Every checker reports here under a key such as "up.r.interleave"
class Errors {
 public:
  void set_clock(const uint64_t* cycle) { cycle_ = cycle; }
  void set_print_limit(unsigned limit) { print_limit_ = limit; }

  void fail(const std::string& key, const std::string& message);

  unsigned count() const { return total_; }
  unsigned count(const std::string& key) const;
  bool fired(const std::string& key) const { return count(key) > 0; }
  const std::map<std::string, unsigned>& by_key() const { return by_key_; }
  const std::string& first_message(const std::string& key) const;
  void clear();

 private:
  const uint64_t* cycle_ = nullptr;
  unsigned print_limit_ = 8;
  unsigned printed_ = 0;
  unsigned total_ = 0;
  std::map<std::string, unsigned> by_key_;
  std::map<std::string, std::string> first_;
};

}  // namespace zf::harness

#endif
