#include "cel_fault.h"

#include <cstdio>
#include <set>
#include <stdexcept>

#include "verilated_vpi.h"

namespace fault {

namespace {

// handle_by_name wants the root scope in front of the names that iteration gives
const char* const kRoot = "TOP.";

vpiHandle by_name(const std::string& name) {
  std::string full = kRoot + name;
  vpiHandle h = vpi_handle_by_name(const_cast<PLI_BYTE8*>(full.c_str()), nullptr);
  if (!h) throw std::runtime_error("no variable " + name + " in the design");
  return h;
}

std::string strip_root(const char* full) {
  std::string s = full ? full : "";
  if (s.rfind(kRoot, 0) == 0) s = s.substr(4);
  return s;
}

void walk(vpiHandle scope, std::set<std::string>& seen, std::vector<Target>& out,
          const std::function<bool(const std::string&, const std::string&)>& keep) {
  std::string name = strip_root(vpi_get_str(vpiFullName, scope));
  if (!seen.insert(name).second) return;
  if (vpiHandle it = vpi_iterate(vpiReg, scope)) {
    while (vpiHandle h = vpi_scan(it)) {
      std::string leaf = vpi_get_str(vpiName, h);
      std::string full = name + "." + leaf;
      if (!keep(leaf, full)) continue;
      Target t;
      t.name = full;
      if (vpi_get(vpiType, h) == vpiRegArray) {
        t.words = static_cast<unsigned>(vpi_get(vpiSize, h));
        vpiHandle w = vpi_handle_by_index(h, 0);
        t.width = w ? static_cast<unsigned>(vpi_get(vpiSize, w)) : 0;
      } else {
        t.width = static_cast<unsigned>(vpi_get(vpiSize, h));
      }
      out.push_back(t);
    }
  }
  for (int relation : {vpiModule, vpiInternalScope})
    if (vpiHandle it = vpi_iterate(relation, scope))
      while (vpiHandle h = vpi_scan(it)) walk(h, seen, out, keep);
}

}  // namespace

std::vector<Target> find(const std::string& scope,
                         const std::function<bool(const std::string&, const std::string&)>& keep) {
  std::set<std::string> seen;
  std::vector<Target> out;
  walk(by_name(scope), seen, out, keep);
  return out;
}

std::string hex(const std::vector<uint32_t>& value) {
  std::string s;
  char buf[12];
  for (size_t j = value.size(); j-- > 0;) {
    std::snprintf(buf, sizeof buf, "%08x", value[j]);
    s += buf;
  }
  return s;
}

// SIGNAL

Signal::Signal(const std::string& name, int word) : name_(name) {
  vpiHandle h = by_name(name);
  if (word >= 0) {
    if (vpi_get(vpiType, h) != vpiRegArray) throw std::runtime_error(name + " is not an array");
    if (word >= vpi_get(vpiSize, h)) throw std::runtime_error(name + " has no word " + std::to_string(word));
    h = vpi_handle_by_index(h, word);
    if (!h) throw std::runtime_error("no word " + std::to_string(word) + " of " + name);
    name_ += "[" + std::to_string(word) + "]";
  }
  handle_ = h;
  width_ = static_cast<unsigned>(vpi_get(vpiSize, h));
}

std::vector<uint32_t> Signal::get() const {
  s_vpi_value v;
  v.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(handle_), &v);
  std::vector<uint32_t> out((width_ + 31) / 32);
  for (size_t j = 0; j < out.size(); ++j) out[j] = v.value.vector[j].aval;
  return out;
}

bool Signal::known() const {
  s_vpi_value v;
  v.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(handle_), &v);
  for (unsigned j = 0; j < (width_ + 31) / 32; ++j)
    if (v.value.vector[j].bval) return false;
  return true;
}

void Signal::set(const std::vector<uint32_t>& value) {
  std::vector<s_vpi_vecval> vec((width_ + 31) / 32);
  for (size_t j = 0; j < vec.size(); ++j) {
    vec[j].aval = j < value.size() ? value[j] : 0;
    vec[j].bval = 0;
  }
  s_vpi_value v;
  v.format = vpiVectorVal;
  v.value.vector = vec.data();
  vpi_put_value(static_cast<vpiHandle>(handle_), &v, nullptr, vpiNoDelay);
}

void Signal::flip(unsigned bit) {
  if (bit >= width_) throw std::runtime_error(name_ + " has no bit " + std::to_string(bit));
  std::vector<uint32_t> value = get();
  value[bit / 32] ^= 1u << (bit % 32);
  set(value);
}

bool Signal::bit(unsigned index) const { return (get()[index / 32] >> (index % 32)) & 1u; }

bool Signal::zero() const {
  for (uint32_t w : get())
    if (w) return false;
  return known();
}

// SNAPSHOT

Snapshot::Snapshot(const std::vector<Target>& arrays) : arrays_(arrays) { take(); }

void Snapshot::take() {
  if (handles_.empty()) {
    for (const Target& t : arrays_) {
      vpiHandle h = by_name(t.name);
      handles_.emplace_back();
      for (unsigned w = 0; w < t.words; ++w) handles_.back().push_back(vpi_handle_by_index(h, static_cast<PLI_INT32>(w)));
    }
  }
  words_.assign(arrays_.size(), {});
  for (size_t a = 0; a < arrays_.size(); ++a) {
    for (unsigned w = 0; w < arrays_[a].words; ++w) {
      s_vpi_value v;
      v.format = vpiVectorVal;
      vpi_get_value(static_cast<vpiHandle>(handles_[a][w]), &v);
      std::vector<uint32_t> word((arrays_[a].width + 31) / 32);
      for (size_t j = 0; j < word.size(); ++j) word[j] = v.value.vector[j].aval;
      words_[a].push_back(word);
    }
  }
}

std::vector<std::pair<int, int>> Snapshot::changes() const {
  std::vector<std::pair<int, int>> out;
  for (size_t a = 0; a < arrays_.size(); ++a) {
    for (unsigned w = 0; w < arrays_[a].words; ++w) {
      s_vpi_value v;
      v.format = vpiVectorVal;
      vpi_get_value(static_cast<vpiHandle>(handles_[a][w]), &v);
      const std::vector<uint32_t>& old = words_[a][w];
      for (size_t j = 0; j < old.size(); ++j)
        if (old[j] != v.value.vector[j].aval) {
          out.push_back({static_cast<int>(a), static_cast<int>(w)});
          break;
        }
    }
  }
  return out;
}

std::pair<int, int> Snapshot::changed() const {
  std::vector<std::pair<int, int>> all = changes();
  return all.empty() ? std::make_pair(-1, -1) : all.front();
}

}  // namespace fault
