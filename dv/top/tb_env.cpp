#include "tb_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vcel_top_tb.h"
#include "cel_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

std::string hex32(uint32_t v) {
  char buf[16];
  std::snprintf(buf, sizeof buf, "0x%08x", v);
  return buf;
}

static std::string hex40(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%010" PRIx64, v);
  return buf;
}

std::map<std::string, TestFn>& registry() {
  static std::map<std::string, TestFn> tests;
  return tests;
}

// HOST MEMORY

void HostMemory::write(uint64_t addr, const Bytes& data) {
  for (size_t j = 0; j < data.size(); ++j) mem_[addr + j] = data[j];
}

void HostMemory::plant(uint64_t addr, const Bytes& data) {
  for (size_t j = 0; j < data.size(); ++j) plants_[addr + j] = data[j];
}

uint8_t HostMemory::byte(uint64_t addr) const {
  auto it = mem_.find(addr);
  if (it != mem_.end()) return it->second;
  // unwritten memory reads as an address pattern, never as zeros
  uint64_t x = (addr + 0x51) * 0x9E3779B97F4A7C15ull;
  return static_cast<uint8_t>(x >> 56);
}

Bytes HostMemory::read(uint64_t addr, size_t len) const {
  Bytes out(len);
  for (size_t j = 0; j < len; ++j) out[j] = byte(addr + j);
  return out;
}

void HostMemory::reset() {
  reads_.clear();
  aws_.clear();
  bq_.clear();
  wdata_.clear();
  r_ = Beat{};
  b_ = Beat{};
  r_burst_ = -1;
  stray_id_ = -1;
  stray_b_id_ = -1;
  b_stray_ = false;
  w_beats_ = 0;
  ar_stall_ = aw_stall_ = w_stall_ = false;
  r_stop_ = w_stop_ = Stop::kNone;
  b_stop_ = false;
  r_cut_ = false;
  cut_at_.clear();
}

void HostMemory::stop_reads(bool mid_burst) { r_stop_ = mid_burst ? Stop::kPending : Stop::kStopped; }

void HostMemory::stop_b() { b_stop_ = true; }

void HostMemory::stop_w(bool mid_burst) { w_stop_ = mid_burst ? Stop::kPending : Stop::kStopped; }

void HostMemory::resume() {
  r_stop_ = w_stop_ = Stop::kNone;
  b_stop_ = false;
}

unsigned HostMemory::reads_outstanding(unsigned id) const {
  unsigned n = 0;
  for (const ReadBurst& r : reads_) n += r.id == id;
  return n;
}

unsigned HostMemory::writes_unanswered(unsigned id) const {
  unsigned n = 0;
  for (const WriteBurst& w : aws_) n += w.id == id;
  for (const WriteBurst& w : bq_) n += w.id == id;
  return n;
}

uint8_t HostMemory::error_for(bool read, uint64_t addr) {
  for (ErrorRule& rule : errors) {
    if (rule.read != read || rule.remaining == 0) continue;
    if (addr + 8 <= rule.lo || addr >= rule.hi) continue;
    if (rule.remaining > 0) --rule.remaining;
    return rule.resp;
  }
  return 0;
}

void HostMemory::check_burst(const char* ch, unsigned id, uint64_t addr, unsigned len, unsigned size,
                             unsigned burst) {
  std::string where = std::string(ch) + " at " + hex40(addr);
  if (size != 3) violations.push_back(where + ": AxSIZE " + std::to_string(size) + ", expected 3");
  if (burst != 1) violations.push_back(where + ": AxBURST " + std::to_string(burst) + ", expected INCR");
  if (len > 15) violations.push_back(where + ": AxLEN " + std::to_string(len) + " above 15");
  if (addr % 8) violations.push_back(where + ": burst address not 8-byte aligned");
  if ((addr & 0xFFF) + 8ull * (len + 1) > 0x1000) violations.push_back(where + ": burst crosses a 4 KiB boundary");
  if (id > 1) violations.push_back(where + ": ID " + std::to_string(id) + " is neither 0 nor 1");
}

void HostMemory::drive(Vcel_top_tb* dut, uint64_t cycle, bool in_reset) {
  if (in_reset) {
    arready_ = awready_ = wready_ = false;
    r_ = Beat{};
    b_ = Beat{};
    b_stray_ = false;
  } else {
    BusView view;
    view.cycle = cycle;
    view.ar_valid = dut->m_axi_arvalid_o;
    view.ar_id = dut->m_axi_arid_o;
    view.aw_valid = dut->m_axi_awvalid_o;
    view.aw_id = dut->m_axi_awid_o;
    view.w_valid = dut->m_axi_wvalid_o;
    view.w_first = w_beats_ == 0;
    view.w_last = dut->m_axi_wlast_o;
    arready_ = pct(cfg.ar_ready_pct) && (!cfg.ar_gate || cfg.ar_gate(view));
    awready_ = pct(cfg.aw_ready_pct) && !(cfg.hold_cpl_aw && dut->m_axi_awvalid_o && dut->m_axi_awid_o == 0) &&
               (!cfg.aw_gate || cfg.aw_gate(view));
    if (w_stop_ == Stop::kPending && w_beats_ > 0) w_stop_ = Stop::kStopped;
    wready_ = w_stop_ != Stop::kStopped && pct(cfg.w_ready_pct) && (!cfg.w_gate || cfg.w_gate(view));

    // R channel: a beat once offered is held until taken
    if (!r_.valid && stray_id_ >= 0) {
      r_ = Beat{true, static_cast<unsigned>(stray_id_), 0xDEADBEEFCAFEF00Dull, 0, true};
      r_burst_ = -1;
      stray_id_ = -1;
    } else if (!r_.valid && r_stop_ != Stop::kStopped && pct(cfg.r_valid_pct)) {
      std::vector<int> candidates;
      std::set<unsigned> ids_seen;
      for (size_t j = 0; j < reads_.size(); ++j) {
        const ReadBurst& rb = reads_[j];
        if (ids_seen.count(rb.id)) continue;  // same ID stays in order
        ids_seen.insert(rb.id);
        if (rb.ready_cycle <= cycle) candidates.push_back(static_cast<int>(j));
        if (!cfg.interleave) break;
      }
      // without interleaving a started burst finishes first
      if (!cfg.interleave && !candidates.empty()) candidates.resize(1);
      if (cfg.interleave && !candidates.empty()) {
        for (int j : candidates)
          if (reads_[j].next_beat > 0 && rng_() % 2) {
            candidates = {j};
            break;
          }
      }
      if (!candidates.empty()) {
        int j = candidates[rng_() % candidates.size()];
        ReadBurst& rb = reads_[j];
        uint64_t addr = rb.addr + 8ull * rb.next_beat;
        if (r_stop_ == Stop::kPending && rb.next_beat > 0) {
          r_stop_ = Stop::kStopped;
        } else {
          uint64_t data = 0;
          for (unsigned b = 0; b < 8; ++b) data |= static_cast<uint64_t>(byte(addr + b)) << (8 * b);
          r_cut_ = cut_at_.erase(addr) > 0 && rb.next_beat < rb.len;
          r_ = Beat{true, rb.id, data, error_for(true, addr), rb.next_beat == rb.len || r_cut_};
          r_burst_ = j;
        }
      }
    }
    if (!b_.valid && stray_b_id_ >= 0) {
      b_ = Beat{true, static_cast<unsigned>(stray_b_id_), 0, 0, true};
      b_stray_ = true;
      stray_b_id_ = -1;
    } else if (!b_.valid && !b_stop_ && !bq_.empty() && bq_.front().b_cycle <= cycle && pct(cfg.b_valid_pct)) {
      b_ = Beat{true, bq_.front().id, 0, bq_.front().resp, true};
    }
  }
  dut->m_axi_arready_i = arready_;
  dut->m_axi_awready_i = awready_;
  dut->m_axi_wready_i = wready_;
  dut->m_axi_rvalid_i = r_.valid;
  dut->m_axi_rid_i = r_.id;
  dut->m_axi_rdata_i = r_.data;
  dut->m_axi_rresp_i = r_.resp;
  dut->m_axi_rlast_i = r_.last;
  dut->m_axi_bvalid_i = b_.valid;
  dut->m_axi_bid_i = b_.id;
  dut->m_axi_bresp_i = b_.resp;
}

void HostMemory::sample(Vcel_top_tb* dut, uint64_t cycle, bool in_reset) {
  if (in_reset) return;

  // AR
  if (dut->m_axi_arvalid_o) {
    uint64_t payload[4] = {dut->m_axi_arid_o, dut->m_axi_araddr_o, dut->m_axi_arlen_o,
                           static_cast<uint64_t>(dut->m_axi_arsize_o) << 8 | dut->m_axi_arburst_o};
    if (ar_stall_ && !std::equal(payload, payload + 4, ar_hold_))
      violations.push_back("AR payload changed while ARVALID waited for ARREADY at cycle " + std::to_string(cycle));
    if (arready_) {
      check_burst("AR", dut->m_axi_arid_o, dut->m_axi_araddr_o, dut->m_axi_arlen_o, dut->m_axi_arsize_o,
                  dut->m_axi_arburst_o);
      uint64_t latency = cfg.read_latency + (cfg.read_jitter ? rng_() % (cfg.read_jitter + 1) : 0);
      ReadBurst rb{dut->m_axi_arid_o, dut->m_axi_araddr_o, dut->m_axi_arlen_o, 0, cycle, cycle + latency};
      reads_.push_back(rb);
      ar_log.push_back(rb);
      if (on_ar) on_ar(rb);
      if (reads_.size() > 8)
        violations.push_back("more than 8 read bursts outstanding at cycle " + std::to_string(cycle));
      max_reads_outstanding = std::max(max_reads_outstanding, reads_.size());
      ar_stall_ = false;
    } else {
      ar_stall_ = true;
      std::copy(payload, payload + 4, ar_hold_);
    }
  } else if (ar_stall_) {
    violations.push_back("ARVALID dropped before its handshake at cycle " + std::to_string(cycle));
    ar_stall_ = false;
  }

  // R
  if (r_.valid && dut->m_axi_rready_o) {
    if (r_burst_ >= 0) {
      ReadBurst& rb = reads_[r_burst_];
      if (++rb.next_beat > rb.len || r_cut_) reads_.erase(reads_.begin() + r_burst_);
      ++r_beats_;
    }
    r_ = Beat{};
    r_burst_ = -1;
    r_cut_ = false;
  }

  // AW, checked against unanswered data writes before this cycle's B
  if (dut->m_axi_awvalid_o) {
    uint64_t payload[4] = {dut->m_axi_awid_o, dut->m_axi_awaddr_o, dut->m_axi_awlen_o,
                           static_cast<uint64_t>(dut->m_axi_awsize_o) << 8 | dut->m_axi_awburst_o};
    if (aw_stall_ && !std::equal(payload, payload + 4, aw_hold_))
      violations.push_back("AW payload changed while AWVALID waited for AWREADY at cycle " + std::to_string(cycle));
    if (awready_) {
      check_burst("AW", dut->m_axi_awid_o, dut->m_axi_awaddr_o, dut->m_axi_awlen_o, dut->m_axi_awsize_o,
                  dut->m_axi_awburst_o);
      WriteBurst wb;
      wb.id = dut->m_axi_awid_o;
      wb.addr = dut->m_axi_awaddr_o;
      wb.len = dut->m_axi_awlen_o;
      wb.aw_cycle = cycle;
      wb.data.assign(8 * (wb.len + 1), 0);
      wb.strobe.assign(8 * (wb.len + 1), 0);
      if (on_aw) on_aw(wb);
      aws_.push_back(wb);
      aw_stall_ = false;
    } else {
      aw_stall_ = true;
      std::copy(payload, payload + 4, aw_hold_);
    }
  } else if (aw_stall_) {
    violations.push_back("AWVALID dropped before its handshake at cycle " + std::to_string(cycle));
    aw_stall_ = false;
  }

  // W
  if (dut->m_axi_wvalid_o) {
    uint64_t payload[3] = {dut->m_axi_wdata_o, dut->m_axi_wstrb_o, dut->m_axi_wlast_o};
    if (w_stall_ && !std::equal(payload, payload + 3, w_hold_)) {
      if (cfg.w_upsets > 0)
        --cfg.w_upsets;
      else
        violations.push_back("W payload changed while WVALID waited for WREADY at cycle " + std::to_string(cycle));
    }
    if (wready_) {
      wdata_.push_back(WBeat{dut->m_axi_wdata_o, static_cast<uint8_t>(dut->m_axi_wstrb_o),
                             static_cast<bool>(dut->m_axi_wlast_o), cycle});
      w_beats_ = dut->m_axi_wlast_o ? 0 : w_beats_ + 1;
      w_stall_ = false;
    } else {
      w_stall_ = true;
      std::copy(payload, payload + 3, w_hold_);
    }
  } else if (w_stall_) {
    violations.push_back("WVALID dropped before its handshake at cycle " + std::to_string(cycle));
    w_stall_ = false;
  }
  match_writes(cycle);

  // B
  if (b_.valid && b_stray_ && dut->m_axi_bready_o) {
    b_ = Beat{};
    b_stray_ = false;
  } else if (b_.valid && dut->m_axi_bready_o) {
    WriteBurst& wb = bq_.front();
    for (WriteBurst& logged : write_log) {
      if (logged.aw_cycle == wb.aw_cycle && logged.addr == wb.addr && !logged.b_done) {
        logged.b_done = true;
        logged.b_cycle = cycle;
        break;
      }
    }
    if (cfg.commit_at_b) {
      for (size_t j = 0; j < wb.data.size(); ++j)
        if (wb.strobe[j]) mem_[wb.addr + j] = wb.data[j];
    }
    bq_.pop_front();
    b_ = Beat{};
    ++b_responses_;
  }
}

void HostMemory::match_writes(uint64_t cycle) {
  while (!aws_.empty() && !wdata_.empty()) {
    WriteBurst& wb = aws_.front();
    WBeat beat = wdata_.front();
    wdata_.pop_front();
    for (unsigned b = 0; b < 8; ++b) {
      wb.data[8 * wb.beats + b] = static_cast<uint8_t>(beat.data >> (8 * b));
      wb.strobe[8 * wb.beats + b] = (beat.strb >> b) & 1u;
    }
    wb.beat_cycle.push_back(beat.cycle);
    uint8_t resp = error_for(false, wb.addr + 8ull * wb.beats);
    if (resp) wb.resp = resp;
    bool final_beat = wb.beats == wb.len;
    if (beat.last != final_beat)
      violations.push_back("WLAST " + std::string(beat.last ? "on beat " : "missing on beat ") +
                           std::to_string(wb.beats) + " of a " + std::to_string(wb.len + 1) + "-beat burst at " +
                           hex40(wb.addr));
    ++wb.beats;
    if (!final_beat) continue;
    wb.last_w_cycle = beat.cycle;
    wb.b_cycle = cycle + cfg.write_latency;
    for (size_t j = 0; j < wb.data.size() && !plants_.empty(); ++j) {
      auto planted = plants_.find(wb.addr + j);
      if (planted == plants_.end() || !wb.strobe[j]) continue;
      wb.data[j] = planted->second;
      plants_.erase(planted);
    }
    if (!cfg.commit_at_b) {
      for (size_t j = 0; j < wb.data.size(); ++j)
        if (wb.strobe[j]) mem_[wb.addr + j] = wb.data[j];
    }
    WriteBurst done = wb;
    aws_.pop_front();
    bq_.push_back(done);
    write_log.push_back(done);
    write_log.back().b_cycle = 0;
    if (on_write_done) on_write_done(done);
  }
}

// ENTROPY SOURCE

void Trng::drive(Vcel_top_tb* dut, bool in_reset) {
  if (in_reset) valid_ = false;
  if (!in_reset && !valid_ && words_left != 0 && rng_() % 100 < valid_pct) {
    valid_ = true;
    word_ = static_cast<uint32_t>(rng_());
    if (words_left > 0) --words_left;
  }
  dut->entropy_valid_i = valid_;
  dut->entropy_data_i = word_;
}

void Trng::sample(Vcel_top_tb* dut, bool in_reset) {
  if (in_reset || !valid_ || !dut->entropy_ready_o) return;
  consumed.push_back(word_);
  valid_ = false;
}

Bytes Trng::bytes_from(size_t from, size_t len) const {
  Bytes out;
  for (size_t j = from; j < consumed.size() && out.size() < len; ++j)
    for (unsigned b = 0; b < 4 && out.size() < len; ++b) out.push_back(static_cast<uint8_t>(consumed[j] >> (8 * b)));
  return out;
}

// SECRET SCAN

namespace {

uint64_t run_key(const uint8_t* bytes, unsigned len) {
  uint64_t key = 0;
  for (unsigned j = 0; j < len; ++j) key |= static_cast<uint64_t>(bytes[j]) << (8 * j);
  return key;
}

}  // namespace

void SecretScan::add(cel::SecretKind kind, const std::string& label, const Bytes& bytes, size_t bursts_seen) {
  if (bytes.empty()) return;
  if (kind == cel::SecretKind::kRevealedNode) {
    revealed_.insert(bytes);
    return;
  }
  for (const Entry& e : entries_)
    if (e.bytes == bytes && e.kind == kind) return;
  size_t id = entries_.size();
  entries_.push_back({kind, label, bytes, bursts_seen});
  // every run is indexed so that a match completed by any burst is found;
  // all-zero runs are left out, as padding and zeroization write them
  unsigned len = static_cast<unsigned>(std::min<size_t>(8, bytes.size()));
  for (unsigned off = 0; off + len <= bytes.size(); ++off) {
    uint64_t key = run_key(&bytes[off], len);
    if (key) index_[len][key].push_back({id, off});
  }
}

void SecretScan::scan(const WriteBurst& wb, std::map<uint64_t, uint8_t>& written, bool replay, size_t burst_index) {
  uint64_t lo = UINT64_MAX, hi = 0;
  for (size_t j = 0; j < wb.data.size(); ++j) {
    if (!wb.strobe[j]) continue;
    written[wb.addr + j] = wb.data[j];
    lo = std::min(lo, wb.addr + j);
    hi = std::max(hi, wb.addr + j);
  }
  if (lo > hi) return;
  uint8_t window[8];
  for (auto& [len, table] : index_) {
    for (uint64_t start = lo >= len - 1 ? lo - (len - 1) : 0; start <= hi; ++start) {
      bool complete = true;
      for (unsigned j = 0; j < len && complete; ++j) {
        auto it = written.find(start + j);
        complete = it != written.end();
        if (complete) window[j] = it->second;
      }
      if (!complete) continue;
      auto hit = table.find(run_key(window, len));
      if (hit == table.end()) continue;
      for (const auto& [id, off] : hit->second) {
        const Entry& e = entries_[id];
        if (replay && e.added_after <= burst_index) continue;  // the live scan saw this burst with it
        uint64_t base = start - off;
        if (e.kind != cel::SecretKind::kErrorVector) {
          bool whole = true;
          for (size_t j = 0; j < e.bytes.size() && whole; ++j) {
            auto it = written.find(base + j);
            whole = it != written.end() && it->second == e.bytes[j];
          }
          if (!whole) continue;
        }
        if (seen_.insert({id, base}).second) found_.push_back({id, e.kind == cel::SecretKind::kErrorVector ? start : base, wb.aw_cycle});
      }
    }
  }
}

void SecretScan::burst(const WriteBurst& wb) { scan(wb, written_, false, 0); }

void SecretScan::replay(const std::vector<WriteBurst>& log) {
  bool late = false;
  for (const Entry& e : entries_) late |= e.added_after > 0;
  if (!late) return;
  std::map<uint64_t, uint8_t> written;
  for (size_t j = 0; j < log.size(); ++j) scan(log[j], written, true, j);
  for (Entry& e : entries_) e.added_after = 0;
}

std::vector<SecretHit> SecretScan::take_hits() {
  std::vector<SecretHit> hits;
  for (const Found& f : found_) {
    const Entry& e = entries_[f.entry];
    if (e.kind == cel::SecretKind::kTreeNode && revealed_.count(e.bytes)) continue;
    hits.push_back({e.label, f.addr, f.cycle});
  }
  found_.clear();
  return hits;
}

// JOBS

Bytes Job::encode() const {
  Bytes d(CEL_DESC_BYTES, 0);
  auto put = [&](unsigned off, uint64_t v, unsigned n) {
    for (unsigned j = 0; j < n; ++j) d[off + j] = static_cast<uint8_t>(v >> (8 * j));
  };
  put(CEL_DESC_OPCODE, op, 1);
  put(CEL_DESC_FLAGS, flags, 1);
  put(CEL_DESC_SET, set, 1);
  put(CEL_DESC_SLOT, slot, 1);
  put(CEL_DESC_TAG, tag, 4);
  put(CEL_DESC_MSG_ADDR, msg_addr, 8);
  put(CEL_DESC_MSG_LEN, msg_len, 4);
  put(CEL_DESC_SIG_LEN, sig_len, 4);
  put(CEL_DESC_SIG_ADDR, sig_addr, 8);
  put(CEL_DESC_PK_ADDR, pk_addr, 8);
  put(CEL_DESC_PK_LEN, pk_len, 4);
  for (unsigned j = 0; j < CEL_DESC_RESERVED_BYTES; ++j) d[CEL_DESC_RESERVED + j] = 0xA5;  // ignored
  return d;
}

// ENVIRONMENT

Env::Env(const std::string& name, uint64_t s, int argc, char** argv)
    : test(name), seed(s), rng(s * 7919 + 17), mem(rng), trng(rng) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->randReset(2);
  ctx_->randSeed(static_cast<int>(s));
  ctx_->fatalOnError(false);  // a failed assertion ends the test through finish()
  ctx_->commandArgs(argc, argv);
  for (int j = 1; j < argc; ++j) {
    if (!std::strncmp(argv[j], "+max_cycles=", 12)) cycle_cap = std::strtoull(argv[j] + 12, nullptr, 0);
    if (!std::strcmp(argv[j], "+stop_on_error")) stop_on_error = true;
    if (!std::strncmp(argv[j], "+record_complement=", 19)) record_complement = std::strtoul(argv[j] + 19, nullptr, 0) != 0;
  }
  dut_ = new Vcel_top_tb(ctx_.get());
  drive_idle_inputs();
  // reset falls after time zero so that asynchronous reset edges are seen
  dut_->rst_ni = 1;
  dut_->clk_i = 0;
  dut_->eval();
  dut_->rst_ni = 0;
  in_reset_ = true;
  ctx_->timeInc(1);
  dut_->eval();
  if (ctx_->gotError()) error("design assertion failed at time zero, with rst_ni low");
  mem.on_write_done = [this](const WriteBurst& wb) { on_write(wb); };
  listen_for_secrets(true);
  mem.on_ar = [this](const ReadBurst& rb) {
    uint64_t end = ring_base_ + 64ull * ring_size_;
    if (rb.id == 0 && ring_size_ && (rb.addr < ring_base_ || rb.addr + 8ull * (rb.len + 1) > end))
      error("ID 0 read outside the descriptor ring at " + hex40(rb.addr));
  };
  mem.on_aw = [this](const WriteBurst& wb) {
    if (wb.id == 0 && mem.writes_unanswered(1))
      error("completion write AW at cycle " + std::to_string(cycle) + " while " +
            std::to_string(mem.writes_unanswered(1)) + " data write bursts have no B response");
  };
}

Env::~Env() {
  cel::set_secret_listener(nullptr);
  dut_->final();
#if VM_COVERAGE
  // a coverage build writes its counts to +verilator+coverage+file+ (coverage.dat by default)
  ctx_->coveragep()->write();
#endif
  delete dut_;
}

void Env::drive_idle_inputs() {
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  dut_->pwrite_i = 0;
  dut_->paddr_i = 0;
  dut_->pwdata_i = 0;
  dut_->pstrb_i = 0;
  dut_->pprot_i = 0;
  dut_->lc_state_i = lc_state;
  dut_->hold_path0_i = hold_path0;
  dut_->hold_tree0_i = hold_tree0;
}

void Env::error(const std::string& what) {
  ++errors;
  if (errors <= 40) std::printf("[%" PRIu64 "] ERROR %s\n", cycle, what.c_str());
}

void Env::check_reset_outputs() {
  struct Out {
    const char* name;
    bool high;
  } outs[] = {{"pready_o", static_cast<bool>(dut_->pready_o)},
              {"entropy_ready_o", static_cast<bool>(dut_->entropy_ready_o)},
              {"m_axi_awvalid_o", static_cast<bool>(dut_->m_axi_awvalid_o)},
              {"m_axi_wvalid_o", static_cast<bool>(dut_->m_axi_wvalid_o)},
              {"m_axi_bready_o", static_cast<bool>(dut_->m_axi_bready_o)},
              {"m_axi_arvalid_o", static_cast<bool>(dut_->m_axi_arvalid_o)},
              {"m_axi_rready_o", static_cast<bool>(dut_->m_axi_rready_o)}};
  for (const Out& o : outs)
    if (o.high)
      error(std::string(o.name) + " high " + (in_reset_ ? "during reset" : "in the first cycle after reset"));
}

void Env::tick() {
  if (stop_on_error && errors && !stopped_) {
    stopped_ = true;
    throw Fatal("stopped at the first error");
  }
  if (cycle >= cycle_limit) throw Fatal("watchdog: cycle limit of " + std::to_string(cycle_limit) + " reached");
  if (cycle >= cycle_cap) throw Fatal("watchdog: cycle cap of " + std::to_string(cycle_cap) + " reached");
  if ((cycle & 4095) == 0 &&
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start_).count() > wall_limit)
    throw Fatal("watchdog: wall-clock limit of " + std::to_string(static_cast<int>(wall_limit)) + " s reached");
  dut_->lc_state_i = lc_state;
  dut_->hold_path0_i = hold_path0;
  dut_->hold_tree0_i = hold_tree0;
  mem.drive(dut_, cycle, in_reset_);
  trng.drive(dut_, in_reset_);
  dut_->clk_i = 0;
  ctx_->timeInc(5);
  dut_->eval();

  if (in_reset_ || (release_cycle_ && cycle == release_cycle_)) check_reset_outputs();
  mem.sample(dut_, cycle, in_reset_);
  for (const std::string& v : mem.violations) error("AXI rule: " + v);
  mem.violations.clear();
  trng.sample(dut_, in_reset_);
  bool busy = dut_->shake_busy_o;
  if (busy && !busy_last_) busy_rise.push_back(cycle);
  busy_last_ = busy;
  bool busy1 = dut_->shake1_busy_o;
  if (busy1 && !busy1_last_) busy1_rise.push_back(cycle);
  busy1_last_ = busy1;
  apb_ready_ = dut_->pready_o;
  apb_rdata_ = dut_->prdata_o;
  apb_slverr_ = dut_->pslverr_o;
  for (auto& hook : hooks) hook();

  dut_->clk_i = 1;
  ctx_->timeInc(5);
  dut_->eval();
  ++cycle;
  if (ctx_->gotError() || ctx_->gotFinish()) throw Fatal("design assertion failed or $finish/$stop called");
}

uint64_t Env::first_busy_rise(uint64_t after) const {
  uint64_t first = UINT64_MAX;
  for (const std::vector<uint64_t>* rises : {&busy_rise, &busy1_rise}) {
    auto rise = std::upper_bound(rises->begin(), rises->end(), after);
    if (rise != rises->end()) first = std::min(first, *rise);
  }
  return first;
}

unsigned Env::paths() const { return dut_->paths_o; }

void Env::run(uint64_t cycles) {
  for (uint64_t j = 0; j < cycles; ++j) tick();
}

void Env::wait_until(const std::function<bool()>& cond, uint64_t timeout, const std::string& what) {
  uint64_t end = cycle + timeout;
  while (!cond()) {
    if (cycle >= end) throw Fatal("time-out after " + std::to_string(timeout) + " cycles waiting for " + what);
    tick();
  }
}

void Env::reset(unsigned cycles, bool with_memory) {
  drive_idle_inputs();
  dut_->rst_ni = 0;
  in_reset_ = true;
  if (with_memory) mem.reset();
  expects_.clear();
  prod_ = cons_ = 0;
  run(cycles);
  dut_->rst_ni = 1;
  in_reset_ = false;
  release_cycle_ = cycle;
  trng.first_since_reset = trng.consumed.size();
}

// APB

uint32_t Env::apb(bool write, uint32_t addr, uint32_t data, uint8_t strb, bool* slverr) {
  dut_->psel_i = 1;
  dut_->penable_i = 0;
  dut_->pwrite_i = write;
  dut_->paddr_i = addr;
  dut_->pwdata_i = write ? data : 0;
  dut_->pstrb_i = write ? strb : 0;
  dut_->pprot_i = 0;
  uint64_t setup_cycle = cycle;
  tick();
  dut_->penable_i = 1;
  unsigned waits = 0;
  for (;;) {
    tick();
    if (apb_ready_) break;
    if (++waits > 64) throw Fatal("APB access to " + hex32(addr) + " not completed after 64 wait states");
  }
  // one wait state at most, one more when the setup phase sat in the first cycle after reset
  unsigned allowed = setup_cycle == release_cycle_ ? 2 : 1;
  if (waits > allowed) error("APB access to " + hex32(addr) + " took " + std::to_string(waits) + " wait states");
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  dut_->pwrite_i = 0;
  if (slverr) *slverr = apb_slverr_;
  return write ? 0 : apb_rdata_;
}

uint32_t Env::read(uint32_t addr, bool* slverr) { return apb(false, addr, 0, 0, slverr); }

bool Env::write(uint32_t addr, uint32_t data, uint8_t strb) {
  bool slverr = false;
  apb(true, addr, data, strb, &slverr);
  return slverr;
}

// FIRMWARE

void Env::boot() {
  reset();
  wait_until([&] { return (read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY after reset");
  check(read(CEL_REG_ID) == CEL_ID_VALUE, "ID register");
}

void Env::stage_set(const cel::ParamSet& ps) {
  unsigned lambda_code = ps.lambda == 128 ? CEL_LAMBDA_128 : ps.lambda == 192 ? CEL_LAMBDA_192 : CEL_LAMBDA_256;
  bool bad = false;
  bad |= write(CEL_REG_PS_MODE, CEL_PS_MODE(static_cast<unsigned>(ps.variant), static_cast<unsigned>(ps.tree), lambda_code));
  bad |= write(CEL_REG_PS_P, ps.p);
  bad |= write(CEL_REG_PS_Z, ps.z);
  bad |= write(CEL_REG_PS_G, ps.g);
  bad |= write(CEL_REG_PS_N, ps.n);
  bad |= write(CEL_REG_PS_K, ps.k);
  bad |= write(CEL_REG_PS_M, ps.m);
  bad |= write(CEL_REG_PS_T, ps.t);
  bad |= write(CEL_REG_PS_W, ps.w);
  bad |= write(CEL_REG_PS_BUDGET_V, ps.budget.v);
  bad |= write(CEL_REG_PS_BUDGET_W, ps.budget.w);
  bad |= write(CEL_REG_PS_BUDGET_E, ps.budget.e);
  bad |= write(CEL_REG_PS_BUDGET_EROUND, ps.budget.eround);
  bad |= write(CEL_REG_PS_BUDGET_UROUND, ps.budget.uround);
  bad |= write(CEL_REG_PS_BUDGET_C1, ps.budget.c1);
  bad |= write(CEL_REG_PS_BUDGET_C2, ps.budget.c2);
  check(!bad, "PS_* staging write answered with PSLVERR");
  write(CEL_REG_IRQ_STATUS, CEL_IRQ_LOAD_DONE);
}

cel::LoadResult Env::finish_load(unsigned index, const cel::ParamSet* ps) {
  wait_until(
      [&] {
        return (read(CEL_REG_IRQ_STATUS) & CEL_IRQ_LOAD_DONE) && !(read(CEL_REG_PS_STATUS) & CEL_PS_STATUS_BUSY);
      },
      400000, "parameter-set load to finish (PS_STATUS.BUSY clear and IRQ_STATUS.LOAD_DONE set)");
  uint32_t status = read(CEL_REG_PS_STATUS);
  write(CEL_REG_IRQ_STATUS, CEL_IRQ_LOAD_DONE);
  auto result = static_cast<cel::LoadResult>((status >> CEL_PS_STATUS_RESULT_SHIFT) & CEL_PS_STATUS_RESULT_MASK);
  if (result == cel::LoadResult::kOk && ps) {
    cel::Derived d = cel::derive(*ps);
    write(CEL_REG_PS_SEL, index);
    check(((status >> CEL_PS_STATUS_LOADED_SHIFT) >> index) & 1u, "PS_STATUS shows set " + std::to_string(index) + " loaded");
    uint32_t sig = read(CEL_REG_PS_SIG_BYTES), pk = read(CEL_REG_PS_PK_BYTES);
    check(sig == d.sig_bytes, ps->name + ": PS_SIG_BYTES " + std::to_string(sig) + ", model " + std::to_string(d.sig_bytes));
    check(pk == d.pk_bytes, ps->name + ": PS_PK_BYTES " + std::to_string(pk) + ", model " + std::to_string(d.pk_bytes));
  }
  return result;
}

cel::LoadResult Env::load_set(unsigned index, const cel::ParamSet& ps, bool check_sizes) {
  stage_set(ps);
  check(!write(CEL_REG_PS_LOAD, index), "PS_LOAD answered with PSLVERR");
  return finish_load(index, check_sizes ? &ps : nullptr);
}

void Env::ring_config(unsigned size, uint64_t ring_base, uint64_t cpl_base, bool clear_prod) {
  uint32_t flags = read(CEL_REG_CTRL) & CEL_CTRL_TEST_SEEDS;
  write(CEL_REG_CTRL, flags);
  write(CEL_REG_RING_BASE_LO, static_cast<uint32_t>(ring_base) & CEL_RING_BASE_LO_MASK);
  write(CEL_REG_RING_BASE_HI, static_cast<uint32_t>(ring_base >> 32) & CEL_RING_BASE_HI_MASK);
  write(CEL_REG_RING_SIZE, size);
  write(CEL_REG_CPL_BASE_LO, static_cast<uint32_t>(cpl_base) & CEL_CPL_BASE_LO_MASK);
  write(CEL_REG_CPL_BASE_HI, static_cast<uint32_t>(cpl_base >> 32) & CEL_CPL_BASE_HI_MASK);
  if (clear_prod) write(CEL_REG_RING_PROD, 0);
  write(CEL_REG_CPL_CONS, 0);
  write(CEL_REG_CTRL, flags | CEL_CTRL_RING_RESET);
  write(CEL_REG_CTRL, flags | CEL_CTRL_RING_EN);
  ring_base_ = ring_base;
  cpl_base_ = cpl_base;
  ring_size_ = size;
  cons_ = 0;
  if (clear_prod) prod_ = 0;
}

void Env::ring_setup(unsigned size, uint64_t ring_base, uint64_t cpl_base) {
  if (!expects_.empty()) error("ring set up with jobs still waiting for completions");
  expects_.clear();
  ring_config(size, ring_base, cpl_base, true);
}

void Env::forget_pending(const std::string& why) {
  if (!expects_.empty()) std::printf("[%" PRIu64 "] %zu jobs dropped: %s\n", cycle, expects_.size(), why.c_str());
  expects_.clear();
}

unsigned Env::post(const Job& job, Expect expect) {
  if (!ring_size_) throw Fatal("post before ring_setup");
  unsigned not_started = (prod_ - read(CEL_REG_RING_CONS)) & CEL_RING_IDX_MASK;
  if (not_started >= ring_size_) throw Fatal("descriptor ring full");
  unsigned index = prod_;
  mem.write(ring_base_ + 64ull * (index % ring_size_), job.encode());
  expect.index = index & CEL_RING_IDX_MASK;
  expect.tag = job.tag;
  if (expect.status.empty()) throw Fatal("expectation without a status");
  expects_.push_back(std::move(expect));
  ++prod_;
  return index;
}

unsigned Env::adopt(const Job& job, Expect expect) {
  expect.index = prod_ & CEL_RING_IDX_MASK;
  expect.tag = job.tag;
  expects_.push_back(std::move(expect));
  return prod_++;
}

void Env::doorbell() { write(CEL_REG_RING_PROD, prod_ & CEL_RING_IDX_MASK); }

unsigned Env::cpl_prod() { return read(CEL_REG_CPL_PROD) & CEL_RING_IDX_MASK; }

void Env::consume(unsigned count) {
  cons_ += count;
  write(CEL_REG_CPL_CONS, cons_ & CEL_RING_IDX_MASK);
}

void Env::wait_completions(unsigned count, uint64_t timeout) {
  size_t target = completions.size() + count;
  wait_until([&] { return completions.size() >= target; }, timeout,
             std::to_string(count) + " completions (" + std::to_string(target - completions.size()) + " missing)");
}

void Env::drain(uint64_t timeout) {
  wait_until([&] { return expects_.empty(); }, timeout,
             "completions of every posted job (" + std::to_string(expects_.size()) + " missing)");
  // the register follows the completion write's response
  wait_until([&] { return cpl_prod() == (prod_ & CEL_RING_IDX_MASK); }, 200 + 4 * mem.cfg.write_latency,
             "CPL_PROD to match the jobs completed");
  consume(prod_ - cons_);
}

uint64_t Env::alloc(size_t len, bool unaligned) {
  uint64_t addr = heap_ + (unaligned ? rng() % 8 : 0);
  heap_ = (addr + len + 64 + 63) & ~63ull;
  return addr;
}

uint64_t Env::place(const Bytes& data, bool unaligned) {
  uint64_t addr = alloc(data.size(), unaligned);
  mem.write(addr, data);
  return addr;
}

void Env::listen_for_secrets(bool on) {
  if (!on) {
    cel::set_secret_listener(nullptr);
    return;
  }
  cel::set_secret_listener([this](cel::SecretKind kind, const std::string& label, const Bytes& bytes) {
    secrets.add(kind, label, bytes, mem.write_log.size());
  });
}

std::vector<SecretHit> Env::secret_hits() {
  secrets.replay(mem.write_log);
  return secrets.take_hits();
}

void Env::on_write(const WriteBurst& wb) {
  secrets.burst(wb);
  uint64_t cpl_end = cpl_base_ + 16ull * ring_size_;
  bool in_cpl = ring_size_ && wb.addr < cpl_end && wb.addr + wb.data.size() > cpl_base_;
  if (wb.id == 1 && in_cpl) error("data write (ID 1) into the completion ring at " + hex40(wb.addr));
  if (wb.id != 0) return;
  if (!in_cpl) {
    error("ID 0 write outside the completion ring at " + hex40(wb.addr));
    return;
  }
  for (size_t off = 0; off + 16 <= wb.data.size(); off += 16) {
    uint64_t addr = wb.addr + off;
    bool all = true, none = true;
    for (size_t j = 0; j < 16; ++j) {
      all &= wb.strobe[off + j] != 0;
      none &= wb.strobe[off + j] == 0;
    }
    if (none) continue;
    if (!all || (addr - cpl_base_) % 16) {
      error("partial completion record write at " + hex40(addr));
      continue;
    }
    const uint8_t* r = &wb.data[off];
    Completion c;
    c.aw_cycle = wb.aw_cycle;
    c.entry = static_cast<unsigned>((addr - cpl_base_) / 16);
    c.tag = r[0] | r[1] << 8 | r[2] << 16 | static_cast<uint32_t>(r[3]) << 24;
    c.status = r[4];
    c.index_byte = r[5];
    c.out_bytes = r[8] | r[9] << 8 | r[10] << 16 | static_cast<uint32_t>(r[11]) << 24;
    c.status_not = r[CEL_CPL_STATUS_N];
    c.reserved_zero = !r[7] && !r[12] && !r[13] && !r[14] && !r[15];
    completions.push_back(c);
    std::printf("[%" PRIu64 "] completion entry %u tag %s status %u out %u\n", cycle, c.entry, hex32(c.tag).c_str(),
                c.status, c.out_bytes);
    check_record_complement(c, "completion entry " + std::to_string(c.entry) + " tag " + hex32(c.tag));

    if (expects_.empty()) {
      error("completion with no job waiting: entry " + std::to_string(c.entry) + " tag " + hex32(c.tag));
      continue;
    }
    Expect e = std::move(expects_.front());
    expects_.pop_front();
    if (e.rewrites > 0) {
      --e.rewrites;
      expects_.push_front(std::move(e));
      continue;
    }
    std::string who = "job " + std::to_string(e.index) + " (" + e.what + ")";
    unsigned want_byte = (e.index & 0x7F) | (((e.index >> 6) & 1u) << 7);
    bool status_ok = false;
    std::string allowed;
    for (cel::Status s : e.status) {
      status_ok |= c.status == static_cast<uint8_t>(s);
      allowed += std::string(allowed.empty() ? "" : " or ") + cel::status_name(s);
    }
    check(c.entry == e.index % ring_size_, who + ": completion in entry " + std::to_string(c.entry));
    uint32_t want_tag = e.tag_zero ? 0 : e.tag;
    check(c.tag == want_tag, who + ": tag " + hex32(c.tag) + ", expected " + hex32(want_tag));
    check(status_ok, who + ": status " + cel::status_name(static_cast<cel::Status>(c.status)) + " (" +
                         std::to_string(c.status) + "), model " + allowed);
    check(c.index_byte == want_byte, who + ": index byte " + std::to_string(c.index_byte) + ", expected " +
                                          std::to_string(want_byte));
    check(e.out_bytes_free || c.out_bytes == e.out_bytes, who + ": output bytes " + std::to_string(c.out_bytes) + ", expected " +
                                          std::to_string(e.out_bytes));
    check(c.reserved_zero, who + ": reserved completion bytes not zero");
    if (status_ok && e.check) e.check();
  }
}

bool record_complement_ok(uint8_t status, uint8_t status_not, bool strict) {
  return status_not == cel::status_complement(status) || (!strict && status_not == 0);
}

void Env::check_record_complement(const Completion& c, const std::string& who) {
  uint8_t want = cel::status_complement(c.status);
  if (record_complement_ok(c.status, c.status_not, record_complement)) return;
  char buf[96];
  std::snprintf(buf, sizeof buf, ": record byte 0x06 reads 0x%02x, status %u wants 0x%02x%s", c.status_not, c.status,
                want, record_complement ? "" : " or zero");
  error(who + buf);
}

unsigned Env::import_pk(unsigned set, unsigned slot, const Bytes& pk, cel::Status expect, const std::string& what) {
  Job job;
  job.op = CEL_OP_IMPORT_PK;
  job.set = static_cast<uint8_t>(set);
  job.slot = static_cast<uint8_t>(slot);
  job.tag = static_cast<uint32_t>(rng());
  job.pk_addr = place(pk);
  job.pk_len = static_cast<uint32_t>(pk.size());
  Expect e;
  e.status = {expect};
  e.what = what;
  return post(job, e);
}

unsigned Env::verify_job(unsigned set, unsigned slot, const Bytes& msg, const Bytes& sig, cel::Status expect,
                         const std::string& what, uint32_t sig_len_override) {
  Job job;
  job.op = CEL_OP_VERIFY;
  job.set = static_cast<uint8_t>(set);
  job.slot = static_cast<uint8_t>(slot);
  job.tag = static_cast<uint32_t>(rng());
  job.msg_addr = place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = place(sig);
  job.sig_len = sig_len_override == UINT32_MAX ? static_cast<uint32_t>(sig.size()) : sig_len_override;
  Expect e;
  e.status = {expect};
  e.what = what;
  return post(job, e);
}

void Env::diagnose() {
  std::printf("[%" PRIu64 "] state: %u reads and %u/%u writes (ID 0/1) outstanding, %zu AR and %zu write bursts so far\n",
              cycle, mem.reads_outstanding(), mem.writes_unanswered(0), mem.writes_unanswered(1), mem.ar_log.size(),
              mem.write_log.size());
  if (!mem.ar_log.empty()) {
    const ReadBurst& rb = mem.ar_log.back();
    std::printf("  last AR: cycle %" PRIu64 " ID %u address %s beats %u\n", rb.ar_cycle, rb.id, hex40(rb.addr).c_str(),
                rb.len + 1);
  }
  if (!busy_rise.empty()) std::printf("  last SHAKE busy rise: cycle %" PRIu64 "\n", busy_rise.back());
  if (in_reset_) return;
  cycle_limit = cycle + 2000;
  cycle_cap = std::max(cycle_cap, cycle_limit);
  stopped_ = true;
  wall_limit += 10;
  try {
    uint32_t status = read(CEL_REG_STATUS), running = read(CEL_REG_RUNNING), alarm = read(CEL_REG_ALARM_CAUSE);
    uint32_t cons = read(CEL_REG_RING_CONS), cpl = read(CEL_REG_CPL_PROD), irq = read(CEL_REG_IRQ_STATUS);
    std::printf("  STATUS %s RUNNING %s ALARM_CAUSE %s RING_CONS %u CPL_PROD %u IRQ_STATUS %s\n", hex32(status).c_str(),
                hex32(running).c_str(), hex32(alarm).c_str(), cons, cpl, hex32(irq).c_str());
  } catch (const Fatal& f) {
    std::printf("  registers unreadable: %s\n", f.what());
  }
}

int Env::finish() {
  for (const std::string& v : mem.violations) error("AXI rule: " + v);
  mem.violations.clear();
  for (const Expect& e : expects_) error("job " + std::to_string(e.index) + " (" + e.what + ") got no completion");
  expects_.clear();
  for (const SecretHit& hit : secret_hits())
    error("secret on the write channel: " + hit.label + " at " + hex40(hit.addr) + ", burst AW at cycle " +
          std::to_string(hit.cycle));
  std::printf("secret scan: %zu secrets against %zu write bursts\n", secrets.secrets(), mem.write_log.size());
  std::printf("%s seed %" PRIu64 ": %" PRIu64 " cycles, %zu completions, %u errors: %s\n", test.c_str(), seed, cycle,
              completions.size(), errors, errors ? "FAIL" : "PASS");
  return errors ? 1 : 0;
}

}  // namespace tb
