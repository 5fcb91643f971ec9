// VPI access for the upset campaigns of echo_check and the companion
// blocks: flop variables opened by hierarchical name, one bit flipped
// between two edges, and sets of variables recorded per cycle and restored
// or compared later.
#include <svdpi.h>
#include <vpi_user.h>

#include <climits>
#include <cstdint>
#include <string>
#include <unistd.h>
#include <vector>

namespace {

struct Variable {
  vpiHandle handle;
  int size;
  int words;
};

std::vector<Variable> variables;
// A set lists variable ids; its snapshots hold one packed record per slot.
std::vector<std::vector<int>> sets;
std::vector<std::vector<std::vector<uint32_t>>> snapshots;
std::string exe_dir;

void read_words(const Variable& var, uint32_t* dst) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(var.handle, &value);
  for (int w = 0; w < var.words; w++) dst[w] = value.value.vector[w].aval;
}

void write_words(const Variable& var, const uint32_t* src) {
  std::vector<s_vpi_vecval> vec(var.words);
  for (int w = 0; w < var.words; w++) {
    vec[w].aval = src[w];
    vec[w].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vec.data();
  vpi_put_value(var.handle, &value, nullptr, vpiNoDelay);
}

int set_words(int set) {
  int total = 0;
  for (int id : sets[set]) total += variables[id].words;
  return total;
}

void read_set(int set, std::vector<uint32_t>& record) {
  record.resize(set_words(set));
  int offset = 0;
  for (int id : sets[set]) {
    read_words(variables[id], record.data() + offset);
    offset += variables[id].words;
  }
}

}  // namespace

// Handle id of a variable, or -1 if the name reaches nothing.
extern "C" int cmn_upset_open(const char* name) {
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name), nullptr);
  if (handle == nullptr) return -1;
  const int size = vpi_get(vpiSize, handle);
  if (size <= 0) return -1;
  variables.push_back({handle, size, (size + 31) / 32});
  return static_cast<int>(variables.size()) - 1;
}

extern "C" int cmn_upset_size(int id) { return variables[id].size; }

extern "C" int cmn_upset_bit(int id, int bit) {
  std::vector<uint32_t> words(variables[id].words);
  read_words(variables[id], words.data());
  return (words[bit / 32] >> (bit % 32)) & 1u;
}

// The upset: read the variable, invert one bit, deposit it back. The flop
// keeps the value until its next clock edge.
extern "C" void cmn_upset_flip(int id, int bit) {
  std::vector<uint32_t> words(variables[id].words);
  read_words(variables[id], words.data());
  words[bit / 32] ^= 1u << (bit % 32);
  write_words(variables[id], words.data());
}

extern "C" int cmn_upset_new_set() {
  sets.emplace_back();
  snapshots.emplace_back();
  return static_cast<int>(sets.size()) - 1;
}

extern "C" void cmn_upset_add(int set, int id) { sets[set].push_back(id); }

extern "C" void cmn_upset_clear(int set) { snapshots[set].clear(); }

// Records the set's current values in a slot (slots grow as needed).
extern "C" void cmn_upset_record(int set, int slot) {
  if (static_cast<int>(snapshots[set].size()) <= slot) snapshots[set].resize(slot + 1);
  read_set(set, snapshots[set][slot]);
}

// Index within the set of the first variable that differs from the slot's
// record, or -1 when all are equal.
extern "C" int cmn_upset_first_diff(int set, int slot) {
  std::vector<uint32_t> now;
  read_set(set, now);
  const std::vector<uint32_t>& then = snapshots[set][slot];
  int offset = 0;
  for (size_t i = 0; i < sets[set].size(); i++) {
    const int words = variables[sets[set][i]].words;
    for (int w = 0; w < words; w++) {
      if (now[offset + w] != then[offset + w]) return static_cast<int>(i);
    }
    offset += words;
  }
  return -1;
}

// Deposits a slot's record back into the set's variables.
extern "C" void cmn_upset_restore(int set, int slot) {
  const std::vector<uint32_t>& then = snapshots[set][slot];
  int offset = 0;
  for (int id : sets[set]) {
    write_words(variables[id], then.data() + offset);
    offset += variables[id].words;
  }
}

// Folder of the simulator binary: the bench's build folder, which holds the
// flop list made from the synthesis.
extern "C" const char* cmn_upset_exe_dir() {
  char path[PATH_MAX];
  const ssize_t len = readlink("/proc/self/exe", path, sizeof(path) - 1);
  if (len <= 0) return ".";
  path[len] = '\0';
  exe_dir = path;
  const size_t slash = exe_dir.rfind('/');
  exe_dir = (slash == std::string::npos) ? std::string(".") : exe_dir.substr(0, slash);
  return exe_dir.c_str();
}
