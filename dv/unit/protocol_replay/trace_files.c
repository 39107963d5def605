#include <glob.h>
#include <stddef.h>

/* Verilator compiles this file as C++, so the names keep C linkage for the DPI imports. */
#ifdef __cplusplus
extern "C" {
#endif

static glob_t found;
static int held;

int trace_files(const char *pattern) {
  if (held) globfree(&found);
  held = glob(pattern, 0, NULL, &found) == 0;
  return held ? (int)found.gl_pathc : 0;
}

const char *trace_file(int index) {
  if (!held || index < 0 || (size_t)index >= found.gl_pathc) return "";
  return found.gl_pathv[index];
}

#ifdef __cplusplus
}
#endif
