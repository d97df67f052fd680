// The BSDL file against the design (doc/vox_scan.bsd, default parameters):
// a short reader of the sections a board tester takes from it (port vectors,
// INSTRUCTION_LENGTH, INSTRUCTION_OPCODE, INSTRUCTION_CAPTURE,
// IDCODE_REGISTER, BOUNDARY_LENGTH, BOUNDARY_REGISTER) that fails on any line
// of those sections it cannot read, then SAMPLE/PRELOAD, EXTEST, IDCODE,
// BYPASS, Capture-IR and safe-value patterns built from the file alone,
// driven into the Verilated top. Not a general BSDL tool.
#include <cctype>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "top_harness.h"

namespace {

using vox::Harness;

constexpr int kRandomRounds = 8;
constexpr int kExtraBits = 8;
constexpr uint32_t kTripThreshold = 64;
constexpr uint64_t kTripWait = kTripThreshold + 64;
constexpr uint64_t kReleaseWait = 32;

// ---------------------------------------------------------------- reader

struct Cell {
  int num = -1;
  std::string cell;      // BC_1, BC_4
  std::string port;      // IO(3), INP(0), *
  std::string function;  // output3, control, input
  char safe = 'X';       // 0, 1, X
  int ccell = -1;        // output3 only
  int disval = -1;
  std::string rslt;
  int line = 0;
};

struct Bsdl {
  std::string entity;
  std::map<std::string, int> vectors;  // port vector -> width, from (0 to N)
  std::vector<std::string> vector_dirs;
  int ir_length = -1;
  std::map<std::string, std::vector<std::string>> opcodes;  // name -> bit strings
  std::string capture;                                      // MSB first
  std::string idcode;                                       // MSB first
  int boundary_length = -1;
  std::vector<Cell> cells;
  std::vector<std::string> errors;
};

std::string trim(const std::string& text) {
  size_t first = 0, last = text.size();
  while (first < last && std::isspace(static_cast<unsigned char>(text[first]))) ++first;
  while (last > first && std::isspace(static_cast<unsigned char>(text[last - 1]))) --last;
  return text.substr(first, last - first);
}

std::string strip_comment(const std::string& line) {
  bool in_string = false;
  for (size_t idx = 0; idx + 1 < line.size(); ++idx) {
    if (line[idx] == '"') in_string = !in_string;
    if (!in_string && line[idx] == '-' && line[idx + 1] == '-') return line.substr(0, idx);
  }
  return line;
}

class Reader {
 public:
  explicit Reader(Bsdl* out) : out_(out) {}

  bool read(const std::string& path) {
    std::ifstream file(path);
    if (!file) {
      error(0, "cannot open " + path);
      return false;
    }
    std::string line;
    int number = 0;
    while (std::getline(file, line)) lines_.push_back({++number, trim(strip_comment(line))});
    for (size_t idx = 0; idx < lines_.size(); ++idx) idx = line_at(idx);
    return out_->errors.empty();
  }

 private:
  struct Line {
    int number;
    std::string text;
  };

  void error(int line, const std::string& what) {
    char text[64];
    snprintf(text, sizeof text, "line %d: ", line);
    out_->errors.push_back(text + what);
  }

  // Handles the line at idx; returns the last line it consumed.
  size_t line_at(size_t idx) {
    static const std::regex entity_re(R"re(^entity\s+(\w+)\s+is$)re");
    static const std::regex vector_re(
        R"re(^(\w+)\s*:\s*(in|out|inout)\s+bit_vector\s*\(\s*0\s+to\s+(\d+)\s*\)\s*[;)]?\s*;?$)re");
    static const std::regex attr_re(
        R"re(^attribute\s+(\w+)\s+of\s+(\w+)\s*:\s*entity\s+is\s*(.*)$)re");
    std::smatch match;
    const std::string& text = lines_[idx].text;
    if (std::regex_match(text, match, entity_re)) {
      out_->entity = match[1];
      return idx;
    }
    if (std::regex_match(text, match, vector_re)) {
      out_->vectors[match[1]] = std::stoi(match[3]) + 1;
      return idx;
    }
    if (!std::regex_match(text, match, attr_re)) return idx;
    const std::string name = match[1];
    const std::string rest = match[3];
    if (name != "INSTRUCTION_LENGTH" && name != "INSTRUCTION_OPCODE" &&
        name != "INSTRUCTION_CAPTURE" && name != "IDCODE_REGISTER" &&
        name != "BOUNDARY_LENGTH" && name != "BOUNDARY_REGISTER") {
      return idx;
    }
    if (match[2] != out_->entity) error(lines_[idx].number, name + " names another entity");
    if (name == "INSTRUCTION_LENGTH" || name == "BOUNDARY_LENGTH") {
      static const std::regex number_re(R"re(^(\d+)\s*;$)re");
      std::smatch value;
      if (!std::regex_match(rest, value, number_re)) {
        error(lines_[idx].number, name + ": expected a number and ';'");
        return idx;
      }
      (name == "INSTRUCTION_LENGTH" ? out_->ir_length : out_->boundary_length) =
          std::stoi(value[1]);
      return idx;
    }
    // A string attribute: "..." pieces joined by &, ended by ';', from the
    // rest of this line or from the lines after it.
    std::vector<Line> pieces;
    size_t at = idx;
    std::string piece_text = trim(rest);
    int piece_line = lines_[idx].number;
    for (;;) {
      if (!piece_text.empty()) {
        static const std::regex piece_re(R"re(^"([^"]*)"\s*(&|;)$)re");
        std::smatch piece;
        if (!std::regex_match(piece_text, piece, piece_re)) {
          error(piece_line, name + ": expected \"...\" followed by & or ;");
          return at;
        }
        pieces.push_back({piece_line, piece[1]});
        if (piece[2] == ";") break;
      }
      if (++at >= lines_.size()) {
        error(piece_line, name + ": file ends inside the attribute");
        return at;
      }
      piece_text = lines_[at].text;
      piece_line = lines_[at].number;
    }
    if (name == "INSTRUCTION_OPCODE") {
      for (const Line& piece : pieces) opcodes(piece);
    } else if (name == "INSTRUCTION_CAPTURE") {
      out_->capture = bits(pieces, "01X", name);
    } else if (name == "IDCODE_REGISTER") {
      out_->idcode = bits(pieces, "01", name);
    } else {
      for (const Line& piece : pieces) boundary(piece);
    }
    return at;
  }

  std::string bits(const std::vector<Line>& pieces, const std::string& allowed,
                   const std::string& name) {
    std::string all;
    for (const Line& piece : pieces) {
      for (char bit : piece.text) {
        if (allowed.find(bit) == std::string::npos) {
          error(piece.number, name + ": bit '" + std::string(1, bit) + "' not in " + allowed);
          return "";
        }
        all.push_back(bit);
      }
    }
    return all;
  }

  // One piece: NAME (bits[, bits]) entries separated by commas; a trailing
  // comma continues into the next piece.
  void opcodes(const Line& piece) {
    static const std::regex entry_re(
        R"re(^\s*(\w+)\s*\(\s*([01]+(?:\s*,\s*[01]+)*)\s*\)\s*(,\s*)?)re");
    std::string text = piece.text;
    std::smatch match;
    if (trim(text).empty()) {
      error(piece.number, "INSTRUCTION_OPCODE: empty piece");
      return;
    }
    while (!trim(text).empty()) {
      if (!std::regex_search(text, match, entry_re)) {
        error(piece.number, "INSTRUCTION_OPCODE: cannot read '" + trim(text) + "'");
        return;
      }
      std::vector<std::string> codes;
      std::stringstream list(match[2].str());
      std::string code;
      while (std::getline(list, code, ',')) codes.push_back(trim(code));
      if (out_->opcodes.count(match[1])) error(piece.number, "opcode " + match[1].str() + " twice");
      out_->opcodes[match[1]] = codes;
      text = match.suffix();
    }
  }

  // One piece: num (cell, port, function, safe[, ccell, disval, rslt]),
  // possibly several.
  void boundary(const Line& piece) {
    static const std::regex cell_re(
        R"re(^\s*(\d+)\s*\(\s*(BC_\d+)\s*,\s*(\*|\w+\(\d+\)|\w+)\s*,\s*(\w+)\s*,\s*([01X])\s*)re"
        R"re((?:,\s*(\d+)\s*,\s*([01])\s*,\s*(Z|WEAK0|WEAK1|PULL0|PULL1|KEEPER)\s*)?)re"
        R"re(\)\s*(,\s*)?)re");
    std::string text = piece.text;
    std::smatch match;
    if (trim(text).empty()) {
      error(piece.number, "BOUNDARY_REGISTER: empty piece");
      return;
    }
    while (!trim(text).empty()) {
      if (!std::regex_search(text, match, cell_re)) {
        error(piece.number, "BOUNDARY_REGISTER: cannot read '" + trim(text) + "'");
        return;
      }
      Cell cell;
      cell.num = std::stoi(match[1]);
      cell.cell = match[2];
      cell.port = match[3];
      cell.function = match[4];
      cell.safe = match[5].str()[0];
      if (match[6].matched) {
        cell.ccell = std::stoi(match[6]);
        cell.disval = std::stoi(match[7]);
        cell.rslt = match[8];
      }
      cell.line = piece.number;
      out_->cells.push_back(cell);
      text = match.suffix();
    }
  }

  Bsdl* out_;
  std::vector<Line> lines_;
};

// ---------------------------------------------------------------- the file's view

// Where the file puts each pin's cells, and the opcodes it names.
struct Layout {
  int n_io = 0;
  int n_inp = 0;
  std::vector<int> out_cell;   // per IO pin
  std::vector<int> ctrl_cell;  // per IO pin: the output cell's ccell
  std::vector<int> disval;     // per IO pin
  std::vector<char> out_safe;
  std::vector<char> ctrl_safe;
  std::vector<int> in_cell;    // per pad: IO pins, then INP pins
  uint32_t bypass = 0, idcode = 0, sample = 0, preload = 0, extest = 0;
  uint32_t idcode_value = 0;
  int length = 0;
  int ir_length = 0;
  std::string capture;  // INSTRUCTION_CAPTURE, MSB first
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

uint32_t bits_value(const std::string& msb_first) {
  uint32_t value = 0;
  for (char bit : msb_first) value = (value << 1) | (bit == '1' ? 1u : 0u);
  return value;
}

bool port_index(const std::string& port, std::string* vector, int* index) {
  static const std::regex port_re(R"re(^(\w+)\((\d+)\)$)re");
  std::smatch match;
  if (!std::regex_match(port, match, port_re)) return false;
  *vector = match[1];
  *index = std::stoi(match[2]);
  return true;
}

// Checks the file on its own terms and builds the layout; every problem is a
// failure.
bool build_layout(Harness& h, const Bsdl& file, Layout* layout) {
  bool ok = true;
  auto bad = [&](const std::string& text) {
    h.fail("BSDL: %s", text.c_str());
    ok = false;
  };
  if (file.entity.empty()) bad(format("no entity line"));
  if (!file.vectors.count("IO") || !file.vectors.count("INP"))
    bad(format("no IO or INP port vector"));
  layout->n_io = file.vectors.count("IO") ? file.vectors.at("IO") : 0;
  layout->n_inp = file.vectors.count("INP") ? file.vectors.at("INP") : 0;
  layout->ir_length = file.ir_length;
  layout->length = file.boundary_length;
  layout->capture = file.capture;
  if (file.ir_length < 2) bad(format("INSTRUCTION_LENGTH missing or below 2"));
  if (static_cast<int>(file.capture.size()) != file.ir_length)
    bad(format("INSTRUCTION_CAPTURE has %zu bits, INSTRUCTION_LENGTH is %d", file.capture.size(),
        file.ir_length));
  if (file.idcode.size() != 32)
    bad(format("IDCODE_REGISTER has %zu bits, not 32", file.idcode.size()));
  layout->idcode_value = bits_value(file.idcode);
  // The instructions the tests drive; each must have one opcode of IR length.
  auto opcode = [&](const char* name, uint32_t* value) {
    auto found = file.opcodes.find(name);
    if (found == file.opcodes.end()) {
      bad(format("INSTRUCTION_OPCODE has no %s", name));
      return;
    }
    if (found->second.size() != 1)
      bad(format("%s has %zu opcodes; the test drives one", name, found->second.size()));
    if (static_cast<int>(found->second[0].size()) != file.ir_length)
      bad(format("%s opcode %s is not %d bits", name, found->second[0].c_str(), file.ir_length));
    *value = bits_value(found->second[0]);
  };
  // An instruction the test does not know would go unchecked: refuse it.
  for (const auto& entry : file.opcodes) {
    const std::string& name = entry.first;
    if (name != "BYPASS" && name != "IDCODE" && name != "SAMPLE" && name != "PRELOAD" &&
        name != "EXTEST")
      bad(format("instruction %s is not one this test drives", name.c_str()));
  }
  opcode("BYPASS", &layout->bypass);
  opcode("IDCODE", &layout->idcode);
  opcode("SAMPLE", &layout->sample);
  opcode("PRELOAD", &layout->preload);
  opcode("EXTEST", &layout->extest);
  if (file.ir_length > 0 && layout->bypass != (1u << file.ir_length) - 1)
    bad(format("BYPASS is not all ones (IEEE 1149.1)"));

  // Cells: numbered 0 .. BOUNDARY_LENGTH - 1, each once.
  if (file.boundary_length < 1) bad(format("BOUNDARY_LENGTH missing"));
  if (static_cast<int>(file.cells.size()) != file.boundary_length)
    bad(format("BOUNDARY_REGISTER has %zu rows, BOUNDARY_LENGTH is %d", file.cells.size(),
        file.boundary_length));
  std::vector<const Cell*> by_num(std::max(file.boundary_length, 0), nullptr);
  for (const Cell& cell : file.cells) {
    if (cell.num < 0 || cell.num >= file.boundary_length) {
      bad(format("line %d: cell %d outside 0 .. %d", cell.line, cell.num,
          file.boundary_length - 1));
      continue;
    }
    if (by_num[cell.num]) bad(format("line %d: cell %d given twice", cell.line, cell.num));
    by_num[cell.num] = &cell;
  }
  const int pads = layout->n_io + layout->n_inp;
  layout->out_cell.assign(layout->n_io, -1);
  layout->ctrl_cell.assign(layout->n_io, -1);
  layout->disval.assign(layout->n_io, -1);
  layout->out_safe.assign(layout->n_io, 'X');
  layout->ctrl_safe.assign(layout->n_io, 'X');
  layout->in_cell.assign(pads, -1);
  std::vector<int> control_users(std::max(file.boundary_length, 0), 0);
  for (const Cell& cell : file.cells) {
    if (cell.function == "control") {
      if (cell.port != "*")
        bad(format("line %d: control cell %d names a port", cell.line, cell.num));
      if (cell.ccell >= 0) bad(format("line %d: control cell %d has a ccell", cell.line, cell.num));
      continue;
    }
    std::string vector;
    int index = -1;
    if (!port_index(cell.port, &vector, &index) || !file.vectors.count(vector) ||
        index >= file.vectors.at(vector)) {
      bad(format("line %d: cell %d port %s is no declared pin", cell.line, cell.num,
          cell.port.c_str()));
      continue;
    }
    if (cell.function == "output3") {
      if (vector != "IO") bad(format("line %d: output3 on %s", cell.line, vector.c_str()));
      else if (layout->out_cell[index] >= 0)
        bad(format("line %d: IO(%d) has two output cells", cell.line, index));
      if (cell.ccell < 0 || cell.ccell >= file.boundary_length || !by_num[cell.ccell] ||
          by_num[cell.ccell]->function != "control") {
        bad(format("line %d: output cell %d has no control cell %d", cell.line, cell.num,
            cell.ccell));
        continue;
      }
      if (cell.rslt != "Z")
        bad(format("line %d: output cell %d disables to %s, not Z", cell.line, cell.num,
            cell.rslt.c_str()));
      if (vector == "IO") {
        layout->out_cell[index] = cell.num;
        layout->ctrl_cell[index] = cell.ccell;
        layout->disval[index] = cell.disval;
        layout->out_safe[index] = cell.safe;
        layout->ctrl_safe[index] = by_num[cell.ccell]->safe;
        ++control_users[cell.ccell];
      }
    } else if (cell.function == "input") {
      if (cell.ccell >= 0) bad(format("line %d: input cell %d has a ccell", cell.line, cell.num));
      const int pad = vector == "IO" ? index : layout->n_io + index;
      if (layout->in_cell[pad] >= 0)
        bad(format("line %d: %s has two input cells", cell.line, cell.port.c_str()));
      layout->in_cell[pad] = cell.num;
    } else {
      bad(format("line %d: cell %d function %s is not output3, control or input", cell.line,
          cell.num,
          cell.function.c_str()));
    }
  }
  for (int pin = 0; pin < layout->n_io; ++pin) {
    if (layout->out_cell[pin] < 0) bad(format("IO(%d) has no output cell", pin));
    if (layout->in_cell[pin] < 0) bad(format("IO(%d) has no input cell", pin));
  }
  for (int pad = layout->n_io; pad < pads; ++pad)
    if (layout->in_cell[pad] < 0) bad(format("INP(%d) has no input cell", pad - layout->n_io));
  for (const Cell& cell : file.cells)
    if (cell.function == "control" && control_users[cell.num] != 1)
      bad(format("control cell %d controls %d output cells, not one", cell.num,
          control_users[cell.num]));
  // The file describes this build: its pins and registers have the build's
  // sizes (the values themselves are checked against the design below).
  if (layout->n_io != h.params().n_bidir || layout->n_inp != h.params().n_in)
    bad(format("IO(%d)/INP(%d) but the build has %d bidirectional and %d input pins", layout->n_io,
        layout->n_inp, h.params().n_bidir, h.params().n_in));
  if (file.ir_length != h.params().ir_len)
    bad(format("INSTRUCTION_LENGTH %d but the build's IR is %d bits", file.ir_length,
        h.params().ir_len));
  return ok;
}

// ---------------------------------------------------------------- patterns

std::vector<uint8_t> random_bits(Harness& h, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = h.rand_below(2);
  return bits;
}

class BsdlTest {
 public:
  BsdlTest(Harness& h, const Layout& layout) : h_(h), lay_(layout) {}

  void run() {
    idcode_after_reset();
    capture_ir();
    idcode_by_opcode();
    bypass();
    boundary_length();
    sample_walking();
    sample_random();
    extest_each_output();
    extest_random();
    safe_values();
  }

  int checks() const { return checks_; }

 private:
  uint32_t scan_ir(uint32_t opcode) {
    const size_t first = h_.ir_scan(opcode, vox::kRunIdle);
    h_.tap_run();
    return h_.tdo_word(first, lay_.ir_length);
  }

  std::vector<uint8_t> scan_dr(const std::vector<uint8_t>& bits) {
    const size_t first = h_.dr_scan(bits, vox::kRunIdle);
    h_.tap_run();
    return h_.tdo_bits(first, bits.size());
  }

  uint32_t bits_word(const std::vector<uint8_t>& bits, int count) {
    uint32_t word = 0;
    for (int idx = 0; idx < count && idx < 32; ++idx)
      if (bits[idx]) word |= 1u << idx;
    return word;
  }

  void check(bool good, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    ++checks_;
    if (good) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    h_.fail("%s", text);
  }

  // Test-Logic-Reset selects IDCODE when the device has one.
  void idcode_after_reset() {
    h_.tms_reset(5);
    h_.tap_run();
    const uint32_t read = bits_word(scan_dr(std::vector<uint8_t>(32, 0)), 32);
    check(read == lay_.idcode_value, "IDCODE after Test-Logic-Reset 0x%08x, IDCODE_REGISTER 0x%08x",
          read, lay_.idcode_value);
  }

  void capture_ir() {
    const uint32_t captured = scan_ir(lay_.bypass);
    for (int bit = 0; bit < lay_.ir_length; ++bit) {
      const char want = lay_.capture[lay_.ir_length - 1 - bit];
      if (want == 'X') continue;
      check(((captured >> bit) & 1u) == static_cast<uint32_t>(want - '0'),
            "Capture-IR bit %d is %u, INSTRUCTION_CAPTURE says %c", bit, (captured >> bit) & 1u,
            want);
    }
  }

  void idcode_by_opcode() {
    scan_ir(lay_.idcode);
    std::vector<uint8_t> pattern = random_bits(h_, 32 + kExtraBits);
    const std::vector<uint8_t> out = scan_dr(pattern);
    const uint32_t read = bits_word(out, 32);
    check(read == lay_.idcode_value, "IDCODE opcode: read 0x%08x, IDCODE_REGISTER 0x%08x", read,
          lay_.idcode_value);
    for (int bit = 32; bit < 32 + kExtraBits; ++bit)
      check(out[bit] == pattern[bit - 32], "IDCODE register is not 32 bits long");
  }

  void bypass() {
    scan_ir(lay_.bypass);
    std::vector<uint8_t> pattern = random_bits(h_, 16);
    const std::vector<uint8_t> out = scan_dr(pattern);
    check(out[0] == 0, "BYPASS captured 1");
    for (size_t bit = 1; bit < pattern.size(); ++bit)
      check(out[bit] == pattern[bit - 1], "BYPASS is not one bit at bit %zu", bit);
  }

  // TDI reaches TDO after exactly BOUNDARY_LENGTH shifts under SAMPLE.
  void boundary_length() {
    scan_ir(lay_.sample);
    std::vector<uint8_t> pattern = random_bits(h_, lay_.length + 2 * kExtraBits);
    const std::vector<uint8_t> out = scan_dr(pattern);
    int good = 0;
    for (size_t bit = lay_.length; bit < pattern.size(); ++bit)
      good += out[bit] == pattern[bit - lay_.length];
    check(good == 2 * kExtraBits, "BSR is not BOUNDARY_LENGTH = %d cells long", lay_.length);
  }

  // The cells a SAMPLE captures, from the file: output cell <- core_o,
  // control cell <- core_oe, input cell <- pad_i.
  std::vector<uint8_t> expected_capture(uint32_t core_o, uint32_t core_oe, uint32_t pad_i) const {
    std::vector<uint8_t> cells(lay_.length, 0);
    for (int pin = 0; pin < lay_.n_io; ++pin) {
      cells[lay_.out_cell[pin]] = (core_o >> pin) & 1u;
      cells[lay_.ctrl_cell[pin]] = (core_oe >> pin) & 1u;
    }
    for (int pad = 0; pad < lay_.n_io + lay_.n_inp; ++pad)
      cells[lay_.in_cell[pad]] = (pad_i >> pad) & 1u;
    return cells;
  }

  void capture_and_compare(uint32_t opcode, uint32_t core_o, uint32_t core_oe, uint32_t pad_i,
                           const char* what) {
    h_.set_inputs(core_o, core_oe, pad_i);
    const std::vector<uint8_t> want = expected_capture(core_o, core_oe, pad_i);
    const std::vector<uint8_t> out = scan_dr(random_bits(h_, lay_.length));
    for (int cell = 0; cell < lay_.length; ++cell)
      check(out[cell] == want[cell],
            "%s (opcode 0x%02x, core_o 0x%05x core_oe 0x%05x pad_i 0x%06x): cell %d captured %d, "
            "the file's row says %d",
            what, opcode, core_o, core_oe, pad_i, cell, out[cell], want[cell]);
  }

  // One pin at a time, so that each bit lands in exactly the cell the file
  // names for it.
  void sample_walking() {
    scan_ir(lay_.sample);
    for (int pin = 0; pin < lay_.n_io; ++pin) {
      capture_and_compare(lay_.sample, 1u << pin, 0, 0, "SAMPLE, one core_o bit");
      capture_and_compare(lay_.sample, 0, 1u << pin, 0, "SAMPLE, one core_oe bit");
    }
    for (int pad = 0; pad < lay_.n_io + lay_.n_inp; ++pad)
      capture_and_compare(lay_.sample, 0, 0, 1u << pad, "SAMPLE, one pad_i bit");
    h_.set_random_inputs(true);
  }

  void sample_random() {
    scan_ir(lay_.sample);
    const uint32_t core_mask = (1u << lay_.n_io) - 1;
    const uint32_t pad_mask = (1u << (lay_.n_io + lay_.n_inp)) - 1;
    for (int round = 0; round < kRandomRounds; ++round)
      capture_and_compare(lay_.sample, h_.rand32() & core_mask, h_.rand32() & core_mask,
                          h_.rand32() & pad_mask, "SAMPLE, random");
    h_.set_random_inputs(true);
  }

  // A BSR image: every output disabled per its control cell's disval, the
  // outputs random.
  std::vector<uint8_t> disabled_image() {
    std::vector<uint8_t> image = random_bits(h_, lay_.length);
    for (int pin = 0; pin < lay_.n_io; ++pin) image[lay_.ctrl_cell[pin]] = lay_.disval[pin];
    return image;
  }

  // Expected pads from an image as the file reads it: enabled when the
  // control cell is not at disval, then driving the output cell's value.
  void expect_pads(const std::vector<uint8_t>& image, const char* what) {
    for (int pin = 0; pin < lay_.n_io; ++pin) {
      const bool enabled = image[lay_.ctrl_cell[pin]] != lay_.disval[pin];
      const bool oe = (h_.pad_oe() >> pin) & 1u;
      check(oe == enabled, "%s: IO(%d) pad_oe %d, control cell %d = %d with disval %d", what, pin,
            oe, lay_.ctrl_cell[pin], image[lay_.ctrl_cell[pin]], lay_.disval[pin]);
      if (enabled) {
        const bool value = (h_.pad_o() >> pin) & 1u;
        check(value == (image[lay_.out_cell[pin]] != 0),
              "%s: IO(%d) drives %d, output cell %d holds %d", what, pin, value,
              lay_.out_cell[pin], image[lay_.out_cell[pin]]);
      }
    }
  }

  // PRELOAD an image, then EXTEST: the pads show it at once.
  void preload_then_extest(const std::vector<uint8_t>& image, const char* what) {
    scan_ir(lay_.preload);
    scan_dr(image);
    scan_ir(lay_.extest);
    expect_pads(image, what);
  }

  // Each output on its own, both values, with every other pin disabled.
  void extest_each_output() {
    bool first = true;
    for (int pin = 0; pin < lay_.n_io; ++pin) {
      for (int value = 0; value < 2; ++value) {
        std::vector<uint8_t> image = disabled_image();
        image[lay_.ctrl_cell[pin]] = 1 - lay_.disval[pin];
        image[lay_.out_cell[pin]] = value;
        char what[64];
        snprintf(what, sizeof what, "EXTEST, IO(%d) alone driving %d", pin, value);
        if (first) {
          preload_then_extest(image, what);
          first = false;
        } else {
          scan_dr(image);
          expect_pads(image, what);
        }
        const uint32_t others = h_.pad_oe() & ~(1u << pin);
        check(others == 0, "%s: other pins enabled, pad_oe 0x%05x", what, h_.pad_oe());
      }
    }
    h_.tms_reset(5);
    h_.tap_run();
  }

  // Random images under EXTEST; the input cells capture pad_i as the file
  // places them.
  void extest_random() {
    for (int round = 0; round < kRandomRounds; ++round) {
      const std::vector<uint8_t> image = random_bits(h_, lay_.length);
      if (round == 0) {
        preload_then_extest(image, "EXTEST after PRELOAD, random");
      } else {
        scan_dr(image);
        expect_pads(image, "EXTEST, random");
      }
      const uint32_t pad_mask = (1u << (lay_.n_io + lay_.n_inp)) - 1;
      const uint32_t pad_i = h_.rand32() & pad_mask;
      h_.set_inputs(h_.rand32(), h_.rand32(), pad_i);
      const std::vector<uint8_t> next = random_bits(h_, lay_.length);
      const std::vector<uint8_t> out = scan_dr(next);
      for (int pad = 0; pad < lay_.n_io + lay_.n_inp; ++pad)
        check(out[lay_.in_cell[pad]] == ((pad_i >> pad) & 1u),
              "EXTEST: input cell %d captured %d, pad_i bit %d is %u", lay_.in_cell[pad],
              out[lay_.in_cell[pad]], pad, (pad_i >> pad) & 1u);
      expect_pads(next, "EXTEST, random after capture");
      h_.set_random_inputs(true);
    }
    h_.tms_reset(5);
    h_.tap_run();
  }

  // After a stall trip with the reset safe set, each pad takes the file's
  // safe values: the output cell's safe value, enabled unless the control
  // cell's safe value is its disval.
  void safe_values() {
    if (!h_.commit_threshold(kTripThreshold)) h_.fail("threshold %u refused", kTripThreshold);
    preload_then_extest(random_bits(h_, lay_.length), "EXTEST before the stall");
    if (!h_.run_until([this] { return h_.guard_tripped(); }, kTripWait)) {
      h_.fail("no stall trip within %llu cycles", static_cast<unsigned long long>(kTripWait));
      return;
    }
    h_.run_cycles(2);
    for (int pin = 0; pin < lay_.n_io; ++pin) {
      if (lay_.ctrl_safe[pin] == 'X') continue;
      const bool enabled = (lay_.ctrl_safe[pin] - '0') != lay_.disval[pin];
      const bool oe = (h_.pad_oe() >> pin) & 1u;
      check(oe == enabled, "after a trip IO(%d) pad_oe %d, control cell %d safe %c, disval %d",
            pin, oe, lay_.ctrl_cell[pin], lay_.ctrl_safe[pin], lay_.disval[pin]);
      if (enabled && lay_.out_safe[pin] != 'X') {
        const bool value = (h_.pad_o() >> pin) & 1u;
        check(value == (lay_.out_safe[pin] == '1'), "after a trip IO(%d) drives %d, safe %c", pin,
              value, lay_.out_safe[pin]);
      }
    }
    check(!h_.tdo_oe(), "tdo_oe high after the trip");
    h_.tms_reset(5);
    h_.tap_run();
    if (!h_.run_until([this] { return !h_.guard_tripped(); }, kReleaseWait))
      h_.fail("no release after Test-Logic-Reset");
    h_.drain();
  }

 private:
  Harness& h_;
  const Layout& lay_;
  int checks_ = 0;
};

const char* plusarg_value(int argc, char** argv, const char* name) {
  const size_t len = strlen(name);
  for (int idx = 1; idx < argc; ++idx)
    if (argv[idx][0] == '+' && strncmp(argv[idx] + 1, name, len) == 0 && argv[idx][1 + len] == '=')
      return argv[idx] + 2 + len;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv);
  const char* path = plusarg_value(argc, argv, "bsdl");
  Bsdl file;
  Reader reader(&file);
  if (!path) {
    h.fail("no +bsdl=FILE given");
    h.finish("test_bsdl");
  }
  if (!reader.read(path)) {
    for (const std::string& error : file.errors) h.fail("BSDL %s: %s", path, error.c_str());
    h.finish("test_bsdl");
  }
  h.start();
  h.set_tck_cycles(8);
  Layout layout;
  if (!build_layout(h, file, &layout)) h.finish("test_bsdl");
  h.note("BSDL %s: entity %s, IR %d bits, %zu opcodes, %d cells, IDCODE 0x%08x", path,
         file.entity.c_str(), file.ir_length, file.opcodes.size(), file.boundary_length,
         layout.idcode_value);
  BsdlTest test(h, layout);
  test.run();
  h.figure("bsdl_rows_read", static_cast<double>(file.cells.size()), "BOUNDARY_LENGTH",
           static_cast<int>(file.cells.size()) == file.boundary_length);
  h.note("%d checks of the file against the design", test.checks());
  h.finish("test_bsdl");
}
