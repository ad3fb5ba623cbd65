#include "gs_recorder.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <sys/stat.h>

#include "svdpi.h"

namespace gs {

Recorder *recorder = nullptr;

static bool make_folders(const std::string &path) {
  for (size_t slash = path.find('/', 1); ; slash = path.find('/', slash + 1)) {
    const std::string prefix = path.substr(0, slash);
    if (!prefix.empty()) mkdir(prefix.c_str(), 0777);
    if (slash == std::string::npos) break;
  }
  struct stat info;
  return stat(path.c_str(), &info) == 0 && S_ISDIR(info.st_mode);
}

bool Recorder::open(const std::string &folder) {
  if (!make_folders(folder)) return false;
  folder_ = folder;
  commit_file_ = std::fopen((folder + "/commits.log").c_str(), "w");
  event_file_ = std::fopen((folder + "/events.log").c_str(), "w");
  return commit_file_ && event_file_;
}

void Recorder::rotate() {
  flush_pending();
  if (commit_file_) std::fclose(commit_file_);
  const std::string current = folder_ + "/commits.log";
  const std::string kept = folder_ + "/commits." + std::to_string(rotations_++) + ".log";
  std::rename(current.c_str(), kept.c_str());
  commit_file_ = std::fopen(current.c_str(), "w");
  tohost_seen = false;
}

void Recorder::flush_files() {
  if (commit_file_) std::fflush(commit_file_);
  if (event_file_) std::fflush(event_file_);
}

long Recorder::commit_bytes() const { return commit_file_ ? std::ftell(commit_file_) : 0; }

long Recorder::event_bytes() const { return event_file_ ? std::ftell(event_file_) : 0; }

static bool copy_prefix(const std::string &from, const std::string &to, long length) {
  std::FILE *source = std::fopen(from.c_str(), "r");
  std::FILE *target = std::fopen(to.c_str(), "w");
  bool ok = source && target;
  char buffer[65536];
  while (ok && length > 0) {
    const size_t chunk = std::fread(buffer, 1, std::min<long>(length, sizeof buffer), source);
    if (chunk == 0) ok = false;
    ok = ok && std::fwrite(buffer, 1, chunk, target) == chunk;
    length -= static_cast<long>(chunk);
  }
  if (source) std::fclose(source);
  if (target) std::fclose(target);
  return ok;
}

bool Recorder::continue_in(const std::string &folder, long commit_length, long event_length) {
  // The parent keeps writing the inherited streams, so drop them unflushed.
  commit_file_ = event_file_ = nullptr;
  if (!make_folders(folder)) return false;
  if (!copy_prefix(folder_ + "/commits.log", folder + "/commits.log", commit_length) ||
      !copy_prefix(folder_ + "/events.log", folder + "/events.log", event_length))
    return false;
  folder_ = folder;
  commit_file_ = std::fopen((folder + "/commits.log").c_str(), "a");
  event_file_ = std::fopen((folder + "/events.log").c_str(), "a");
  return commit_file_ && event_file_;
}

void Recorder::close() {
  flush_pending();
  if (commit_file_) std::fclose(commit_file_);
  if (event_file_) std::fclose(event_file_);
  commit_file_ = event_file_ = nullptr;
}

void Recorder::event(const char *format, ...) {
  if (!event_file_) return;
  std::fprintf(event_file_, "%llu ", static_cast<unsigned long long>(cycle));
  va_list args;
  va_start(args, format);
  std::vfprintf(event_file_, format, args);
  va_end(args);
  std::fputc('\n', event_file_);
}

void Recorder::fail(const char *format, ...) {
  failures++;
  char message[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(message, sizeof message, format, args);
  va_end(args);
  std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle), message);
  event("check message=\"%s\"", message);
}

void Recorder::commit(uint32_t pc, uint32_t instr, uint32_t priv, bool rd_we, uint32_t rd,
                      uint32_t rd_data, bool mem_we, uint32_t mem_addr, uint32_t mem_wdata,
                      uint32_t mem_strb, bool dev_load) {
  commits++;
  const bool compressed = (instr & 3u) != 3u;
  char text[160];
  int length = compressed
                   ? std::snprintf(text, sizeof text, "core   0: %u 0x%08x (0x%04x)", priv, pc, instr & 0xFFFFu)
                   : std::snprintf(text, sizeof text, "core   0: %u 0x%08x (0x%08x)", priv, pc, instr);
  char fields[160];
  int field_length = std::snprintf(fields, sizeof fields, "commit pc=0x%08x instr=0x%08x priv=%u", pc, instr, priv);

  if (rd_we && rd != 0 && !dev_load) {
    length += std::snprintf(text + length, sizeof text - length, " x%-2u 0x%08x", rd, rd_data);
    field_length += std::snprintf(fields + field_length, sizeof fields - field_length, " rd=%u data=0x%08x", rd, rd_data);
  }
  if (mem_we) {
    unsigned lane = 0;
    while (lane < 3 && !(mem_strb & (1u << lane))) lane++;
    const unsigned size = __builtin_popcount(mem_strb & 0xFu);
    const uint32_t address = (mem_addr & ~3u) | lane;
    // The trace carries the store value in its low bits, as read from rs2.
    const uint32_t value = size >= 4 ? mem_wdata : mem_wdata & ((1u << (8 * size)) - 1);
    length += std::snprintf(text + length, sizeof text - length, " mem 0x%08x 0x%0*x", address, 2 * size, value);
    field_length += std::snprintf(fields + field_length, sizeof fields - field_length,
                                  " addr=0x%08x data=0x%08x strb=0x%x", mem_addr, mem_wdata, mem_strb);
    if (address == 0x80000000u) tohost_seen = true;
  }
  if (dev_load) {
    field_length += std::snprintf(fields + field_length, sizeof fields - field_length, " devload=1");
    last_devload_cycle = cycle;
  }

  event("%s", fields);
  lines_.push_back({text, dev_load});
  release();
}

void Recorder::device_return(uint32_t rd, uint32_t data) {
  last_devret_cycle = cycle;
  event("devret rd=%u data=0x%08x", rd, data);
  for (Line &line : lines_) {
    if (!line.waiting) continue;
    if (rd != 0) {
      char field[32];
      std::snprintf(field, sizeof field, " x%-2u 0x%08x", rd, data);
      line.text += field;
    }
    line.waiting = false;
    release();
    return;
  }
  fail("device load value returned with no device load outstanding (rd=%u)", rd);
}

void Recorder::release() {
  while (!lines_.empty() && !lines_.front().waiting) {
    if (commit_file_) std::fprintf(commit_file_, "%s\n", lines_.front().text.c_str());
    lines_.pop_front();
  }
}

void Recorder::flush_pending() {
  while (!lines_.empty()) {
    if (commit_file_) {
      std::fprintf(commit_file_, "%s%s\n", lines_.front().text.c_str(),
                   lines_.front().waiting ? " pending" : "");
    }
    lines_.pop_front();
  }
}

}  // namespace gs

// DPI ENTRY POINTS
extern "C" {

void gs_record_commit(uint32_t pc, uint32_t instr, uint32_t priv, svBit rd_we, uint32_t rd,
                      uint32_t rd_data, svBit mem_we, uint32_t mem_addr, uint32_t mem_wdata,
                      uint32_t mem_strb, svBit dev_load) {
  if (gs::recorder)
    gs::recorder->commit(pc, instr, priv, rd_we, rd, rd_data, mem_we, mem_addr, mem_wdata, mem_strb, dev_load);
}

void gs_record_dev_ret(uint32_t rd, uint32_t data) {
  if (gs::recorder) gs::recorder->device_return(rd, data);
}

void gs_record_trap(svBit is_interrupt, uint32_t cause, uint32_t epc, uint32_t tval) {
  if (gs::recorder)
    gs::recorder->event("trap interrupt=%u cause=0x%08x epc=0x%08x tval=0x%08x", is_interrupt, cause, epc, tval);
}

void gs_record_rollback(uint32_t pc) {
  if (gs::recorder) gs::recorder->event("rollback pc=0x%08x", pc);
}

void gs_record_error(uint32_t unit, uint32_t error_class, uint32_t addr) {
  if (gs::recorder) gs::recorder->event("error unit=%u class=%u addr=0x%08x", unit, error_class, addr);
}

void gs_record_active_cycle(svBit ckpt_stall) {
  if (!gs::recorder) return;
  gs::recorder->active_cycles++;
  if (ckpt_stall) gs::recorder->ckpt_stall_cycles++;
}

void gs_record_axi_addr(uint32_t write, uint32_t addr, uint32_t size, uint32_t prot, uint32_t wait_edges) {
  if (!gs::recorder) return;
  if (gs::recorder->axi_wait)
    gs::recorder->event("axi ch=%s addr=0x%08x size=%u prot=%u wait=%u", write ? "aw" : "ar", addr, size, prot,
                        wait_edges);
  else
    gs::recorder->event("axi ch=%s addr=0x%08x size=%u prot=%u", write ? "aw" : "ar", addr, size, prot);
}

void gs_record_axi_wdata(uint32_t data, uint32_t strb, uint32_t wait_edges) {
  if (!gs::recorder) return;
  if (gs::recorder->axi_wait)
    gs::recorder->event("axi ch=w data=0x%08x strb=0x%x wait=%u", data, strb, wait_edges);
  else
    gs::recorder->event("axi ch=w data=0x%08x strb=0x%x", data, strb);
}

void gs_record_axi_resp(uint32_t write, uint32_t data, uint32_t resp) {
  if (!gs::recorder) return;
  if (write)
    gs::recorder->event("axi ch=b resp=%u", resp);
  else
    gs::recorder->event("axi ch=r data=0x%08x resp=%u", data, resp);
}

void gs_record_tt(uint32_t bit_index, uint32_t level) {
  if (gs::recorder) gs::recorder->event("tt bit=%u level=%u", bit_index, level);
}

void gs_record_fatal(uint32_t level) {
  if (gs::recorder) gs::recorder->event("fatal level=%u", level);
}

void gs_check_fail(const char *message) {
  if (gs::recorder) gs::recorder->fail("%s", message);
}

}  // extern "C"
