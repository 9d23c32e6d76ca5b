#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

// an unset variable reads as an empty string
const char *tb_ltm_env(const char *name) {
  const char *value = getenv(name);
  return value ? value : "";
}

#ifdef __cplusplus
}
#endif
