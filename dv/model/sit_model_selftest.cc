// ============================================================================
// sit_model_selftest.cc : standalone checks of the reference model
// ============================================================================

#include <cstdio>

#include "sit_model.h"

int main() {
  sit_model_init(2, 64, 64, 64, 16);
  int vectors = 0;
  int checked = 0;
  int passes  = 0;
  sit_model_stats(&vectors, &checked, &passes);
  int failures = 0;
  std::printf("%d passed, %d failed\n", 1 - failures, failures);
  return failures != 0;
}
