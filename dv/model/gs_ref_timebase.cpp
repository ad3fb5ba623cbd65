// Timebase, time tags and timer of a harness run, from its events.
#include "gs_ref_model.h"

#include <algorithm>
#include <deque>
#include <fstream>
#include <sstream>
#include <tuple>

namespace gs_ref {

namespace {

std::string hex64(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
    return text;
}

std::string hex32(uint32_t value)
{
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
}

struct Edge {
    uint64_t edge;  // events.log edge that samples the new level
    unsigned channel;
    unsigned level;
    bool operator<(const Edge &other) const
    {
        return std::tie(edge, channel, level) < std::tie(other.edge, other.channel, other.level);
    }
    bool operator==(const Edge &other) const
    {
        return edge == other.edge && channel == other.channel && level == other.level;
    }
};

std::string describe(const Edge &edge)
{
    return "tt" + std::to_string(edge.channel) + "=" + std::to_string(edge.level) + " at edge " +
           std::to_string(edge.edge);
}

}  // namespace

uint64_t TimebaseCheck::timer_rise(uint64_t cycle) const
{
    while (cycle > 0 && timer_irq(cycle - 1)) cycle--;
    return cycle;
}

// Levels driven after edge k hold in cycle k. An access seen at edge k was
// accepted in cycle k - 1, and its response is due at edge k + 1.
void TimebaseCheck::run(const std::vector<Event> &events, const std::string &trace_path)
{
    if (events.empty()) return;
    const uint64_t last = events.back().cycle;
    gs::TimebaseModel model;
    model.drive_reset(false);
    timer_.assign(last + 2, false);

    struct Expected {
        uint64_t due;
        bool write;
        uint32_t offset;
        gs::TimebaseResponse response;
    };
    std::deque<Expected> responses;
    std::vector<Edge> seen;
    std::vector<uint64_t> arms;  // cycles of writes that arm a step
    std::vector<bool> active(last + 2, false);  // rst_ni high in the cycle
    bool rst_level = false;

    auto issue = [&](uint64_t cycle, const std::string &what, const std::string &expected, const std::string &got) {
        issues.push_back({cycle, what, expected, got});
    };

    size_t at = 0;
    for (uint64_t edge = 1; edge <= last; edge++) {
        // ACCESSES AND RESPONSES OF THIS EDGE
        for (size_t next = at; next < events.size() && events[next].cycle <= edge; next++) {
            const Event &event = events[next];
            if (event.cycle != edge) continue;
            if (event.kind == "ldevrsp") {
                if (responses.empty() || responses.front().due != edge) {
                    issue(edge, "local device response", "none", "data " + event.text("data"));
                    continue;
                }
                const Expected expected = responses.front();
                responses.pop_front();
                const bool error = event.number("err") != 0;
                const uint32_t data = static_cast<uint32_t>(event.number("data"));
                if (error != expected.response.error)
                    issue(edge, "local device error at offset " + hex32(expected.offset),
                          expected.response.error ? "error" : "no error", error ? "error" : "no error");
                else if ((expected.write || error) && data != 0)
                    issue(edge, "response data of a write or error at offset " + hex32(expected.offset), "0",
                          hex32(data));
                else if (!expected.write && !error && data != expected.response.data)
                    issue(edge, "read of offset " + hex32(expected.offset), hex32(expected.response.data),
                          hex32(data));
                counts[expected.write ? "writes" : "reads"]++;
            } else if (event.kind == "ldev") {
                const bool write = event.number("write") != 0;
                const uint32_t offset = static_cast<uint32_t>(event.number("offset"));
                const uint32_t data = static_cast<uint32_t>(event.number("data"));
                const uint32_t strobe = static_cast<uint32_t>(event.number("strb"));
                if (write && strobe == 0xF && offset == gs::kTbStepCtrl && (data & 1u)) arms.push_back(edge - 1);
                if (write && strobe == 0xF && (offset == gs::kTbMtimecmpLo || offset == gs::kTbMtimecmpHi)) {
                    uint64_t compare = model.mtimecmp();
                    compare = offset == gs::kTbMtimecmpLo ? (compare & 0xFFFFFFFF00000000ull) | data
                                                         : (compare & 0xFFFFFFFFull) | static_cast<uint64_t>(data) << 32;
                    if (compare == model.mtime() + 1) counts["compare_on_match"]++;
                }
                responses.push_back({edge + 1, write, offset, model.access(write, offset, data, strobe)});
                if (!write) port_reads.push_back(responses.back().response);
                port_accesses.push_back({write, LOCAL_DEV_BASE + (offset & ~3u), write ? data : 0, strobe});
            } else if (event.kind == "tt") {
                seen.push_back({edge, static_cast<unsigned>(event.number("bit")),
                                static_cast<unsigned>(event.number("level"))});
            }
        }
        if (!responses.empty() && responses.front().due < edge) {
            issue(responses.front().due, "local device response", "response to offset " + hex32(responses.front().offset),
                  "none");
            responses.pop_front();
        }

        model.advance();
        timer_[edge] = model.timer_irq();

        // LEVELS DRIVEN FOR THE NEXT CYCLE
        for (; at < events.size() && events[at].cycle <= edge; at++) {
            const Event &event = events[at];
            if (event.kind == "reset") rst_level = event.number("level") != 0;
            if (event.kind == "pps") model.drive_pps(event.number("level") != 0);
        }
        model.drive_reset(rst_level);
        active[edge] = rst_level;
    }

    // PREDICTED EDGES
    // A fire that keeps the level gives no edge. The port monitor records a
    // change only with rst_ni high in both cycles around it.
    std::vector<Edge> predicted;
    uint8_t levels = 0;
    size_t fire = 0;
    std::map<std::pair<uint64_t, unsigned>, const gs::TimeTagFire *> by_cycle;
    for (uint64_t cycle = 1; cycle <= last; cycle++) {
        if (!active[cycle - 1]) levels = 0;
        for (; fire < model.fired.size() && model.fired[fire].cycle == cycle; fire++) {
            const gs::TimeTagFire &entry = model.fired[fire];
            counts["fired"]++;
            if (entry.late) counts["late"]++;
            if (((levels >> entry.channel) & 1u) == entry.level) continue;
            levels ^= static_cast<uint8_t>(1u << entry.channel);
            if (cycle + 1 <= last && active[cycle] && active[cycle - 1]) {
                predicted.push_back({cycle + 1, entry.channel, entry.level});
                by_cycle[{cycle, entry.channel}] = &entry;
            }
        }
    }
    std::sort(seen.begin(), seen.end());
    std::sort(predicted.begin(), predicted.end());
    size_t expected_at = 0, seen_at = 0;
    while (expected_at < predicted.size() || seen_at < seen.size()) {
        if (seen_at < seen.size() && expected_at < predicted.size() && seen[seen_at] == predicted[expected_at]) {
            seen_at++;
            expected_at++;
            counts["edges"]++;
        } else if (seen_at >= seen.size() ||
                   (expected_at < predicted.size() && predicted[expected_at] < seen[seen_at])) {
            issue(predicted[expected_at].edge, "time-tag edge", describe(predicted[expected_at]), "none");
            expected_at++;
        } else {
            issue(seen[seen_at].edge, "time-tag edge", "none", describe(seen[seen_at]));
            seen_at++;
        }
    }
    // Arms accepted while pps_i is high but its edge is not yet seen, or in the edge cycle
    for (uint64_t arm : arms)
        for (uint64_t edge_cycle : model.pps_edges)
            if (arm + 2 >= edge_cycle && arm <= edge_cycle) {
                counts["arm_in_sync"]++;
                counts[arm == edge_cycle ? "arm_at_edge" : "arm_before_edge"]++;
            }
    counts["pps_edges"] = model.pps_edges.size();
    counts["steps"] = model.steps.size();
    counts["overflows"] = model.overflows.size();

    // TIME-TAG TRACE
    // Every line of tt.log is a predicted edge, and an entry on time carries
    // its own programmed value as the timebase of its fire cycle.
    std::ifstream trace(trace_path);
    if (!trace) return;
    counts["trace_read"] = 1;
    std::string line;
    uint64_t lines = 0;
    while (std::getline(trace, line)) {
        std::istringstream words(line);
        unsigned long long cycle = 0;
        unsigned channel = 0, level = 0;
        std::string timebase;
        if (!(words >> cycle >> channel >> level >> timebase)) {
            issue(0, "tt.log line", "<cycle> <output> <level> <timebase>", line);
            continue;
        }
        lines++;
        auto found = by_cycle.find({cycle, channel});
        if (found == by_cycle.end()) {
            issue(cycle, "tt.log edge", "none", "tt" + std::to_string(channel) + "=" + std::to_string(level));
            continue;
        }
        const gs::TimeTagFire &entry = *found->second;
        const uint64_t value = std::strtoull(timebase.c_str(), nullptr, 0);
        if (entry.level != level || value != entry.timebase || (!entry.late && value != entry.time))
            issue(cycle, "tt.log line for tt" + std::to_string(channel),
                  std::to_string(entry.level) + " " + hex64(entry.time), std::to_string(level) + " " + timebase);
    }
    counts["trace_lines"] = lines;
    if (lines != predicted.size())
        issue(0, "tt.log lines", std::to_string(predicted.size()), std::to_string(lines));
}

}  // namespace gs_ref
