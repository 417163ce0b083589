// =============================================================================
// asb_replay_main.cpp : plays a port record into asb_top
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <ctime>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "Vtop.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Ports of the model
// -----------------------------------------------------------------------------
struct Port {
  std::string name;
  bool input;
  int bits;
  uint8_t* bytes;
  size_t size;
};

template <typename T>
Port port(const char* name, bool input, int bits, T& value) {
  return {name, input, bits, reinterpret_cast<uint8_t*>(&value), sizeof(T)};
}

template <std::size_t N>
Port port(const char* name, bool input, int bits, VlWide<N>& value) {
  return {name, input, bits, reinterpret_cast<uint8_t*>(value.data()), N * sizeof(EData)};
}

// the table is written from the model's header when the replay is built
std::vector<Port> model_ports(Vtop* top) {
  return {
#include "asb_replay_ports.h"
  };
}

// -----------------------------------------------------------------------------
// Values
// -----------------------------------------------------------------------------
// A value is held as little-endian bytes, as the model stores its ports.
using Value = std::vector<uint8_t>;

bool parse_hex(const std::string& text, size_t bits, Value& value) {
  value.assign((bits + 7) / 8, 0);
  size_t nibble = 0;
  for (size_t i = text.size(); i-- > 0; nibble++) {
    char c = text[i];
    int digit;
    if (c >= '0' && c <= '9') {
      digit = c - '0';
    } else if (c >= 'a' && c <= 'f') {
      digit = c - 'a' + 10;
    } else if (c >= 'A' && c <= 'F') {
      digit = c - 'A' + 10;
    } else {
      return false;
    }
    if (digit == 0) continue;
    size_t bit = nibble * 4;
    for (int b = 0; b < 4; b++) {
      if ((digit >> b) & 1) {
        if (bit + b >= bits) return false;
        value[(bit + b) / 8] |= uint8_t(1u << ((bit + b) % 8));
      }
    }
  }
  return true;
}

std::string to_hex(const uint8_t* bytes, size_t bits) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  for (size_t nibble = (bits + 3) / 4; nibble-- > 0;) {
    int digit = 0;
    for (int b = 0; b < 4; b++) {
      size_t bit = nibble * 4 + b;
      if (bit < bits && ((bytes[bit / 8] >> (bit % 8)) & 1)) digit |= 1 << b;
    }
    if (!text.empty() || digit != 0 || nibble == 0) text += digits[digit];
  }
  return text;
}

// wide values are cut to their low digits in a report
std::string shorten(const std::string& text) {
  const size_t keep = 32;
  return text.size() <= keep ? text : "..." + text.substr(text.size() - keep);
}

void put(const Port& port, const Value& value) {
  std::memset(port.bytes, 0, port.size);
  std::memcpy(port.bytes, value.data(), std::min(port.size, value.size()));
}

bool same(const Port& port, const Value& value) {
  size_t full = port.bits / 8;
  if (std::memcmp(port.bytes, value.data(), full) != 0) return false;
  if (port.bits % 8 == 0) return true;
  uint8_t mask = uint8_t((1u << (port.bits % 8)) - 1);
  return ((port.bytes[full] ^ value[full]) & mask) == 0;
}

// -----------------------------------------------------------------------------
// Record
// -----------------------------------------------------------------------------
struct Field {
  int model;
  bool clock;
  Value value;
};

class Replay {
 public:
  Replay(VerilatedContext* context, Vtop* top) : context_(context), top_(top), ports_(model_ports(top)) {}

  int run(std::istream& in);

 private:
  bool header(std::istream& in);
  bool event(const std::string& line);
  bool fail(const std::string& text);
  void settle();

  VerilatedContext* context_;
  Vtop* top_;
  std::vector<Port> ports_;
  std::vector<Field> fields_;
  int first_clock_ = -1;
  uint64_t events_ = 0;
  uint64_t cycles_ = 0;
  int failures_ = 0;
  bool asserted_ = false;
};

bool Replay::fail(const std::string& text) {
  failures_++;
  if (failures_ <= 10) std::printf("asb_replay: FAILED %s\n", text.c_str());
  return false;
}

void Replay::settle() {
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError() && !asserted_) {
    asserted_ = true;
    fail("assertion or $error at event " + std::to_string(events_) + ", clock cycle " +
         std::to_string(cycles_));
  }
}

bool Replay::header(std::istream& in) {
  std::string line;
  if (!std::getline(in, line) || line != "asb-replay 1") return fail("no record header");
  std::map<std::string, int> by_name;
  for (size_t i = 0; i < ports_.size(); i++) by_name[ports_[i].name] = int(i);
  std::vector<bool> recorded(ports_.size(), false);
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string kind, name, direction, flag;
    size_t index;
    int bits;
    words >> kind;
    if (kind == "ports") {
      size_t count;
      words >> count;
      if (count != fields_.size()) return fail("port count of the record disagrees");
      for (size_t i = 0; i < ports_.size(); i++) {
        if (!recorded[i]) fail("port " + ports_[i].name + " is not in the record");
      }
      if (first_clock_ < 0) fail("the record names no clock");
      return failures_ == 0;
    }
    if (kind != "port" || !(words >> index >> name >> direction >> bits)) {
      return fail("unreadable header line: " + line);
    }
    words >> flag;
    auto found = by_name.find(name);
    if (index != fields_.size()) return fail("ports out of order at " + name);
    if (found == by_name.end()) return fail("recorded port " + name + " is not in the model");
    const Port& port = ports_[found->second];
    if (port.bits != bits || port.input != (direction == "in")) {
      return fail("port " + name + " differs in width or direction");
    }
    recorded[found->second] = true;
    bool clock = flag == "clock";
    if (clock && first_clock_ < 0) first_clock_ = int(fields_.size());
    fields_.push_back({found->second, clock, Value((bits + 7) / 8, 0)});
  }
  return fail("the record ends in its header");
}

// -----------------------------------------------------------------------------
// One event
// -----------------------------------------------------------------------------
// Where a clock rises, the outputs are compared before the edge, as the
// recorder saw them, so new data inputs are settled first and the clocks
// raised in a second evaluation. Where clocks only fall, no register
// samples, and data and clocks are settled together before the compare.
bool Replay::event(const std::string& line) {
  std::istringstream words(line.substr(1));
  std::string word;
  std::vector<int> changed;
  while (words >> word) {
    size_t colon = word.find(':');
    size_t index = colon == std::string::npos ? fields_.size() : std::stoul(word.substr(0, colon));
    if (index >= fields_.size()) return fail("unreadable event: " + word);
    Field& field = fields_[index];
    if (!parse_hex(word.substr(colon + 1), ports_[field.model].bits, field.value)) {
      return fail("unreadable value of " + ports_[field.model].name);
    }
    changed.push_back(int(index));
  }

  bool any_clock = false;
  bool rises = events_ == 0;
  bool first_rose = false;
  bool data = events_ == 0;
  for (int index : changed) {
    const Field& field = fields_[index];
    const Port& port = ports_[field.model];
    if (!port.input) continue;
    if (field.clock) {
      any_clock = true;
      if (field.value[0] != 0) rises = true;
      if (index == first_clock_ && field.value[0] != 0) first_rose = true;
      continue;
    }
    put(port, field.value);
    data = true;
  }
  if (!any_clock && events_ > 0) return fail("event " + std::to_string(events_) + " changes no clock");

  if (rises && data) settle();
  if (!rises) {
    for (int index : changed) {
      if (fields_[index].clock) put(ports_[fields_[index].model], fields_[index].value);
    }
    settle();
  }

  for (const Field& field : fields_) {
    const Port& port = ports_[field.model];
    if (port.input || same(port, field.value)) continue;
    fail("output " + port.name + " at event " + std::to_string(events_) + ", clock cycle " +
         std::to_string(cycles_) + ": recorded " + shorten(to_hex(field.value.data(), port.bits)) +
         ", replayed " + shorten(to_hex(port.bytes, port.bits)));
  }

  if (rises) {
    for (int index : changed) {
      if (fields_[index].clock) put(ports_[fields_[index].model], fields_[index].value);
    }
    settle();
  }
  events_++;
  if (first_rose) cycles_++;
  return failures_ == 0;
}

int Replay::run(std::istream& in) {
  if (!header(in)) return 1;
  std::string line;
  uint64_t recorded = 0;
  bool ended = false;
  while (std::getline(in, line)) {
    if (line.compare(0, 4, "end ") == 0) {
      recorded = std::stoull(line.substr(4));
      ended = true;
      break;
    }
    if (line.empty() || line[0] != 'e') {
      fail("unreadable line after event " + std::to_string(events_));
      break;
    }
    // after a failure the record is read to its end, so that the recording
    // run is never held up, but no longer played
    if (failures_ == 0) event(line);
  }
  while (std::getline(in, line)) {
  }
  if (!ended) fail("the record ends early, after event " + std::to_string(events_));
  if (ended && failures_ == 0 && recorded != events_) {
    fail("the record counts " + std::to_string(recorded) + " events, " + std::to_string(events_) + " were played");
  }
  top_->final();
  if (context_->gotError() && !asserted_) fail("assertion or $error in the final blocks");
  std::printf("asb_replay: %.1f s of CPU\n", double(std::clock()) / CLOCKS_PER_SEC);
  if (failures_ != 0) {
    std::printf("asb_replay: %d failures, %llu events, %llu clock cycles played\n", failures_,
                (unsigned long long)events_, (unsigned long long)cycles_);
    return 1;
  }
  std::printf("asb_replay: passed, %llu events, %llu clock cycles, every output equal\n",
              (unsigned long long)events_, (unsigned long long)cycles_);
  return 0;
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
// The arguments are those of the recording run, with +asb_replay_play=PATH
// naming the record. An assertion only counts an error here, so the record
// is still read to its end.
int main(int argc, char** argv) {
  // The random start state is drawn from the hierarchical names, so the
  // model takes the empty name that the cocotb runner gives it.
  Verilated::commandArgs(argc, argv);
  VerilatedContext* context = Verilated::defaultContextp();
  context->fatalOnError(false);
  const char* plus = context->commandArgsPlusMatch("asb_replay_play=");
  std::string path = plus && *plus ? std::string(plus).substr(std::strlen("+asb_replay_play=")) : "";
  if (path.empty()) {
    std::printf("asb_replay: FAILED no +asb_replay_play=PATH\n");
    return 1;
  }
  std::ifstream in(path);
  if (!in) {
    std::printf("asb_replay: FAILED cannot open the record\n");
    return 1;
  }
  auto top = new Vtop("");
  Replay replay(context, top);
  int status = replay.run(in);
  std::fflush(stdout);
  delete top;
  return status;
}
