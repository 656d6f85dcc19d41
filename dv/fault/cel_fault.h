#ifndef CEL_FAULT_H
#define CEL_FAULT_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace fault {

// A variable of the design found through the simulator's hierarchy. Arrays
// (macro memories, register files) have words > 0.
struct Target {
  std::string name;  // full hierarchical name, without the root scope
  unsigned width = 0;
  unsigned words = 0;
};

// Every variable below scope for which keep(leaf name, full name) holds.
std::vector<Target> find(const std::string& scope,
                         const std::function<bool(const std::string&, const std::string&)>& keep);

// One vector, or one word of an array, read and written by deposit: a flop
// keeps the new value until its next clock edge.
class Signal {
 public:
  explicit Signal(const std::string& name, int word = -1);
  unsigned width() const { return width_; }
  std::vector<uint32_t> get() const;
  void set(const std::vector<uint32_t>& value);
  void flip(unsigned bit);
  bool bit(unsigned index) const;
  bool known() const;  // no X or Z bit
  bool zero() const;
  const std::string& name() const { return name_; }

 private:
  void* handle_ = nullptr;
  unsigned width_ = 0;
  std::string name_;
};

// The words of a set of arrays, kept to spot the next write.
class Snapshot {
 public:
  explicit Snapshot(const std::vector<Target>& arrays);
  void take();
  // the first word whose value differs from the snapshot, as (array, word); -1 when none
  std::pair<int, int> changed() const;
  // words that differ from the snapshot
  std::vector<std::pair<int, int>> changes() const;
  const std::vector<Target>& arrays() const { return arrays_; }

 private:
  std::vector<Target> arrays_;
  std::vector<std::vector<std::vector<uint32_t>>> words_;
  std::vector<std::vector<void*>> handles_;
};

std::string hex(const std::vector<uint32_t>& value);

}  // namespace fault

#endif
