#include <unistd.h>

#include <climits>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The top-level harness writes no coverage file of its own, so each run writes one into the
// build folder of its binary, named after its case folder. A run that cannot write its counts
// exits with an error, so that its result fails.
extern "C" void rdm_cov_dump_write() {
  char exe[PATH_MAX];
  ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
  std::string case_arg = Verilated::threadContextp()->commandArgsPlusMatch("case=");
  if (length <= 0 || case_arg.empty()) {
    VL_PRINTF("ERROR: coverage: no binary folder or no +case= argument\n");
    std::_Exit(1);
  }

  // CASE NAME
  std::string case_dir = case_arg.substr(case_arg.find('=') + 1);
  while (case_dir.size() > 1 && case_dir.back() == '/') case_dir.pop_back();
  std::string base = case_dir.substr(case_dir.rfind('/') + 1);
  std::string parent = case_dir.substr(0, case_dir.rfind('/'));
  parent = parent.substr(parent.rfind('/') + 1);

  // BUILD FOLDER
  std::string folder(exe, length);
  folder = folder.substr(0, folder.rfind('/'));
  folder = folder.substr(0, folder.rfind('/'));

  std::string path = folder + "/coverage_" + parent + "_" + base + ".dat";
  std::remove(path.c_str());
  Verilated::threadContextp()->coveragep()->write(path);
  if (access(path.c_str(), R_OK) != 0) {
    VL_PRINTF("ERROR: coverage: %s was not written\n", path.c_str());
    std::_Exit(1);
  }
}
